// full-size profiles
localparam int unsigned TablePhaseHeader = 1;
localparam int unsigned FullHoneycombBeats = fbp_pkg::BEATS_PER_SLICE;

// The vectors of the full-size tests sit in the folder full of the vector folder. Its slot 0
// image is the 12x18 honeycomb torus, whose rounds fill the 7 beats that the timetable charges,
// so the engines take their whole charge. The test stops unless every phase has 7 beats.
task automatic use_full_profiles();
  vector_dir = {vector_dir, "/full"};
  read_image(0);
  for (int phase = 0; phase < int'(ProfilePhases); phase++) begin
    logic [63:0] header = image_word(0, phase, TablePhaseHeader, 0);
    if (header[55:48] != 8'(FullHoneycombBeats))
      $fatal(
          1,
          "%s/profile0.txt: phase %0d has %0d beats, not the full %0d",
          vector_dir,
          phase,
          header[55:48],
          FullHoneycombBeats
      );
  end
  $display("full-size vectors in %s, %0d beats a round", vector_dir, FullHoneycombBeats);
endtask

// every record as it is taken, with +record_trace
initial begin
  if ($test$plusargs("record_trace"))
    forever begin
      @(negedge clk_i);
      #1;
      if (rst_ni && frm_tvalid && frm_tready)
        $display("[%0d] record %s", cycle, record_text(frm_tdata));
    end
end

task automatic test_full_worst_case_aligned();
  use_full_profiles();
  test_worst_case_aligned();
endtask

task automatic test_full_worst_case_staggered();
  use_full_profiles();
  test_worst_case_staggered();
endtask

task automatic test_full_aligned_final_flush();
  use_full_profiles();
  test_aligned_final_flush();
endtask

task automatic test_full_revocation_final_jobs();
  use_full_profiles();
  test_revocation_final_jobs();
endtask

task automatic test_full_noisy_patch_isolation();
  use_full_profiles();
  test_noisy_patch_isolation();
endtask

// the color code goes to slot 2 only, because the full folder holds no slot 1 image
task automatic test_full_color_mix();
  use_full_profiles();
  bring_up(1);
  write_image(ColorSlot, ColorSlot, 1, 64);
  check_slot_state(ColorSlot, SLOT_ACTIVE);
  u_consumer.ready_percent = 100;
  run_load("color_mix", 1, 1);
endtask

`TB_TOP_TEST(full_worst_case_aligned)
`TB_TOP_TEST(full_worst_case_staggered)
`TB_TOP_TEST(full_aligned_final_flush)
`TB_TOP_TEST(full_revocation_final_jobs)
`TB_TOP_TEST(full_noisy_patch_isolation)
`TB_TOP_TEST(full_color_mix)

// ITER limits: maximum at most 32, guaranteed 1 to maximum, a refused write keeps the register
task automatic test_iter_fields();
  reset_dut();
  wait_ready();
  reg_check(REG_ITER, IterDefault, "ITER after reset", 32'h3F3F);

  // maximum above 32
  reg_write_error(REG_ITER, 32'h0000_210C, 1, "maximum 33");
  reg_check(REG_ITER, IterDefault, "ITER after maximum 33", 32'h3F3F);
  reg_write_error(REG_ITER, 32'h0000_3F0C, 1, "maximum 63");
  reg_write_error(REG_ITER, 32'h0000_3F3F, 1, "maximum 63, guaranteed 63");
  reg_write_error(REG_ITER, 32'h0000_2101, 1, "maximum 33, guaranteed 1");
  reg_check(REG_ITER, IterDefault, "ITER after refused maxima", 32'h3F3F);

  // at the limit, and bits outside the fields ignored
  reg_write_error(REG_ITER, 32'h0000_2020, 0, "maximum 32, guaranteed 32");
  reg_check(REG_ITER, 32'h0000_2020, "ITER at the limit", 32'h3F3F);
  reg_write_error(REG_ITER, 32'hFFFF_E0C5, 0, "maximum 32, guaranteed 5, bits outside the fields");
  reg_check(REG_ITER, 32'h0000_2005, "ITER with bits outside the fields", 32'hFFFF_FFFF);

  // the guaranteed field's own rule still holds below the limit
  reg_write_error(REG_ITER, 32'h0000_1000, 1, "guaranteed 0");
  reg_write_error(REG_ITER, 32'h0000_1011, 1, "guaranteed above maximum");
  reg_check(REG_ITER, 32'h0000_2005, "ITER after refused guaranteed values", 32'h3F3F);
  reg_write_error(REG_ITER, 32'h0000_0101, 0, "maximum 1, guaranteed 1");
  reg_check(REG_ITER, 32'h0000_0101, "ITER at one iteration", 32'h3F3F);
  reg_write(REG_ITER, IterDefault);
  reg_check(REG_ITER, IterDefault, "ITER restored", 32'h3F3F);
endtask

`TB_TOP_TEST(iter_fields)

localparam logic [31:0] IterCapped = 32'h0000_0E0C;
localparam int unsigned IterCappedMaximum = 14;
localparam logic [31:0] IrqLate = 32'h2;

// first late record at the frame port, offered and taken
longint late_offered = -1;
longint late_taken = -1;
bit irq_poll_stop = 0;
bit irq_poll_done = 0;
longint late_bit_read = -1;
int unsigned irq_reads = 0;

task automatic watch_late_records();
  late_offered = -1;
  late_taken = -1;
  fork
    while (late_taken < 0) begin
      @(negedge clk_i);
      #0.5;
      if (frm_tvalid && frm_tdata[27] && late_offered < 0) late_offered = cycle;
      if (frm_tvalid && frm_tready && frm_tdata[27]) late_taken = cycle;
    end
  join_none
endtask

// IRQ_STATUS read in alternate cycles, with irq_o checked in the cycle after each read against the
// enabled bits of that read
task automatic irq_status_poll(logic [31:0] enabled);
  logic [31:0] data;
  bit error;
  irq_poll_done = 0;
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(0, REG_IRQ_STATUS, 32'h0);
  forever begin
    longint read_cycle;
    @(negedge clk_i);
    direct_access(data, error);
    read_cycle = cycle;
    irq_reads++;
    if (error) $fatal(1, "apb: read of IRQ_STATUS got pslverr");
    if (data[1] && late_bit_read < 0) begin
      late_bit_read = read_cycle;
      if (late_offered < 0 || read_cycle < late_offered)
        tb_error($sformatf("IRQ_STATUS.late set in cycle %0d, before any late record was offered",
                           read_cycle));
    end
    if (!data[1] && late_bit_read >= 0) tb_error("IRQ_STATUS.late cleared without a write");
    if (!data[1] && late_taken >= 0 && read_cycle >= late_taken + 2)
      tb_error($sformatf("IRQ_STATUS.late clear in cycle %0d, a late record was taken in cycle %0d",
                         read_cycle, late_taken));
    @(negedge clk_i);
    #1;
    if (irq != |(data & enabled))
      tb_error($sformatf("irq %0d in the cycle after IRQ_STATUS read %08h with IRQ_ENABLE %08h", irq,
                         data, enabled));
    if (irq_poll_stop) break;
    direct_setup(0, REG_IRQ_STATUS, 32'h0);
  end
  direct_idle();
  irq_poll_done = 1;
endtask

// The rounds of final_flush, which give late records, with only the late cause enabled. The bit
// must be set from the first late record on, irq_o must follow the enabled bits one cycle later,
// and a write of 1 must clear both.
task automatic test_late_interrupt();
  logic [31:0] data;
  bit error;

  bring_up(1);
  u_consumer.ready_percent = 50;
  u_consumer.stall_percent = 3;
  u_consumer.stall_max = 200;
  load_scenario("final_flush");
  reg_write(REG_IRQ_ENABLE, IrqLate);
  enable_patches();
  foreach (setting[p]) u_source.period[p] = 600;
  u_source.period[0] = 150;
  u_source.period[1] = 300;
  u_source.period[3] = 150;
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    reg_write(patch_reg(p, P_PERIOD), u_source.period[p]);
  end
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS before the rounds", 32'h7);
  watch_late_records();
  irq_poll_stop = 0;
  fork
    irq_status_poll(IrqLate);
  join_none
  foreach (setting[p]) if (setting[p].used) u_source.begin_stream(p, 50 + 37 * p);
  wait_streams(60000);
  irq_poll_stop = 1;
  wait (irq_poll_done);
  check_all_patches();
  report_latency(0);
  $display("late interrupt: %0d reads, first late record offered in cycle %0d and taken in %0d, bit first read set in %0d",
           irq_reads, late_offered, late_taken, late_bit_read);
  if (u_sb.late_records == 0) $fatal(1, "late interrupt: the run gave no late record");
  if (late_bit_read < 0) tb_error("IRQ_STATUS.late never read set");

  // enable and clear
  reg_check(REG_IRQ_STATUS, IrqLate, "IRQ_STATUS after the late records", 32'h7);
  if (!irq) tb_error("irq low with the late cause set and enabled");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  if (irq) tb_error("irq high with the late cause disabled");
  reg_check(REG_IRQ_STATUS, IrqLate, "IRQ_STATUS with the late cause disabled", 32'h7);
  reg_write(REG_IRQ_ENABLE, IrqLate);
  wait_cycles(2);
  if (!irq) tb_error("irq low once the late cause was enabled again");
  reg_write(REG_IRQ_STATUS, 32'h0);
  reg_write(REG_IRQ_STATUS, 32'h5);
  reg_check(REG_IRQ_STATUS, IrqLate, "IRQ_STATUS after writes of 0 to the late bit", 32'h7);

  // the clear reaches irq_o one cycle after the register
  wait_apb_idle();
  @(negedge clk_i);
  direct_setup(1, REG_IRQ_STATUS, IrqLate);
  @(negedge clk_i);
  direct_access(data, error);
  if (error) $fatal(1, "apb: write of IRQ_STATUS got pslverr");
  @(negedge clk_i);
  direct_idle();
  #1;
  if (!irq) tb_error("irq low in the cycle after the clear's access, while IRQ_STATUS was still set");
  @(negedge clk_i);
  #1;
  if (irq) tb_error("irq high two cycles after the clear");
  reg_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the clear", 32'h7);
  if (irq) tb_error("irq high after the clear");
endtask

// ITER maximum 14 with patch 7 never converging at the largest weight: no record may report more
// than 14 iterations, and patch 7 must have run extras up to that limit.
task automatic test_iter_maximum_applied();
  int unsigned above = 0;
  int unsigned at_maximum = 0;
  int unsigned extra = 0;
  bring_up(1);
  u_consumer.ready_percent = 100;
  reg_write(REG_ITER, IterCapped);
  reg_check(REG_ITER, IterCapped, "ITER maximum 14", 32'h3F3F);
  run_scenario("noisy_patch_isolation_b", 600, 5, 0, 60000);
  foreach (u_sb.observed[p]) begin
    foreach (u_sb.observed[p][k]) begin
      logic [63:0] data = u_sb.observed[p][k].data;
      if (data[29]) continue;
      if (data[35:30] > IterCappedMaximum) begin
        above++;
        tb_error($sformatf("record of patch %0d ran %0d iterations with ITER maximum %0d: %s", p,
                           data[35:30], IterCappedMaximum, record_text(data)));
      end
      if (data[35:30] == IterCappedMaximum) at_maximum++;
      if (p == 7 && data[35:30] > Guaranteed) extra++;
    end
  end
  $display("iter maximum: %0d records at %0d iterations, %0d above, %0d of patch 7 with extras",
           at_maximum, IterCappedMaximum, above, extra);
  if (extra == 0) tb_error("patch 7 ran no extra iteration, so the maximum was never reached");
endtask

`TB_TOP_TEST(late_interrupt)
`TB_TOP_TEST(iter_maximum_applied)

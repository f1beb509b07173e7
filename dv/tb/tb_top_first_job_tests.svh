// first jobs of an experiment at full load

// Every patch sends one experiment of nine rounds at one round per microsecond, so its first
// job is followed by a final one. No job converges on the random syndromes, and a first job
// placed alone can reserve extras before any other patch's job is predicted.
localparam int unsigned FirstJobPatches = 8;

typedef int unsigned first_job_weights_t[FirstJobPatches];

task automatic run_first_job_extras(int unsigned stagger, first_job_weights_t weights);
  int unsigned extra = 0;
  bring_up(1);
  u_consumer.ready_percent = 100;
  load_scenario("first_job_extras");
  foreach (weights[p]) setting[p].weight = weights[p];
  enable_patches();

  // P_PERIOD and ITER keep their reset values
  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    u_source.period[p] = PERIOD_DEFAULT;
    u_source.begin_stream(p, 50 + stagger * p);
  end
  wait_streams(60000);
  check_all_patches();

  foreach (setting[p]) begin
    if (!setting[p].used) continue;
    foreach (u_sb.observed[p][k]) begin
      observed_t o = u_sb.observed[p][k];
      if (o.data[35:30] > Guaranteed) begin
        extra++;
        $display("extras: patch %0d weight %0d record %0d, %0d iterations, latency %0d: %s", p,
                 weights[p], k, o.data[35:30], o.latency, record_text(o.data));
      end
      if (!o.data[26])
        tb_error($sformatf("first jobs: a record converged: %s", record_text(o.data)));
      if (o.latency > DEADLINE_CYCLES || o.data[27])
        tb_error($sformatf("first jobs: latency %0d above the deadline: %s", o.latency,
                           record_text(o.data)));
    end
  end
  $display("first jobs: %0d records, %0d with extras, largest latency %0d cycles",
           u_sb.latency_records, extra, u_sb.latency_max);
  report_latency(1);
endtask

task automatic test_first_job_extras();
  run_first_job_extras(75, '{63, 63, 63, 63, 53, 63, 62, 48});
endtask

task automatic test_first_job_extras_aligned();
  run_first_job_extras(5, '{default: 63});
endtask

task automatic test_first_job_extras_staggered();
  run_first_job_extras(75, '{default: 63});
endtask

task automatic test_full_first_job_extras();
  use_full_profiles();
  test_first_job_extras();
endtask

task automatic test_full_first_job_extras_aligned();
  use_full_profiles();
  test_first_job_extras_aligned();
endtask

task automatic test_full_first_job_extras_staggered();
  use_full_profiles();
  test_first_job_extras_staggered();
endtask

`TB_TOP_TEST(first_job_extras)
`TB_TOP_TEST(first_job_extras_aligned)
`TB_TOP_TEST(first_job_extras_staggered)
`TB_TOP_TEST(full_first_job_extras)
`TB_TOP_TEST(full_first_job_extras_aligned)
`TB_TOP_TEST(full_first_job_extras_staggered)

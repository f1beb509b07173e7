package fbp_syndrome_pkg;

  import fbp_pkg::*;

  localparam int unsigned BEAT_WORDS = BEATS_PER_SLICE * LANES / LANES_PER_WORD;

  // profile tables as written at the profile port, for the syndrome check
  logic [AXI_DATA_W-1:0] phase_header[PROFILES][PHASES];
  logic [AXI_DATA_W-1:0] beat_word[PROFILES][PHASES][BEAT_WORDS];

  // what the syndrome check has seen since time zero, and whether a check is bound at all
  bit bound = 0;
  int unsigned converged_results = 0;
  int unsigned failed_results = 0;
  int unsigned checks_compared = 0;
  int unsigned histories_compared = 0;

  function automatic void clear_tables();
    for (int s = 0; s < PROFILES; s++) begin
      for (int f = 0; f < PHASES; f++) begin
        phase_header[s][f] = '0;
        for (int k = 0; k < BEAT_WORDS; k++) beat_word[s][f][k] = '0;
      end
    end
  endfunction

endpackage

package fbp_tb_pkg;

  import fbp_pkg::*;

  // register map
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CONFIG = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_ITER = 16'h00C;
  localparam logic [15:0] REG_TIME = 16'h010;
  localparam logic [15:0] REG_STORE_STATUS = 16'h014;
  localparam logic [15:0] REG_MALFORMED = 16'h018;
  localparam logic [15:0] REG_STALE = 16'h01C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] REG_PATCH_BASE = 16'h100;
  localparam logic [15:0] REG_PATCH_STRIDE = 16'h040;

  localparam logic [15:0] P_CTRL = 16'h00;
  localparam logic [15:0] P_PROFILE = 16'h04;
  localparam logic [15:0] P_ACTIVE = 16'h08;
  localparam logic [15:0] P_PERIOD = 16'h0C;
  localparam logic [15:0] P_STATUS = 16'h10;
  localparam logic [15:0] P_ROUNDS = 16'h14;
  localparam logic [15:0] P_JOBS = 16'h18;
  localparam logic [15:0] P_COMMITS = 16'h1C;
  localparam logic [15:0] P_DROPS = 16'h20;
  localparam logic [15:0] P_REPEATS = 16'h24;
  localparam logic [15:0] P_FAILURES = 16'h28;
  localparam logic [15:0] P_LATE = 16'h2C;
  localparam logic [15:0] P_MAX_LATENCY = 16'h30;
  localparam logic [15:0] P_FAULTS = 16'h34;
  localparam logic [15:0] P_WEIGHT = 16'h38;
  localparam logic [15:0] P_OSD = 16'h3C;

  localparam logic [31:0] ID_VALUE = 32'h4642_5044;
  localparam int unsigned PERIOD_DEFAULT = 600;

  function automatic logic [15:0] patch_reg(int unsigned patch, logic [15:0] offset);
    return REG_PATCH_BASE + REG_PATCH_STRIDE * 16'(patch) + offset;
  endfunction

  function automatic logic [31:0] p_ctrl_value(bit enable, int unsigned window, int unsigned commit,
                                               bit flush);
    return {15'd0, flush, 4'd0, 4'(commit), 4'(window), 3'd0, enable};
  endfunction

  function automatic logic [31:0] p_profile_value(int unsigned slot, int unsigned phase,
                                                  int unsigned effective);
    return {16'(effective), 9'd0, 3'(phase), 2'd0, 2'(slot)};
  endfunction

  // patch states
  typedef enum int {
    ST_DISABLED = 0,
    ST_ARMED    = 1,
    ST_RUNNING  = 2,
    ST_ENDING   = 3,
    ST_FAULTED  = 4,
    ST_FLUSHING = 5
  } patch_state_e;

  // profile port address
  function automatic logic [31:0] prof_addr(int unsigned slot, int unsigned phase,
                                            int unsigned kind, int unsigned index);
    return (32'(slot) << 20) | (32'(phase) << 17) | (32'(kind) << 14) | (32'(index) << 3);
  endfunction

  localparam int unsigned SLOT_PHASE = 7;
  localparam int unsigned TABLE_ACTIVATE = 7;

  // frame-update record fields
  typedef struct {
    int unsigned patch;
    int unsigned first_round;
    int unsigned rounds;
    int unsigned observables;
    bit          failed;
    int unsigned iterations;
    bit          final_job;
    bit          fault;
    int unsigned cause;
    int unsigned experiment;
    int unsigned job;
  } expect_t;

  typedef struct {
    logic [63:0] data;
    longint      offered;
    int unsigned latency;
  } observed_t;

  function automatic logic [63:0] record_key(logic [63:0] data);
    logic [63:0] key;
    key = data;
    key[53:38] = '0;
    key[27] = 1'b0;
    return key;
  endfunction

  function automatic string record_text(logic [63:0] data);
    return $sformatf(
        "patch %0d first %04h rounds %0d obs %0d failed %0d late %0d final %0d fault %0d cause %0d iter %0d latency %0d reserved %0h/%0h",
        data[3:0],
        data[19:4],
        data[23:20],
        data[25:24],
        data[26],
        data[27],
        data[28],
        data[29],
        data[56:54],
        data[35:30],
        data[53:38],
        data[63:57],
        data[37:36]
    );
  endfunction

  function automatic string expect_text(expect_t e);
    return $sformatf(
        "patch %0d first %04h rounds %0d obs %0d failed %0d final %0d fault %0d cause %0d iter %0d",
        e.patch,
        e.first_round,
        e.rounds,
        e.observables,
        e.failed,
        e.final_job,
        e.fault,
        e.cause,
        e.iterations
    );
  endfunction

  // round packets of the readout source
  typedef struct {
    int unsigned experiment;
    int unsigned round;
    bit          start;
    bit          last_round;
    logic [63:0] data[ROUND_BEATS];
  } round_packet_t;

  typedef struct {
    logic [63:0] data;
    logic [23:0] user;
    logic        last;
  } stream_beat_t;

  // result headers at the commit unit's input, written by the tap bound to the result net
  bit result_tap_bound = 0;
  bit header_next = 0;
  int unsigned header_next_patch = 0;
  int unsigned header_next_epoch = 0;
  int unsigned header_next_start = 0;
  int unsigned result_headers[MAX_PATCHES];

  // last beats of stored rounds taken by the detector former, written by the tap bound to it, on a
  // cycle count that a test can also read when it samples a port
  typedef struct {
    int unsigned patch;
    int unsigned round;
    longint      cycle;
  } former_take_t;

  bit former_tap_bound = 0;
  bit former_tap_on = 0;
  longint former_cycle = 0;
  former_take_t former_takes[$];

  // xorshift generator, so that a seed gives the same stimulus in every simulator
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (64'(seed) * 64'hBF58_476D_1CE4_E5B9);
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rng_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rng_range(int unsigned low, int unsigned high);
    return low + rng_next() % (high - low + 1);
  endfunction

  function automatic bit rng_percent(int unsigned percent);
    return rng_next() % 100 < percent;
  endfunction

endpackage

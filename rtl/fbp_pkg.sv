package fbp_pkg;

  // fixed sizes
  localparam int unsigned MAX_PATCHES = 8;
  localparam int unsigned MAX_WINDOW = 8;
  localparam int unsigned MAX_ENGINES = 4;
  localparam int unsigned CHECKS_PER_ROUND = 288;
  localparam int unsigned DETS_PER_ROUND = 96;
  localparam int unsigned MECHS_PER_ROUND = 288;
  localparam int unsigned EDGES_PER_ROUND = 864;
  localparam int unsigned LANES = 128;
  localparam int unsigned BANKS = 160;
  localparam int unsigned BEATS_PER_SLICE = 7;
  // beat words of a phase in the profile image and the tables, one beat more than a slice may use
  localparam int unsigned IMAGE_BEATS = 8;
  localparam int unsigned MAX_WINDOW_BEATS = MAX_WINDOW * BEATS_PER_SLICE;
  localparam int unsigned DET_TERMS = 12;
  localparam int unsigned MAX_LOOKBACK = 6;
  localparam int unsigned HISTORY_ROUNDS = 6;
  localparam int unsigned PROFILES = 4;
  localparam int unsigned PHASES = 6;
  localparam int unsigned PRIOR_W = 5;
  localparam int unsigned ROUND_W = 16;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned ITER_W = 6;
  localparam int unsigned DET_SLOTS = 16;
  localparam int unsigned RESTART_LEGS = 4;
  localparam int unsigned OBSERVABLES = 2;

  // derived widths
  localparam int unsigned PATCH_W = 4;
  localparam int unsigned ENGINE_W = 2;
  localparam int unsigned PROFILE_W = $clog2(PROFILES);
  localparam int unsigned PHASE_W = 3;
  localparam int unsigned CHECK_W = $clog2(CHECKS_PER_ROUND);
  localparam int unsigned DET_W = $clog2(DETS_PER_ROUND);
  localparam int unsigned MECH_W = $clog2(MECHS_PER_ROUND);
  localparam int unsigned LOOKBACK_W = 3;
  localparam int unsigned BEAT_W = $clog2(IMAGE_BEATS);
  localparam int unsigned WINDOW_W = 4;
  localparam int unsigned SLOT_W = $clog2(DET_SLOTS);
  localparam int unsigned SINCE_W = 3;
  localparam int unsigned BANK_W = $clog2(BANKS);

  // Mechanism m of window slot t has the linear index g = 289 t + m and sits in bank g mod B
  // at entry g div B. Index 288 of every slot is unused. History rounds have t from -6 to -1,
  // so their entries are negative.
  localparam int unsigned SLOT_STRIDE = MECHS_PER_ROUND + 1;

  // entries of a bank that hold the given window, for a build of the given banks
  function automatic int unsigned bank_entries(int unsigned window, int unsigned banks);
    return (window * SLOT_STRIDE + banks - 1) / banks;
  endfunction

  // negative entries of a bank that hold the history rounds
  function automatic int unsigned history_entries(int unsigned banks);
    return (HISTORY_ROUNDS * SLOT_STRIDE + banks - 1) / banks;
  endfunction

  // bank and entry offsets of window slot s, (289 s) mod B and (289 s) div B, for constant
  // arguments only
  function automatic int unsigned slot_bank_offset(int unsigned slot, int unsigned banks);
    return (slot * SLOT_STRIDE) % banks;
  endfunction

  function automatic int unsigned slot_entry_offset(int unsigned slot, int unsigned banks);
    return (slot * SLOT_STRIDE) / banks;
  endfunction

  localparam int unsigned BANK_ENTRIES = bank_entries(MAX_WINDOW, BANKS);
  localparam int unsigned HISTORY_ENTRIES = history_entries(BANKS);
  localparam int unsigned ENTRY_W = $clog2(BANK_ENTRIES);
  localparam int unsigned GAMMA_W = 4;
  localparam int unsigned ALPHA_W = 4;

  // timing constants of the specification
  localparam int unsigned PIPE_DEPTH = 17;
  localparam int unsigned DEADLINE_CYCLES = 2400;
  localparam int unsigned LEG_SWITCH_CYCLES = 32;

  // stream widths
  localparam int unsigned AXIS_DATA_W = 64;
  localparam int unsigned SYN_USER_W = 24;
  localparam int unsigned ROUND_BEATS = 5;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned FLIT_W = 128;
  localparam int unsigned TABLE_DATA_W = 64;

  // packet sizes in flits
  localparam int unsigned JOB_HEADER_FLITS = 2;
  localparam int unsigned HISTORY_FLITS = (HISTORY_ROUNDS * MECHS_PER_ROUND + FLIT_W - 1) / FLIT_W;
  localparam int unsigned MAX_JOB_FLITS =
      JOB_HEADER_FLITS + 2 * ((MAX_WINDOW * DETS_PER_ROUND + FLIT_W - 1) / FLIT_W) + HISTORY_FLITS;
  localparam int unsigned RESULT_HEADER_FLITS = 1;
  localparam int unsigned MAX_RESULT_FLITS =
      RESULT_HEADER_FLITS + (MAX_WINDOW * MECHS_PER_ROUND + FLIT_W - 1) / FLIT_W;
  localparam int unsigned JOB_LEN_W = $clog2(MAX_JOB_FLITS + 1);
  // decision rows of a result, one a flit after the header
  localparam int unsigned DECISION_ROWS = MAX_RESULT_FLITS - RESULT_HEADER_FLITS;
  localparam int unsigned DECISION_ROW_W = $clog2(DECISION_ROWS);

  // configuration
  typedef struct packed {
    int unsigned patches;
    int unsigned window_rounds;
    int unsigned engines;
    int unsigned msg_width;
    int unsigned job_stages;
    int unsigned table_stages;
    int unsigned result_stages;
  } fbp_cfg_t;

  localparam fbp_cfg_t FBP_DEFAULT_CFG = '{
      patches: 8,
      window_rounds: 8,
      engines: 4,
      msg_width: 6,
      job_stages: 4,
      table_stages: 4,
      result_stages: 4
  };

  function automatic int unsigned job_flits(int unsigned window);
    return JOB_HEADER_FLITS + 2 * ((window * DETS_PER_ROUND + FLIT_W - 1) / FLIT_W) + HISTORY_FLITS;
  endfunction

  function automatic int unsigned result_flits(int unsigned rounds);
    return RESULT_HEADER_FLITS + (rounds * MECHS_PER_ROUND + FLIT_W - 1) / FLIT_W;
  endfunction

  typedef logic [PATCH_W-1:0] patch_t;
  typedef logic [ENGINE_W-1:0] engine_t;
  typedef logic [ROUND_W-1:0] round_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [PROFILE_W-1:0] profile_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [WINDOW_W-1:0] window_t;

  // syndrome stream, AXI4-Stream slave
  typedef struct packed {
    logic [1:0] reserved;
    logic   last_round;
    logic   start;
    round_t round;
    patch_t patch;
  } fbp_syn_user_t;

  typedef struct packed {
    logic                   tvalid;
    logic [AXIS_DATA_W-1:0] tdata;
    fbp_syn_user_t          tuser;
    logic                   tlast;
  } fbp_syn_req_t;

  typedef struct packed {logic tready;} fbp_syn_rsp_t;

  // frame-update stream, AXI4-Stream master
  typedef enum logic [2:0] {
    FAULT_NONE      = 3'd0,
    FAULT_MISSING   = 3'd1,
    FAULT_SHARE     = 3'd2,
    FAULT_DET_FULL  = 3'd3
  } fbp_fault_e;

  typedef struct packed {
    logic [6:0] reserved;
    fbp_fault_e fault_cause;
    logic [15:0] latency;
    logic [1:0] reserved_iter;
    iter_t      iterations;
    logic       fault;
    logic       final_job;
    logic       late;
    logic       failed;
    logic [OBSERVABLES-1:0] observables;
    window_t    rounds;
    round_t     first_round;
    patch_t     patch;
  } fbp_frame_record_t;

  typedef struct packed {
    logic                   tvalid;
    logic [AXIS_DATA_W-1:0] tdata;
    logic                   tlast;
  } fbp_frm_req_t;

  typedef struct packed {logic tready;} fbp_frm_rsp_t;

  // profile write port, AXI4 write channels only
  typedef struct packed {
    logic                  awvalid;
    logic [AXI_ID_W-1:0]   awid;
    logic [AXI_ADDR_W-1:0] awaddr;
    logic [7:0]            awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic                  wvalid;
    logic [AXI_DATA_W-1:0] wdata;
    logic [AXI_DATA_W/8-1:0] wstrb;
    logic                  wlast;
    logic                  bready;
  } fbp_axi_w_req_t;

  typedef struct packed {
    logic                awready;
    logic                wready;
    logic                bvalid;
    logic [AXI_ID_W-1:0] bid;
    logic [1:0]          bresp;
  } fbp_axi_w_rsp_t;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // register port, APB4
  typedef struct packed {
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_ADDR_W-1:0] paddr;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_DATA_W/8-1:0] pstrb;
    logic [2:0]            pprot;
  } fbp_apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } fbp_apb_rsp_t;

  // ingress to detector former, one beat of a stored round
  typedef struct packed {
    patch_t patch;
    round_t round;
    logic   start;
    logic   last_round;
    stamp_t stamp;
    logic [$clog2(ROUND_BEATS)-1:0] beat;
    logic   last;
    logic [AXIS_DATA_W-1:0] data;
  } fbp_round_beat_t;

  // detector former to window manager, one formed round
  typedef struct packed {
    patch_t   patch;
    round_t   round;
    logic     start;
    logic     last_round;
    stamp_t   stamp;
    profile_t profile;
    phase_t   phase;
    logic [SINCE_W-1:0] since_start;
    logic [SINCE_W-1:0] since_swap;
    logic [DETS_PER_ROUND-1:0] detectors;
    logic [DETS_PER_ROUND-1:0] enables;
  } fbp_det_round_t;

  // per-slot tag carried by jobs and results
  typedef struct packed {
    profile_t profile;
    phase_t   phase;
    logic [SINCE_W-1:0] since_start;
    logic [SINCE_W-1:0] since_swap;
  } fbp_slot_tag_t;

  localparam int unsigned SLOT_TAG_W = $bits(fbp_slot_tag_t);

  // job packet header, flit 0
  typedef struct packed {
    logic [FLIT_W-53-1:0] reserved;
    stamp_t  deadline;
    logic    final_job;
    window_t commit_rounds;
    window_t window_rounds;
    round_t  window_start;
    epoch_t  epoch;
    patch_t  patch;
  } fbp_job_header_t;

  // job packet header, flit 1
  typedef struct packed {
    logic [FLIT_W-MAX_WINDOW*SLOT_TAG_W-1:0] reserved;
    fbp_slot_tag_t [MAX_WINDOW-1:0] tags;
  } fbp_job_tags_t;

  // result packet header, flit 0
  typedef struct packed {
    logic [FLIT_W-MAX_WINDOW*(PROFILE_W+PHASE_W)-64-1:0] reserved;
    logic [MAX_WINDOW-1:0][PROFILE_W+PHASE_W-1:0] profile_phase;
    logic [2:0] reserved_status;
    logic       osd_none;
    logic       osd_found;
    stamp_t     deadline;
    engine_t    engine;
    logic       revoked;
    logic       converged;
    iter_t      iterations;
    logic       final_job;
    window_t    commit_rounds;
    round_t     window_start;
    epoch_t     epoch;
    patch_t     patch;
  } fbp_result_header_t;

  // subnetwork flits
  typedef struct packed {
    engine_t           dest;
    logic              last;
    logic [FLIT_W-1:0] data;
  } fbp_job_flit_t;

  typedef struct packed {
    engine_t           source;
    logic              last;
    logic [FLIT_W-1:0] data;
  } fbp_result_flit_t;

  typedef enum logic [2:0] {
    TABLE_SLOT_HEADER  = 3'd0,
    TABLE_PHASE_HEADER = 3'd1,
    TABLE_DETECTORS    = 3'd2,
    TABLE_BEATS        = 3'd3,
    TABLE_PRIORS       = 3'd4,
    TABLE_OBSERVABLES  = 3'd5,
    TABLE_FENCE        = 3'd7
  } fbp_table_kind_e;

  localparam int unsigned TABLE_INDEX_W = 11;

  typedef struct packed {
    fbp_table_kind_e          kind;
    profile_t                 profile;
    phase_t                   phase;
    logic [TABLE_INDEX_W-1:0] index;
    logic [TABLE_DATA_W-1:0]  data;
  } fbp_table_flit_t;

  // profile image words
  localparam int unsigned LANE_WORD_W = 32;

  typedef struct packed {
    logic       valid;
    logic [1:0] swap_rule;
    logic       start_rule;
    logic [LOOKBACK_W-1:0] offset;
    logic [CHECK_W-1:0]    check;
  } fbp_det_term_t;

  localparam int unsigned TERMS_PER_WORD = 4;
  localparam int unsigned WORDS_PER_DET = 3;

  typedef enum logic [1:0] {
    SWAP_KEEP    = 2'd0,
    SWAP_DROP    = 2'd1,
    SWAP_DISABLE = 2'd2
  } fbp_swap_rule_e;

  typedef struct packed {
    logic [LANE_WORD_W-DET_W-16-1:0] reserved;
    logic [DET_W-1:0]      det;
    logic                  reserved_lane;
    logic                  valid;
    logic                  keep;
    logic                  first;
    logic [LOOKBACK_W-1:0] back;
    logic [MECH_W-1:0]     mech;
  } fbp_lane_t;

  localparam int unsigned LANES_PER_WORD = AXI_DATA_W / LANE_WORD_W;
  localparam int unsigned LANE_STORE_W = DET_W + 1 + 1 + 1 + LOOKBACK_W + MECH_W;

  // continued[b]: the last check of beat b goes on in lane 0 of beat b + 1
  typedef struct packed {
    logic [IMAGE_BEATS-1:0]     continued;
    logic [7:0]                 beats;
    logic [15:0]                mechanisms;
    logic [15:0]                detectors;
    logic [15:0]                checks;
  } fbp_phase_header_t;

  localparam int unsigned PRIORS_PER_WORD = 12;
  localparam int unsigned PRIOR_WORDS = (MECHS_PER_ROUND + PRIORS_PER_WORD - 1) / PRIORS_PER_WORD;
  localparam int unsigned MASKS_PER_WORD = 32;
  localparam int unsigned MASK_WORDS = (MECHS_PER_ROUND + MASKS_PER_WORD - 1) / MASKS_PER_WORD;

  typedef struct packed {
    logic [3:0]         reserved_high;
    logic [GAMMA_W-1:0] gamma;
    logic [1:0]         reserved_low;
    logic [ITER_W-1:0]  iterations;
  } fbp_leg_t;

  typedef struct packed {
    fbp_leg_t [RESTART_LEGS-1:1] legs;
    logic [3:0]         reserved_alpha;
    logic [ALPHA_W-1:0] alpha;
    logic [3:0]         reserved_phases;
    logic [3:0]         phases;
  } fbp_slot_header_t;

  // scheduler and engine sideband
  // tag: the job a start names, and the job a grant or revoke is meant for
  // osd: the start reserves the ordered-statistics pass
  typedef struct packed {
    logic  start;
    logic  tag;
    iter_t guaranteed;
    iter_t extra;
    logic  osd;
    logic  grant_extra;
    logic  revoke;
  } fbp_sched_to_engine_t;

  // stored: a started job that has not begun decoding
  typedef struct packed {
    logic   idle;
    logic   stored;
    logic   ending;
    logic   iteration_done;
    iter_t  iterations;
    patch_t patch;
  } fbp_engine_to_sched_t;

  // window manager and scheduler
  typedef struct packed {
    logic    valid;
    stamp_t  deadline;
    logic    final_job;
    window_t window;
    logic [JOB_LEN_W-1:0] flits;
  } fbp_job_request_t;

  // start or end-of-experiment round as it leaves the ingress
  typedef struct packed {
    logic   start;
    logic   last_round;
    patch_t patch;
    stamp_t stamp;
  } fbp_round_event_t;

  // timetable charge terms of the scheduling chapter
  localparam int unsigned DISPATCH_CYCLES = 7;
  localparam int unsigned COMMIT_CYCLES = 10;
  localparam int unsigned CHARGE_LOAD = DISPATCH_CYCLES + MAX_JOB_FLITS;
  localparam int unsigned CHARGE_UNLOAD = 2 * MAX_RESULT_FLITS - RESULT_HEADER_FLITS;
  localparam int unsigned WIND_DOWN = (MAX_ENGINES - 1) * MAX_RESULT_FLITS + COMMIT_CYCLES;
  localparam int unsigned MAX_EXTRA = 32;
  localparam int unsigned FORM_ALLOWANCE = 272;
  localparam int unsigned REVOKE_CYCLES = PIPE_DEPTH + CHARGE_UNLOAD;
  localparam int unsigned LOAD_OVERLAP =
      (CHARGE_LOAD < CHARGE_UNLOAD) ? CHARGE_LOAD : CHARGE_UNLOAD;

  // The packet streams share one reader that starts a job every max(W, 6) cycles, so grants at
  // least this far apart never wait for it and CHARGE_LOAD needs no queue term.
  localparam int unsigned GRANT_SPACING = (MAX_WINDOW > 6) ? MAX_WINDOW : 6;

  // L_max(W), the slots of one iteration of a window of W rounds
  function automatic int unsigned iteration_slots(int unsigned window);
    return (BEATS_PER_SLICE * window > PIPE_DEPTH) ? BEATS_PER_SLICE * window : PIPE_DEPTH;
  endfunction

  // A job that runs extra iterations can switch restart legs before each of the first three,
  // so each of those is charged a leg switch on top of its iteration.
  function automatic int unsigned leg_switch_time(int unsigned extra);
    return ((extra < RESTART_LEGS - 1) ? extra : RESTART_LEGS - 1) * LEG_SWITCH_CYCLES;
  endfunction

  // charged time of x extra iterations of a window of W rounds
  function automatic int unsigned extra_time(int unsigned extra, int unsigned window);
    return extra * iteration_slots(window) + leg_switch_time(extra);
  endfunction

  typedef struct packed {
    logic    valid;
    patch_t  patch;
    engine_t engine;
  } fbp_job_grant_t;

  // ordered-statistics pass: candidates kept (M) and rows of the elimination array (R)
  localparam int unsigned OSD_CANDIDATES = 128;
  localparam int unsigned OSD_ROWS = 384;
  localparam int unsigned OSD_RANK_W = $clog2(OSD_CANDIDATES);
  localparam int unsigned OSD_ROW_W = $clog2(OSD_ROWS + 1);

  // sub-rows of a bank row in the count and rank passes, and rows written a cycle
  localparam int unsigned OSD_COUNT_SPLIT = 2;
  localparam int unsigned OSD_RANK_SPLIT = 4;
  localparam int unsigned OSD_WRITE_SLOTS = 8;

  // step cycles of the pass beyond the bank rows, beats and columns, for a bank read
  // latency of at most OSD_READ_LATENCY
  localparam int unsigned OSD_READ_LATENCY = 2;
  localparam int unsigned OSD_RANK_LATENCY = 16;
  localparam int unsigned OSD_GATHER_LATENCY = 8;
  localparam int unsigned OSD_ELIMINATION_LATENCY = 4;
  localparam int unsigned OSD_DECISION_LATENCY = 6;

  typedef enum logic [1:0] {
    OSD_FOUND       = 2'd0,
    OSD_UNREACHED   = 2'd1,
    OSD_ROWS_OVER   = 2'd2,
    OSD_UNSPANNED   = 2'd3
  } fbp_osd_outcome_e;

  // T_OSD(W): the count and rank passes over the bank rows, one gathering pass of the window's
  // beats with at most R / OSD_WRITE_SLOTS cycles of row writes held, at most M + 1
  // elimination steps and the decision write over the bank rows
  function automatic int unsigned osd_time(int unsigned window);
    return (OSD_COUNT_SPLIT + OSD_RANK_SPLIT) * bank_entries(window, BANKS) + OSD_RANK_LATENCY +
        iteration_slots(window) + PIPE_DEPTH + OSD_GATHER_LATENCY + OSD_ROWS / OSD_WRITE_SLOTS +
        OSD_CANDIDATES + OSD_ELIMINATION_LATENCY + bank_entries(window, BANKS) +
        OSD_DECISION_LATENCY;
  endfunction

  // credit of the pass, ceil(T_OSD(W) / L_max(W))
  function automatic int unsigned osd_credit(int unsigned window);
    return (osd_time(window) + iteration_slots(window) - 1) / iteration_slots(window);
  endfunction

  // charge(W, x, o) of a job with G guaranteed iterations, x extras and the pass when o is 1
  function automatic int unsigned charge(int unsigned window, int unsigned guaranteed,
                                         int unsigned extra, int unsigned osd = 0);
    return CHARGE_LOAD + guaranteed * iteration_slots(window) + extra_time(extra, window) +
        osd * osd_time(window) + PIPE_DEPTH + CHARGE_UNLOAD;
  endfunction

  // per-patch fault report to the registers
  typedef struct packed {
    logic       valid;
    patch_t     patch;
    fbp_fault_e cause;
  } fbp_fault_event_t;

  // store slot states
  typedef enum logic [1:0] {
    SLOT_EMPTY   = 2'd0,
    SLOT_LOADING = 2'd1,
    SLOT_CHECKING = 2'd2,
    SLOT_ACTIVE  = 2'd3
  } fbp_slot_state_e;

endpackage

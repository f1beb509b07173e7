package fbp_det_former_pkg;

  localparam int unsigned WINDOW_ROWS = fbp_pkg::MAX_LOOKBACK + 1;
  localparam int unsigned GROUP_DETS = 4;
  localparam int unsigned GROUPS = fbp_pkg::DETS_PER_ROUND / GROUP_DETS;
  localparam int unsigned HEADERS = fbp_pkg::PROFILES * fbp_pkg::PHASES;
  localparam int unsigned DEF_ADDR_W = $clog2(HEADERS * GROUPS);
  localparam int unsigned PHASE_COUNT_W = 4;
  localparam int unsigned CHECK_COUNT_W = $clog2(fbp_pkg::CHECKS_PER_ROUND + 1);
  localparam int unsigned DET_COUNT_W = $clog2(fbp_pkg::DETS_PER_ROUND + 1);

  typedef logic [fbp_pkg::SINCE_W-1:0] since_t;

  // a round's tags as it passes the stages
  typedef struct packed {
    fbp_pkg::patch_t        patch;
    fbp_pkg::round_t        round;
    logic                   start;
    logic                   last_round;
    fbp_pkg::stamp_t        stamp;
    logic                   selected;
    fbp_pkg::profile_t      profile;
    fbp_pkg::phase_t        phase;
    since_t                 since_start;
    since_t                 since_swap;
    logic [DET_COUNT_W-1:0] detectors;
  } round_meta_t;

  // profile, phase and boundaries decided for a round
  typedef struct packed {
    logic              selected;
    fbp_pkg::profile_t profile;
    fbp_pkg::phase_t   phase;
    since_t            since_start;
    since_t            since_swap;
  } selection_t;

  typedef logic [WINDOW_ROWS-1:0][fbp_pkg::CHECKS_PER_ROUND-1:0] check_window_t;

endpackage

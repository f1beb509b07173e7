module fbp_profile_mirror
  import fbp_pkg::*;
  import fbp_syndrome_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    awvalid_i,
    input logic                    awready_i,
    input logic [  AXI_ADDR_W-1:0] awaddr_i,
    input logic [             7:0] awlen_i,
    input logic [             2:0] awsize_i,
    input logic [             1:0] awburst_i,
    input logic                    wvalid_i,
    input logic                    wready_i,
    input logic [  AXI_DATA_W-1:0] wdata_i,
    input logic [AXI_DATA_W/8-1:0] wstrb_i,
    input logic                    wlast_i,
    input logic                    bvalid_i,
    input logic                    bready_i,
    input logic [             1:0] bresp_i
);

  localparam int unsigned SlotPhase = 7;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } address_t;

  address_t addresses[$];
  logic [AXI_DATA_W-1:0] beats[$][$];
  bit full_strobe[$][$];
  logic [AXI_DATA_W-1:0] open_beats[$];
  bit open_strobe[$];

  function automatic int unsigned table_words(int unsigned kind);
    case (kind)
      TABLE_SLOT_HEADER, TABLE_PHASE_HEADER, TABLE_FENCE: return 1;
      TABLE_DETECTORS: return DETS_PER_ROUND * WORDS_PER_DET;
      TABLE_BEATS: return BEAT_WORDS;
      TABLE_PRIORS: return PRIOR_WORDS;
      TABLE_OBSERVABLES: return MASK_WORDS;
      default: return 0;
    endcase
  endfunction

  // the address checks of the profile port, without the slot-in-use rule
  function automatic bit address_fits(address_t a);
    int unsigned phase = a.addr[19:17];
    int unsigned kind = a.addr[16:14];
    int unsigned index = a.addr[13:3];
    bit slot_level = kind == TABLE_SLOT_HEADER || kind == TABLE_FENCE;
    if (a.addr[31:22] != 0 || a.addr[2:0] != 0 || a.size != 3'd3 || a.burst != AXI_BURST_INCR)
      return 0;
    if (table_words(kind) == 0) return 0;
    if (slot_level != (phase == SlotPhase)) return 0;
    if (!slot_level && phase >= PHASES) return 0;
    return index + int'(a.len) < table_words(kind);
  endfunction

  function automatic void store(address_t a, logic [AXI_DATA_W-1:0] data, int unsigned beat);
    int unsigned slot = a.addr[21:20];
    int unsigned phase = a.addr[19:17];
    int unsigned kind = a.addr[16:14];
    int unsigned index = int'(a.addr[13:3]) + beat;
    if (phase >= PHASES) return;
    if (kind == TABLE_PHASE_HEADER && index == 0) phase_header[slot][phase] = data;
    if (kind == TABLE_BEATS && index < BEAT_WORDS) beat_word[slot][phase][index] = data;
  endfunction

  // A burst answered OKAY wrote every beat. One answered SLVERR wrote its beats with a full strobe
  // only when a partial strobe alone refused it, and the port then checked its address as passing.
  function automatic void apply(address_t a, logic [AXI_DATA_W-1:0] data[$], bit full[$],
                                logic [1:0] resp);
    bit partial = 0;
    foreach (full[k]) if (!full[k]) partial = 1;
    if (resp != AXI_RESP_OKAY && !(partial && address_fits(a))) return;
    foreach (data[k]) if (full[k]) store(a, data[k], k);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addresses.delete();
      beats.delete();
      full_strobe.delete();
      open_beats.delete();
      open_strobe.delete();
      clear_tables();
    end else begin
      if (awvalid_i && awready_i)
        addresses.push_back('{addr: awaddr_i, len: awlen_i, size: awsize_i, burst: awburst_i});
      if (wvalid_i && wready_i) begin
        open_beats.push_back(wdata_i);
        open_strobe.push_back(&wstrb_i);
        if (wlast_i) begin
          beats.push_back(open_beats);
          full_strobe.push_back(open_strobe);
          open_beats.delete();
          open_strobe.delete();
        end
      end
      if (bvalid_i && bready_i) begin
        if (addresses.size() != 0 && beats.size() != 0)
          apply(addresses.pop_front(), beats.pop_front(), full_strobe.pop_front(), bresp_i);
        else $fatal(1, "profile mirror: a write response with no complete burst before it");
      end
    end
  end

endmodule

module fbp_osd_eliminate_check #(
    parameter int unsigned CANDIDATES = fbp_pkg::OSD_CANDIDATES,
    parameter int unsigned ROWS = fbp_pkg::OSD_ROWS,
    parameter int unsigned SLOTS = fbp_pkg::OSD_WRITE_SLOTS,
    parameter int unsigned LIMIT = CANDIDATES + fbp_pkg::OSD_ELIMINATION_LATENCY,
    localparam int unsigned RowIndexW = $clog2(ROWS),
    localparam int unsigned RowCountW = $clog2(ROWS + 2),
    localparam int unsigned RankW = $clog2(CANDIDATES + 1),
    localparam int unsigned ElapsedW = $clog2(LIMIT + 1)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [SLOTS-1:0]                    write_valid_i,
    input logic [SLOTS-1:0][RowIndexW-1:0]     write_index_i,
    input logic [SLOTS-1:0][CANDIDATES:0]      write_row_i,
    input logic                                start_i,
    input logic [RowCountW-1:0]                rows_i,
    input logic                                abort_i,
    input logic                                done_i,
    input logic                                found_i,
    input logic [CANDIDATES-1:0]               solution_i
);

  typedef logic [CANDIDATES:0] row_t;

  typedef struct packed {
    logic                  spanned;
    logic [RankW-1:0]      rank;
    logic [RankW-1:0]      settled;
    logic [CANDIDATES-1:0] solution;
  } reference_t;

  // The reference takes the lowest unpivoted row with the column's bit as the pivot and runs
  // every column. The algorithm chapter's result does not depend on either choice, so the unit
  // can pick another pivot or stop early and must still match it. settled is the number of
  // columns after which every unpivoted row has syndrome 0 (CANDIDATES when never).
  function automatic reference_t eliminate(input row_t rows[ROWS], input logic [RowCountW-1:0] count);
    row_t                  work     [ROWS];
    logic [ROWS-1:0]       column_pivot[CANDIDATES];
    logic [ROWS-1:0]       loaded;
    logic [ROWS-1:0]       pivoted;
    logic [ROWS-1:0]       select;
    logic                  open_syndrome;
    row_t                  pivot_row;
    reference_t            result;

    result  = '0;
    pivoted = '0;
    result.settled = RankW'(CANDIDATES);
    for (int r = 0; r < ROWS; r++) begin
      work[r]   = rows[r];
      loaded[r] = r < int'(count);
    end

    for (int k = 0; k < CANDIDATES; k++) begin
      select = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (loaded[r] && !pivoted[r] && work[r][k] && select == '0) begin
          select[r] = 1'b1;
        end
      end

      pivot_row = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (select[r]) begin
          pivot_row = work[r];
        end
      end

      for (int r = 0; r < ROWS; r++) begin
        if (loaded[r] && !select[r] && work[r][k]) begin
          work[r] = work[r] ^ pivot_row;
        end
      end
      pivoted |= select;
      column_pivot[k] = select;
      if (select != '0) begin
        result.rank = result.rank + 1'b1;
      end

      open_syndrome = 1'b0;
      for (int r = 0; r < ROWS; r++) begin
        if (loaded[r] && !pivoted[r] && work[r][CANDIDATES]) begin
          open_syndrome = 1'b1;
        end
      end
      if (!open_syndrome && result.settled == RankW'(CANDIDATES)) begin
        result.settled = RankW'(k + 1);
      end
    end

    result.spanned = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      if (loaded[r] && !pivoted[r] && work[r][CANDIDATES]) begin
        result.spanned = 1'b0;
      end
    end
    for (int k = 0; k < CANDIDATES; k++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (column_pivot[k][r]) begin
          result.solution[k] = work[r][CANDIDATES];
        end
      end
    end
    return result;
  endfunction

  row_t                  rows_q   [ROWS];
  logic [RowCountW-1:0]  count_q;
  logic                  busy_q;
  logic [ElapsedW-1:0]   elapsed_q;
  reference_t            reference_q;
  logic [ROWS-1:0]       loaded;
  logic [ROWS-1:0]       reproduced;
  logic                  reproduced_all;

  // rows as last written, the array that a start eliminates
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (write_valid_i[s]) begin
        rows_q[write_index_i[s]] <= write_row_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      elapsed_q <= '0;
    end else begin
      if (busy_q && (done_i || abort_i)) begin
        busy_q <= 1'b0;
      end
      if (start_i) begin
        busy_q    <= 1'b1;
        elapsed_q <= ElapsedW'(1);
      end else if (busy_q && elapsed_q < ElapsedW'(LIMIT)) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      count_q     <= rows_i;
      reference_q <= eliminate(rows_q, rows_i);
    end
  end

  // every loaded row reproduced by the reported solution
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      loaded[r]     = r < int'(count_q);
      reproduced[r] = (^(rows_q[r][CANDIDATES-1:0] & solution_i)) == rows_q[r][CANDIDATES];
    end
    reproduced_all = &(reproduced | ~loaded);
  end

  // proof form, one expression each
  solution_syndrome_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_i && found_i) || reproduced_all);

  solution_reference_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(done_i && found_i) || solution_i == reference_q.solution);

  done_limit_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_q || elapsed_q < ElapsedW'(LIMIT) || done_i);

  done_pass_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_i || busy_q);

`ifdef FORMAL
  // A register with no reset and no load holds the solver's choice throughout. Any x that
  // satisfies every loaded row puts the syndrome in the span of the columns.
  logic [CANDIDATES-1:0] witness;
  logic [ROWS-1:0]       witness_fits;
  logic                  witness_spans;

  always_ff @(posedge clk_i) witness <= witness;

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      witness_fits[r] = (^(rows_q[r][CANDIDATES-1:0] & witness)) == rows_q[r][CANDIDATES];
    end
    witness_spans = &(witness_fits | ~loaded);
  end

  spanned_found_p :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_i && witness_spans) || found_i);
`endif

  // cases
  deficient_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && found_i && int'(reference_q.rank) < int'(count_q) &&
      int'(reference_q.rank) < CANDIDATES);

  unspanned_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && !found_i);

  abort_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && abort_i && !done_i && elapsed_q > ElapsedW'(1));

  settled_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && found_i && int'(reference_q.settled) + 1 < CANDIDATES &&
      int'(reference_q.rank) < int'(count_q));

`ifndef FORMAL
  // simulation form
  solution_syndrome_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i && found_i |-> reproduced_all);

  solution_reference_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && found_i |-> solution_i == reference_q.solution);

  spanned_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && !found_i |-> !reference_q.spanned);

  done_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> ##[1:LIMIT] (done_i || abort_i));

  done_pass_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_i || abort_i |=> !done_i until_with start_i);
`endif

endmodule

module fbp_osd_eliminate #(
    parameter int unsigned CANDIDATES = fbp_pkg::OSD_CANDIDATES,
    parameter int unsigned ROWS = fbp_pkg::OSD_ROWS,
    localparam int unsigned Slots = fbp_pkg::OSD_WRITE_SLOTS,
    localparam int unsigned RowIndexW = $clog2(ROWS),
    localparam int unsigned RowCountW = $clog2(ROWS + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // registered clock enable of the array, high only during a pass
    input logic array_enable_i,

    input logic [Slots-1:0]                write_valid_i,
    input logic [Slots-1:0][RowIndexW-1:0] write_index_i,
    input logic [Slots-1:0][CANDIDATES:0]  write_row_i,

    input logic                 start_i,
    input logic [RowCountW-1:0] rows_i,
    input logic                 abort_i,

    output logic                  done_o,
    output logic                  found_o,
    output logic [CANDIDATES-1:0] solution_o
);

  localparam int unsigned M = CANDIDATES;
  localparam int unsigned R = ROWS;
  localparam int unsigned ColumnW = $clog2(M + 1);
  localparam int unsigned Levels = $clog2(R);
  localparam int unsigned Span = 1 << Levels;

  // array clock, on only while the pass uses the array
  logic array_clk;

  fbp_clock_gate u_gate (
      .clk_i        (clk_i),
      .enable_i     (array_enable_i),
      .test_enable_i(1'b0),
      .clk_o        (array_clk)
  );

  typedef enum logic [1:0] {
    ELIM_IDLE,
    ELIM_RUN,
    ELIM_EXTRACT
  } elim_state_e;

  elim_state_e state_q;
  logic [ColumnW-1:0] column_q;
  logic [R-1:0] loaded_q;
  logic [R-1:0] free_q;
  logic [R-1:0] pivot_q;
  logic [R-1:0] eliminate_q;
  logic pivot_bit_q;
  logic pivot_syndrome_q;
  logic [M-1:0] pivoted_q;
  logic [R-1:0][M:0] array_q;

  // first set row of a vector, and the bits of three vectors at that row
  typedef struct packed {
    logic any;
    logic [R-1:0] first;
    logic bit_next;
    logic bit_syndrome;
    logic bit_pending;
  } pick_t;

  function automatic pick_t pick(logic [R-1:0] select, logic [R-1:0] next_column,
                                 logic [R-1:0] syndrome, logic [R-1:0] pending);
    pick_t result;
    logic [Span-1:0] seen;
    logic [Levels:0][Span-1:0] any_tree;
    logic [Levels:0][Span-1:0] next_tree;
    logic [Levels:0][Span-1:0] syndrome_tree;
    logic [Levels:0][Span-1:0] pending_tree;
    seen = '0;
    seen[R-1:0] = select;
    for (int unsigned d = 1; d < Span; d = d * 2) begin
      seen = seen | (seen << d);
    end
    result.first = select & ~(seen[R-1:0] << 1);
    any_tree = '0;
    next_tree = '0;
    syndrome_tree = '0;
    pending_tree = '0;
    any_tree[0][R-1:0] = select;
    next_tree[0][R-1:0] = next_column;
    syndrome_tree[0][R-1:0] = syndrome;
    pending_tree[0][R-1:0] = pending;
    for (int unsigned l = 0; l < Levels; l++) begin
      for (int unsigned n = 0; n < (Span >> (l + 1)); n++) begin
        logic low;
        low = any_tree[l][2*n];
        any_tree[l+1][n] = low || any_tree[l][2*n+1];
        next_tree[l+1][n] = low ? next_tree[l][2*n] : next_tree[l][2*n+1];
        syndrome_tree[l+1][n] = low ? syndrome_tree[l][2*n] : syndrome_tree[l][2*n+1];
        pending_tree[l+1][n] = low ? pending_tree[l][2*n] : pending_tree[l][2*n+1];
      end
    end
    result.any = any_tree[Levels][0];
    result.bit_next = next_tree[Levels][0] && result.any;
    result.bit_syndrome = syndrome_tree[Levels][0] && result.any;
    result.bit_pending = pending_tree[Levels][0] && result.any;
    return result;
  endfunction

  // pending column: the pivot row chosen last cycle and the rows it is added to
  logic [R-1:0] add_rows;
  logic [R-1:0] row_select;
  logic [M:0] pivot_row;
  logic [R-1:0] syndrome_now;
  logic [R-1:0] column_now;
  logic [R-1:0] column_next;
  logic [R-1:0] column_added;
  logic [R-1:0] syndrome_column;
  logic stop;
  logic finish;
  pick_t pick_plain;
  pick_t pick_added;
  pick_t chosen;
  logic [R-1:0] column_exact;
  logic running;

  assign running = (state_q == ELIM_RUN) && !abort_i;
  assign add_rows = eliminate_q & ~pivot_q;
  assign row_select = (state_q == ELIM_EXTRACT) ? (loaded_q & ~free_q & syndrome_column) : pivot_q;

  // The row select reads the syndrome column, so the two are formed in blocks of their own to
  // keep the simulator from seeing a loop through one block.
  always_comb begin
    pivot_row = '0;
    for (int unsigned r = 0; r < R; r++) begin
      pivot_row = pivot_row | (array_q[r] & {(M + 1) {row_select[r]}});
    end
  end

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      syndrome_column[r] = array_q[r][M];
      column_now[r] = array_q[r][0];
      column_next[r] = array_q[r][1];
      syndrome_now[r] = array_q[r][M] ^ (add_rows[r] && pivot_syndrome_q);
    end
  end

  assign stop = (free_q & syndrome_now) == '0;
  assign finish = stop || (32'(column_q) == M);

  // both outcomes of the pending column's bit, chosen by it at the end
  assign column_added = column_now ^ eliminate_q;
  assign pick_plain = pick(column_now & free_q, column_next, syndrome_column, eliminate_q);
  assign pick_added = pick(column_added & free_q, column_next, syndrome_column, eliminate_q);
  assign chosen = pivot_bit_q ? pick_added : pick_plain;
  assign column_exact = (pivot_bit_q ? column_added : column_now) | (pivot_q & {R{pivot_bit_q}});

  // columns turn one place a step, so that the next column is always at place 0
  logic [ColumnW-1:0] turns;
  logic [ColumnW-1:0] turns_q;
  logic [M-1:0] unrotated;

  assign turns = (32'(column_q) + 1 >= M) ? ColumnW'(32'(column_q) + 1 - M) : column_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turns_q <= '0;
    end else if (running && finish) begin
      turns_q <= turns;
    end
  end

  assign unrotated = M'({pivot_row[M-1:0], pivot_row[M-1:0]} >> (ColumnW'(M) - turns_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ELIM_IDLE;
      column_q <= '0;
      loaded_q <= '0;
      free_q <= '0;
      pivot_q <= '0;
      eliminate_q <= '0;
      pivot_bit_q <= 1'b0;
      pivot_syndrome_q <= 1'b0;
      pivoted_q <= '0;
      done_o <= 1'b0;
      found_o <= 1'b0;
      solution_o <= '0;
    end else begin
      done_o <= 1'b0;
      if (abort_i) begin
        state_q <= ELIM_IDLE;
      end else begin
        unique case (state_q)
          ELIM_IDLE: begin
            if (start_i) begin
              for (int unsigned r = 0; r < R; r++) begin
                loaded_q[r] <= 32'(r) < 32'(rows_i);
                free_q[r] <= 32'(r) < 32'(rows_i);
              end
              state_q <= ELIM_RUN;
              column_q <= '0;
              pivot_q <= '0;
              eliminate_q <= '0;
              pivot_bit_q <= 1'b0;
              pivot_syndrome_q <= 1'b0;
              pivoted_q <= '0;
            end
          end
          ELIM_RUN: begin
            if (finish) begin
              state_q <= ELIM_EXTRACT;
              found_o <= stop;
              pivot_q <= '0;
              eliminate_q <= '0;
            end else begin
              column_q <= column_q + 1'b1;
              pivot_q <= chosen.first;
              eliminate_q <= chosen.any ? column_exact : '0;
              free_q <= free_q & ~chosen.first;
              pivot_bit_q <= chosen.bit_next ^ (chosen.bit_pending && pivot_row[1]);
              pivot_syndrome_q <= chosen.bit_syndrome ^ (chosen.bit_pending && pivot_syndrome_q);
              for (int unsigned k = 0; k < M; k++) begin
                if (32'(column_q) == k) begin
                  pivoted_q[k] <= chosen.any;
                end
              end
            end
          end
          ELIM_EXTRACT: begin
            state_q <= ELIM_IDLE;
            done_o <= 1'b1;
            solution_o <= pivoted_q & unrotated;
          end
          default: state_q <= ELIM_IDLE;
        endcase
      end
    end
  end

  // array: rows written by the gathering, then one elimination step a cycle
  logic [R-1:0] write_row;
  logic [R-1:0][M:0] write_data;

  always_comb begin
    for (int unsigned r = 0; r < R; r++) begin
      write_row[r] = write_valid_i[r%Slots] && (32'(write_index_i[r%Slots]) == r);
      write_data[r] = write_row_i[r%Slots];
    end
  end

  always_ff @(posedge array_clk) begin
    for (int unsigned r = 0; r < R; r++) begin
      if (write_row[r]) begin
        array_q[r] <= write_data[r];
      end else if (running) begin
        for (int unsigned x = 0; x < M; x++) begin
          array_q[r][x] <= array_q[r][(x+1)%M] ^ (add_rows[r] && pivot_row[(x+1)%M]);
        end
        array_q[r][M] <= array_q[r][M] ^ (add_rows[r] && pivot_row[M]);
      end
    end
  end

`ifndef SYNTHESIS
  // loaded rows, for the check of a found decision
  logic [R-1:0][M:0] shadow_q;
  logic solution_holds;

  always_ff @(posedge array_clk) begin
    for (int unsigned r = 0; r < R; r++) begin
      if (write_row[r]) begin
        shadow_q[r] <= write_data[r];
      end
    end
  end

  always_comb begin
    solution_holds = 1'b1;
    for (int unsigned r = 0; r < R; r++) begin
      if (loaded_q[r] && ((^(shadow_q[r][M-1:0] & solution_o)) != shadow_q[r][M])) begin
        solution_holds = 1'b0;
      end
    end
  end

  logic [R-1:0] free_past_q;
  logic stop_past_q;

  always_ff @(posedge clk_i) begin
    free_past_q <= free_q;
    stop_past_q <= running && !finish;
  end

  pivot_column_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> $onehot0(chosen.first));

  pivot_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running |-> (chosen.first & ~free_q) == '0);

  pivot_loaded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_q & ~loaded_q) == '0);

  pivot_pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pivot_q));

  // the pending column's bit and syndrome match the pivot row read from the array
  pivot_bit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running && (pivot_q != '0) |-> pivot_bit_q == pivot_row[0] &&
      pivot_syndrome_q == pivot_row[M]);

  // a row on another slot would be dropped by the write decode
  logic writes_banked;

  always_comb begin
    writes_banked = 1'b1;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (write_valid_i[s] && ((32'(write_index_i[s]) % Slots != s) ||
                               (32'(write_index_i[s]) >= R))) begin
        writes_banked = 1'b0;
      end
    end
  end

  write_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_banked);

  // every pivoted column has its own pivot row
  pivot_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ELIM_EXTRACT |-> $countones(pivoted_q) == $countones(loaded_q & ~free_q));

  rows_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> 32'(rows_i) <= R);

  write_outside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_row != '0 |-> array_enable_i);

  step_outside_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> array_enable_i);

  write_during_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != ELIM_IDLE |-> write_row == '0);

  // a step is taken only while a free row still has syndrome 1
  stop_late_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stop_past_q |-> (free_past_q & syndrome_column) != '0);

  // the stop leaves no free row with syndrome 1, or comes after the last column
  stop_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ELIM_EXTRACT |-> found_o == ((free_q & syndrome_column) == '0));

  // a pass without a solution has run every column
  unspanned_full_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == ELIM_EXTRACT && !found_o |-> 32'(column_q) == M);

  solution_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o && found_o |-> solution_holds);
`endif

endmodule

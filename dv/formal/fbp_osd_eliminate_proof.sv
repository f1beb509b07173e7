module fbp_osd_eliminate_proof #(
    parameter int unsigned CANDIDATES = 4,
    parameter int unsigned ROWS = 6,
    localparam int unsigned Slots = fbp_pkg::OSD_WRITE_SLOTS,
    localparam int unsigned RowIndexW = $clog2(ROWS),
    localparam int unsigned RowCountW = $clog2(ROWS + 2)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            array_enable_i,
    input logic [Slots-1:0]                write_valid_i,
    input logic [Slots-1:0][RowIndexW-1:0] write_index_i,
    input logic [Slots-1:0][CANDIDATES:0]  write_row_i,
    input logic                            start_i,
    input logic [RowCountW-1:0]            rows_i,
    input logic                            abort_i
);

  logic                  done;
  logic                  found;
  logic [CANDIDATES-1:0] solution;

  logic                  busy_q;
  logic [RowCountW-1:0]  count_q;
  logic [ROWS-1:0]       written_q;
  logic [ROWS-1:0]       counted;
  logic                  writing;
  logic                  writes_banked;

  // reset in the first cycle, free afterwards
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  reset_first_m :
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // pass and rows written since its start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      written_q <= '0;
    end else begin
      if (done || abort_i) begin
        busy_q <= 1'b0;
      end
      if (start_i) begin
        busy_q    <= 1'b1;
        written_q <= '0;
      end
      for (int s = 0; s < Slots; s++) begin
        if (write_valid_i[s]) begin
          written_q[write_index_i[s]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      count_q <= rows_i;
    end
  end

  always_comb begin
    writing     = |write_valid_i;
    writes_banked = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (write_valid_i[s] &&
          (32'(write_index_i[s]) >= ROWS || 32'(write_index_i[s]) % Slots != s)) begin
        writes_banked = 1'b0;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      counted[r] = r < int'(rows_i);
    end
  end

  // Slot s writes only rows whose index is s modulo the slot count, because the array is banked
  // by slot and the gathering places every row in its bank's slot.
  write_rows_m :
  assume property (@(posedge clk_i) writes_banked);

  // the gathering has ended before the elimination starts, and writes again only in a later pass
  write_idle_m :
  assume property (@(posedge clk_i) !writing || !(start_i || busy_q));

  // The proof's clock gate passes the clock, so the enable stays high as in a gathering or
  // elimination, and the array never sees a gated edge.
  array_enable_m :
  assume property (@(posedge clk_i) array_enable_i);

  // one pass at a time
  start_idle_m :
  assume property (@(posedge clk_i) !start_i || !busy_q);

  // a start follows the gathering of every row it counts, and none beyond R
  start_rows_m :
  assume property (@(posedge clk_i) !start_i || (&(written_q | ~counted) && 32'(rows_i) <= ROWS));

  // the count holds through the pass
  rows_held_m :
  assume property (@(posedge clk_i) !busy_q || rows_i == count_q);

  // a revoke and a start never meet, the revoke ends the gathering first
  abort_start_m :
  assume property (@(posedge clk_i) !(start_i && abort_i));

  fbp_osd_eliminate #(
      .CANDIDATES(CANDIDATES),
      .ROWS      (ROWS)
  ) u_eliminate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .array_enable_i(array_enable_i),
      .write_valid_i (write_valid_i),
      .write_index_i (write_index_i),
      .write_row_i   (write_row_i),
      .start_i       (start_i),
      .rows_i        (rows_i),
      .abort_i       (abort_i),
      .done_o        (done),
      .found_o       (found),
      .solution_o    (solution)
  );

  fbp_osd_eliminate_check #(
      .CANDIDATES(CANDIDATES),
      .ROWS      (ROWS),
      .SLOTS     (Slots)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(write_valid_i),
      .write_index_i(write_index_i),
      .write_row_i  (write_row_i),
      .start_i      (start_i),
      .rows_i       (rows_i),
      .abort_i      (abort_i),
      .done_i       (done),
      .found_i      (found),
      .solution_i   (solution)
  );

endmodule

// Rate matcher interleaver store

module lgz_enc_rm_store (
    clk,
    wr_en,
    wr_row,
    wr_d0,
    wr_d1,
    wr_d2,
    rd_enable,
    rd_region,
    rd_col_a,
    rd_col_b,
    rd_xa,
    rd_ya,
    rd_xb,
    rd_yb
);
  `include "lgz_enc_rm.vh"

  input wire clk;
  input wire wr_en;
  input wire [RM_ROW_W-1:0] wr_row;
  input wire [RM_COLS-1:0] wr_d0;
  input wire [RM_COLS-1:0] wr_d1;
  input wire [RM_COLS-1:0] wr_d2;
  input wire rd_enable;
  input wire rd_region;
  input wire [RM_COL_W-1:0] rd_col_a;
  input wire [RM_COL_W-1:0] rd_col_b;
  output wire [RM_ROWS-1:0] rd_xa;
  output wire [RM_ROWS-1:0] rd_ya;
  output wire [RM_WORD-1:0] rd_xb;
  output wire [RM_PAIRS-1:0] rd_yb;

  // Columns in read order, one bit per matrix row
  reg [RM_ROWS-1:0] d0_col[0:RM_COLS-1];
  reg [RM_ROWS-1:0] d1_col[0:RM_COLS-1];
  reg [RM_ROWS-1:0] d2_col[0:RM_COLS-1];

  // One-hot column selects, all zero while this store is not being read
  reg [RM_COLS-1:0] sel_d0_a;
  reg [RM_COLS-1:0] sel_d1_a;
  reg [RM_COLS-1:0] sel_d2_a;
  reg [RM_COLS-1:0] sel_d0_b;
  reg [RM_COLS-1:0] sel_d1_b;
  reg [RM_COLS-1:0] sel_d2_b;
  reg [RM_ROWS-1:0] read_xa;
  reg [RM_ROWS-1:0] read_ya;
  wire [RM_ROWS-1:0] row_hit;
  wire [RM_ROWS-1:0] wrap_hit;
  // Segment B starts at row 0 and holds at most 64 rows
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RM_ROWS-1:0] col_b_x;
  reg [RM_ROWS-1:0] col_b_y;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar r;
  integer row;
  integer col;

  // Decode the row, and the row above it for the last d2 column
  generate
    for (r = 0; r < RM_ROWS; r = r + 1) begin : g_row
      localparam [RM_ROW_W-1:0] ROW = r;
      localparam [RM_ROW_W-1:0] ROW_NEXT = r + 1;
      assign row_hit[r]  = wr_en && (wr_row == ROW);
      assign wrap_hit[r] = wr_en && (wr_row == ROW_NEXT);
    end
  endgenerate

  // Write one matrix row into every column. The last d2 column holds
  // matrix column 0 one row up, because v2 reads that column from row 1 on.
  always @(posedge clk) begin
    for (row = 0; row < RM_ROWS; row = row + 1) begin
      for (col = 0; col < RM_COLS; col = col + 1) begin
        if (row_hit[row]) begin
          d0_col[col][row] <= wr_d0[col];
          d1_col[col][row] <= wr_d1[col];
        end
      end
      for (col = 0; col < RM_COLS - 1; col = col + 1) begin
        if (row_hit[row]) d2_col[col][row] <= wr_d2[col];
      end
      if (wrap_hit[row]) d2_col[RM_COLS-1][row] <= wr_d2[RM_COLS-1];
    end
  end

  // Follow the walker's columns every cycle, so the selects match the group
  // that it issued in the cycle before. Each select drives its own copy,
  // and the column read needs no wide decode after the register.
  always @(posedge clk) begin
    for (col = 0; col < RM_COLS; col = col + 1) begin
      sel_d0_a[col] <= rd_enable && !rd_region && (rd_col_a == col[RM_COL_W-1:0]);
      sel_d1_a[col] <= rd_enable && rd_region && (rd_col_a == col[RM_COL_W-1:0]);
      sel_d2_a[col] <= rd_enable && (rd_col_a == col[RM_COL_W-1:0]);
      sel_d0_b[col] <= rd_enable && !rd_region && (rd_col_b == col[RM_COL_W-1:0]);
      sel_d1_b[col] <= rd_enable && rd_region && (rd_col_b == col[RM_COL_W-1:0]);
      sel_d2_b[col] <= rd_enable && (rd_col_b == col[RM_COL_W-1:0]);
    end
  end

  // Read a whole column and the top of the next one
  always @* begin
    read_xa = {RM_ROWS{1'b0}};
    read_ya = {RM_ROWS{1'b0}};
    col_b_x = {RM_ROWS{1'b0}};
    col_b_y = {RM_ROWS{1'b0}};
    for (col = 0; col < RM_COLS; col = col + 1) begin
      read_xa = read_xa | ({RM_ROWS{sel_d0_a[col]}} & d0_col[col]) |
          ({RM_ROWS{sel_d1_a[col]}} & d1_col[col]);
      read_ya = read_ya | ({RM_ROWS{sel_d2_a[col]}} & d2_col[col]);
      col_b_x = col_b_x | ({RM_ROWS{sel_d0_b[col]}} & d0_col[col]) |
          ({RM_ROWS{sel_d1_b[col]}} & d1_col[col]);
      col_b_y = col_b_y | ({RM_ROWS{sel_d2_b[col]}} & d2_col[col]);
    end
  end

  assign rd_xa = read_xa;
  assign rd_ya = read_ya;
  assign rd_xb = col_b_x[RM_WORD-1:0];
  assign rd_yb = col_b_y[RM_PAIRS-1:0];

endmodule

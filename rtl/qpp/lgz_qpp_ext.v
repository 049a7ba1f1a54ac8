// Extrinsic copies

module lgz_qpp_ext (
    clk,
    rst_n,
    clear,
    rd_valid,
    rd_copy,
    rd_row_even,
    rd_row_odd,
    rd_data_even,
    rd_data_odd,
    wr_valid,
    wr_copy,
    wr_row_even,
    wr_row_odd,
    wr_data_even,
    wr_data_odd
);
  `include "lgz_params.vh"

  localparam EXT_ROW_W = LANES * EXT_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire rd_valid;
  input wire rd_copy;
  input wire [ROW_W-1:0] rd_row_even;
  input wire [ROW_W-1:0] rd_row_odd;
  output wire [EXT_ROW_W-1:0] rd_data_even;
  output wire [EXT_ROW_W-1:0] rd_data_odd;
  input wire wr_valid;
  input wire wr_copy;
  input wire [ROW_W-1:0] wr_row_even;
  input wire [ROW_W-1:0] wr_row_odd;
  input wire [EXT_ROW_W-1:0] wr_data_even;
  input wire [EXT_ROW_W-1:0] wr_data_odd;

  reg [ROWS-1:0] written_even[0:1];
  reg [ROWS-1:0] written_odd[0:1];
  reg rd_copy_q;
  reg keep_even_q;
  reg keep_odd_q;
  wire [EXT_ROW_W-1:0] copy_even[0:1];
  wire [EXT_ROW_W-1:0] copy_odd[0:1];

  // Track the rows written in this job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_even[0] <= {ROWS{1'b0}};
      written_even[1] <= {ROWS{1'b0}};
      written_odd[0]  <= {ROWS{1'b0}};
      written_odd[1]  <= {ROWS{1'b0}};
    end else if (clear) begin
      written_even[0] <= {ROWS{1'b0}};
      written_even[1] <= {ROWS{1'b0}};
      written_odd[0]  <= {ROWS{1'b0}};
      written_odd[1]  <= {ROWS{1'b0}};
    end else if (wr_valid) begin
      written_even[wr_copy][wr_row_even] <= 1'b1;
      written_odd[wr_copy][wr_row_odd]   <= 1'b1;
    end
  end

  // Select one row's flag, rows past the last reading as unwritten
  function automatic row_flag;
    input [ROWS-1:0] flags;
    input [ROW_W-1:0] row;
    integer index;
    begin
      row_flag = 1'b0;
      for (index = 0; index < ROWS; index = index + 1) begin
        if (row == index[ROW_W-1:0]) row_flag = flags[index];
      end
    end
  endfunction

  // Sample the flags with the read so that a same-cycle write stays unseen
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_copy_q   <= 1'b0;
      keep_even_q <= 1'b0;
      keep_odd_q  <= 1'b0;
    end else if (rd_valid) begin
      rd_copy_q   <= rd_copy;
      keep_even_q <= row_flag(written_even[rd_copy], rd_row_even);
      keep_odd_q  <= row_flag(written_odd[rd_copy], rd_row_odd);
    end
  end

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      lgz_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (EXT_ROW_W),
          .ADDR_W(ROW_W)
      ) u_even (
          .clk  (clk),
          .re   (rd_valid && rd_copy == copy),
          .raddr(rd_row_even),
          .rdata(copy_even[copy]),
          .we   (wr_valid && wr_copy == copy),
          .waddr(wr_row_even),
          .wdata(wr_data_even)
      );

      lgz_ram_1r1w #(
          .DEPTH (ROWS),
          .WIDTH (EXT_ROW_W),
          .ADDR_W(ROW_W)
      ) u_odd (
          .clk  (clk),
          .re   (rd_valid && rd_copy == copy),
          .raddr(rd_row_odd),
          .rdata(copy_odd[copy]),
          .we   (wr_valid && wr_copy == copy),
          .waddr(wr_row_odd),
          .wdata(wr_data_odd)
      );
    end
  endgenerate

  // Read an unwritten row as zero
  assign rd_data_even = keep_even_q ? copy_even[rd_copy_q] : {EXT_ROW_W{1'b0}};
  assign rd_data_odd  = keep_odd_q ? copy_odd[rd_copy_q] : {EXT_ROW_W{1'b0}};

endmodule

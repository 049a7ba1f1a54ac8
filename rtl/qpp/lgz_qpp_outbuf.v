// Output buffers

module lgz_qpp_outbuf (
    clk,
    rst_n,
    wr_valid,
    wr_buf,
    wr_row_even,
    wr_row_odd,
    wr_data_even,
    wr_data_odd,
    rd_valid,
    rd_buf,
    rd_rows,
    rd_data_even,
    rd_data_odd
);
  `include "lgz_params.vh"

  localparam BANK_W = 8;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire wr_buf;
  input wire [ROW_W-1:0] wr_row_even;
  input wire [ROW_W-1:0] wr_row_odd;
  input wire [LANES*BANK_W-1:0] wr_data_even;
  input wire [LANES*BANK_W-1:0] wr_data_odd;
  input wire rd_valid;
  input wire rd_buf;
  input wire [LANES*ROW_W-1:0] rd_rows;
  output wire [LANES*BANK_W-1:0] rd_data_even;
  output wire [LANES*BANK_W-1:0] rd_data_odd;

  reg wr_valid_q;
  reg wr_buf_q;
  reg [ROW_W-1:0] wr_row_even_q;
  reg [ROW_W-1:0] wr_row_odd_q;
  reg [LANES*BANK_W-1:0] wr_data_even_q;
  reg [LANES*BANK_W-1:0] wr_data_odd_q;
  reg rd_buf_q;
  wire [LANES*BANK_W-1:0] bank_even[0:1];
  wire [LANES*BANK_W-1:0] bank_odd[0:1];

  // Register the write port at the banks. Each write input then drives one
  // flop, and the row decode of the 98,304 bank flops starts from registers
  // rather than from the read rows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_valid_q <= 1'b0;
    else wr_valid_q <= wr_valid;
  end

  always @(posedge clk) begin
    wr_buf_q       <= wr_buf;
    wr_row_even_q  <= wr_row_even;
    wr_row_odd_q   <= wr_row_odd;
    wr_data_even_q <= wr_data_even;
    wr_data_odd_q  <= wr_data_odd;
  end

  always @(posedge clk) begin
    if (rd_valid) rd_buf_q <= rd_buf;
  end

  genvar buffer;
  genvar bank;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buf
      wire write;
      wire read;

      assign write = wr_valid_q && (wr_buf_q == buffer);
      assign read  = rd_valid && (rd_buf == buffer);

      for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
        lgz_ram_1r1w #(
            .DEPTH (ROWS),
            .WIDTH (BANK_W),
            .ADDR_W(ROW_W)
        ) u_even (
            .clk  (clk),
            .re   (read),
            .raddr(rd_rows[bank*ROW_W+:ROW_W]),
            .rdata(bank_even[buffer][bank*BANK_W+:BANK_W]),
            .we   (write),
            .waddr(wr_row_even_q),
            .wdata(wr_data_even_q[bank*BANK_W+:BANK_W])
        );

        lgz_ram_1r1w #(
            .DEPTH (ROWS),
            .WIDTH (BANK_W),
            .ADDR_W(ROW_W)
        ) u_odd (
            .clk  (clk),
            .re   (read),
            .raddr(rd_rows[bank*ROW_W+:ROW_W]),
            .rdata(bank_odd[buffer][bank*BANK_W+:BANK_W]),
            .we   (write),
            .waddr(wr_row_odd_q),
            .wdata(wr_data_odd_q[bank*BANK_W+:BANK_W])
        );
      end
    end
  endgenerate

  assign rd_data_even = bank_even[rd_buf_q];
  assign rd_data_odd  = bank_odd[rd_buf_q];

endmodule

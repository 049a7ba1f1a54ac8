// Input buffers

module lgz_qpp_inbuf (
    clk,
    rst_n,
    inw_valid,
    inw_buf,
    inw_sel,
    inw_row,
    inw_data,
    tail_valid,
    tail_buf,
    tail_data,
    rd_valid,
    rd_buf,
    rd_parity2,
    rd_row_even,
    rd_row_odd,
    rd_row_par,
    rd_sys_even,
    rd_sys_odd,
    rd_par,
    tail_llr
);
  `include "lgz_params.vh"

  localparam SYS_W = LANES * LLR_W;
  localparam PAR_W = 2 * LANES * LLR_W;

  input wire clk;
  input wire rst_n;
  input wire inw_valid;
  input wire inw_buf;
  input wire [1:0] inw_sel;
  input wire [ROW_W-1:0] inw_row;
  input wire [PAR_W-1:0] inw_data;
  input wire tail_valid;
  input wire tail_buf;
  input wire [12*LLR_W-1:0] tail_data;
  input wire rd_valid;
  input wire rd_buf;
  input wire rd_parity2;
  input wire [ROW_W-1:0] rd_row_even;
  input wire [ROW_W-1:0] rd_row_odd;
  input wire [ROW_W-1:0] rd_row_par;
  output wire [SYS_W-1:0] rd_sys_even;
  output wire [SYS_W-1:0] rd_sys_odd;
  output wire [PAR_W-1:0] rd_par;
  output wire [12*LLR_W-1:0] tail_llr;

  localparam [1:0] SEL_SYS = 2'd0;
  localparam [1:0] SEL_PAR1 = 2'd2;
  localparam [1:0] SEL_PAR2 = 2'd3;

  reg [12*LLR_W-1:0] tail_reg[0:1];
  reg rd_buf_q;
  reg rd_parity2_q;
  wire [SYS_W-1:0] sys_even_data[0:1];
  wire [SYS_W-1:0] sys_odd_data[0:1];
  wire [PAR_W-1:0] par1_data[0:1];
  wire [PAR_W-1:0] par2_data[0:1];

  // Hold the tail values of each buffer
  always @(posedge clk) begin
    if (tail_valid) tail_reg[tail_buf] <= tail_data;
  end

  // Keep the read selects for the data cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_buf_q     <= 1'b0;
      rd_parity2_q <= 1'b0;
    end else if (rd_valid) begin
      rd_buf_q     <= rd_buf;
      rd_parity2_q <= rd_parity2;
    end
  end

  assign tail_llr = tail_reg[rd_buf];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buf
      wire fill;
      wire read;

      assign fill = inw_valid && (inw_buf == buffer);
      assign read = rd_valid && (rd_buf == buffer);

      lgz_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (SYS_W),
          .ADDR_W(ROW_W)
      ) u_sys_even (
          .clk  (clk),
          .ce   ((fill && inw_sel == SEL_SYS) || read),
          .we   (fill && inw_sel == SEL_SYS),
          .addr ((fill && inw_sel == SEL_SYS) ? inw_row : rd_row_even),
          .wdata(inw_data[SYS_W-1:0]),
          .rdata(sys_even_data[buffer])
      );

      lgz_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (SYS_W),
          .ADDR_W(ROW_W)
      ) u_sys_odd (
          .clk  (clk),
          .ce   ((fill && inw_sel == SEL_SYS) || read),
          .we   (fill && inw_sel == SEL_SYS),
          .addr ((fill && inw_sel == SEL_SYS) ? inw_row : rd_row_odd),
          .wdata(inw_data[PAR_W-1:SYS_W]),
          .rdata(sys_odd_data[buffer])
      );

      lgz_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (PAR_W),
          .ADDR_W(ROW_W)
      ) u_par1 (
          .clk  (clk),
          .ce   ((fill && inw_sel == SEL_PAR1) || (read && !rd_parity2)),
          .we   (fill && inw_sel == SEL_PAR1),
          .addr ((fill && inw_sel == SEL_PAR1) ? inw_row : rd_row_par),
          .wdata(inw_data),
          .rdata(par1_data[buffer])
      );

      lgz_ram_sp #(
          .DEPTH (ROWS),
          .WIDTH (PAR_W),
          .ADDR_W(ROW_W)
      ) u_par2 (
          .clk  (clk),
          .ce   ((fill && inw_sel == SEL_PAR2) || (read && rd_parity2)),
          .we   (fill && inw_sel == SEL_PAR2),
          .addr ((fill && inw_sel == SEL_PAR2) ? inw_row : rd_row_par),
          .wdata(inw_data),
          .rdata(par2_data[buffer])
      );
    end
  endgenerate

  assign rd_sys_even = sys_even_data[rd_buf_q];
  assign rd_sys_odd = sys_odd_data[rd_buf_q];
  assign rd_par = rd_parity2_q ? par2_data[rd_buf_q] : par1_data[rd_buf_q];

endmodule

// RAM-backed FIFO

module lgz_dma_buf (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);
  parameter WIDTH = 512;
  parameter DEPTH = 32;
  parameter ADDR_W = 5;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [ADDR_W+1:0] count;

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam integer FULL_COUNT = DEPTH;
  localparam [ADDR_W:0] FULL = FULL_COUNT[ADDR_W:0];

  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  reg [ADDR_W:0] ram_count;
  reg in_flight;
  wire [WIDTH-1:0] ram_rdata;
  wire [1:0] stage_count;
  wire push;
  wire read;
  wire out_pop;

  assign in_ready = (ram_count != FULL);
  assign push = in_valid && in_ready;
  assign out_pop = out_valid && out_ready;

  // Read ahead into the two-entry output stage
  assign read = (ram_count != {(ADDR_W + 1) {1'b0}}) &&
      (({1'b0, stage_count} + {2'b00, in_flight} < 3'd2) || out_pop);
  assign count = {1'b0, ram_count} + {{ADDR_W{1'b0}}, stage_count} + {{(ADDR_W + 1) {1'b0}}, in_flight};

  lgz_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(write_ptr),
      .wdata(in_data)
  );

  // Hold the pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr  <= {ADDR_W{1'b0}};
      ram_count <= {(ADDR_W + 1) {1'b0}};
      in_flight <= 1'b0;
    end else begin
      if (push) write_ptr <= (write_ptr == LAST) ? {ADDR_W{1'b0}} : write_ptr + 1'b1;
      if (read) read_ptr <= (read_ptr == LAST) ? {ADDR_W{1'b0}} : read_ptr + 1'b1;
      if (push && !read) ram_count <= ram_count + 1'b1;
      else if (read && !push) ram_count <= ram_count - 1'b1;
      in_flight <= read;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The stage never refuses a word: a read is only issued with room for it
  lgz_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_flight),
      .in_ready (),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (stage_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule

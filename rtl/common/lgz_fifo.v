// Flop FIFO

module lgz_fifo (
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
  parameter WIDTH = 8;
  parameter DEPTH = 4;
  parameter ADDR_W = 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output reg [ADDR_W:0] count;

  localparam integer LAST_INDEX = DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W:0] FULL = FULL_COUNT[ADDR_W:0];

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  wire push;
  wire pop;

  assign in_ready = (count != FULL);
  assign out_valid = (count != {(ADDR_W + 1) {1'b0}});
  assign out_data = mem[read_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store the entry
  always @(posedge clk) begin
    if (push) mem[write_ptr] <= in_data;
  end

  // Advance the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr <= {ADDR_W{1'b0}};
      count <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) write_ptr <= (write_ptr == LAST) ? {ADDR_W{1'b0}} : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == LAST) ? {ADDR_W{1'b0}} : read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

endmodule

// One-read one-write register file macro model

module fakeregfile_128x64 (
  rclk,
  ren_in,
  raddr_in,
  rdata_out,
  wclk,
  wen_in,
  waddr_in,
  wdata_in,
  wmask_in
);
  input wire rclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output reg [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  reg [63:0] mem[0:127];

  // Read the old value on a same-address write
  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule

// Round-robin arbiter

module lgz_rr_arb (
  clk,
  rst_n,
  req,
  grant,
  accept
);
  parameter N = 4;

  input wire clk;
  input wire rst_n;
  input wire [N-1:0] req;
  output wire [N-1:0] grant;
  input wire accept;

  reg [N-1:0] mask;
  wire [N-1:0] masked_req;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // Prefer requests above the last winner
  assign masked_req = req & mask;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = req & (~req + 1'b1);
  assign grant = (|masked_req) ? masked_grant : plain_grant;

  // Move the mask past the winner
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask <= {N{1'b1}};
    else if (accept && (|grant)) mask <= ~((grant << 1) - 1'b1);
  end

endmodule

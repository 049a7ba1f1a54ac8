// SISO tail vectors

module lgz_siso_tail (
    clk,
    tail_llr,
    tail_vec
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  localparam TAIL_W = 12 * LLR_W;

  input wire clk;
  input wire [TAIL_W-1:0] tail_llr;
  output reg [2*SISO_VEC_W-1:0] tail_vec;

  // Tail value of stream s at position K + t
  function [LLR_W-1:0] tail_value;
    input [TAIL_W-1:0] llr;
    input integer stream;
    input integer t;
    begin
      tail_value = llr[(4*stream+t)*LLR_W+:LLR_W];
    end
  endfunction

  // Halved branch metric of a terminating step
  function [SM_W-1:0] tail_gamma;
    input [LLR_W-1:0] sys;
    input [LLR_W-1:0] par;
    input integer bit_u;
    input integer bit_p;
    reg signed [LLR_W:0] x;
    reg signed [LLR_W:0] total;
    begin
      x = $signed({sys[LLR_W-1], sys});
      if (x > LLR_MAX) x = LLR_MAX;
      if (x < -LLR_MAX) x = -LLR_MAX;
      total = ((bit_u != 0) ? 0 : x) + ((bit_p != 0) ? 0 : $signed({par[LLR_W-1], par}));
      tail_gamma = {{(SM_W - LLR_W) {total[LLR_W]}}, total[LLR_W:1]};
    end
  endfunction

  reg [TAIL_W-1:0] tail_q;

  always @(posedge clk) begin
    tail_q <= tail_llr;
  end

  genvar c;
  genvar s;

  // Run the three tail steps back from the known vector
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_code
      wire [LLR_W-1:0] sys0 = tail_value(tail_q, 0, 2 * c);
      wire [LLR_W-1:0] par0 = tail_value(tail_q, 1, 2 * c);
      wire [LLR_W-1:0] sys1 = tail_value(tail_q, 2, 2 * c);
      wire [LLR_W-1:0] par1 = tail_value(tail_q, 0, 2 * c + 1);
      wire [LLR_W-1:0] sys2 = tail_value(tail_q, 1, 2 * c + 1);
      wire [LLR_W-1:0] par2 = tail_value(tail_q, 2, 2 * c + 1);
      for (s = 0; s < SISO_STATES; s = s + 1) begin : g_state
        localparam integer R0 = (s >> 2) & 1;
        localparam integer R1 = (s >> 1) & 1;
        localparam integer R2 = s & 1;
        localparam integer S1_R1 = R0;
        localparam integer S1_R2 = R1;
        localparam integer S2_R1 = 0;
        localparam integer S2_R2 = R0;
        wire [SM_W-1:0] gamma0 = tail_gamma(sys0, par0, R1 ^ R2, R0 ^ R2);
        wire [SM_W-1:0] gamma1 = tail_gamma(sys1, par1, S1_R1 ^ S1_R2, S1_R2);
        wire [SM_W-1:0] gamma2 = tail_gamma(sys2, par2, S2_R1 ^ S2_R2, S2_R2);

        always @(posedge clk) begin
          tail_vec[(c*SISO_STATES+s)*SM_W+:SM_W] <= gamma0 + gamma1 + gamma2;
        end
      end
    end
  endgenerate

endmodule

// SISO LLR and extrinsic pipeline

module lgz_siso_llr (
    clk,
    alpha,
    beta,
    gamma_even,
    gamma_odd,
    x_even,
    x_odd,
    ext_even,
    ext_odd,
    app_even,
    app_odd,
    hard_even,
    hard_odd
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  localparam SCALED_W = 16;

  input wire clk;
  input wire [SISO_VEC_W-1:0] alpha;
  input wire [SISO_VEC_W-1:0] beta;
  input wire [4*SISO_GAMMA_W-1:0] gamma_even;
  input wire [4*SISO_GAMMA_W-1:0] gamma_odd;
  input wire [LLR_W-1:0] x_even;
  input wire [LLR_W-1:0] x_odd;
  output reg [EXT_W-1:0] ext_even;
  output reg [EXT_W-1:0] ext_odd;
  output reg [LLR_W-1:0] app_even;
  output reg [LLR_W-1:0] app_odd;
  output reg hard_even;
  output reg hard_odd;

  // Larger of two modulo metrics
  function [SM_W-1:0] mod_max;
    input [SM_W-1:0] a;
    input [SM_W-1:0] b;
    reg [SM_W-1:0] diff;
    begin
      diff = a - b;
      mod_max = diff[SM_W-1] ? b : a;
    end
  endfunction

  // Widen a gamma to metric width
  function [SM_W-1:0] widen;
    input [SISO_GAMMA_W-1:0] gamma;
    begin
      widen = {{(SM_W - SISO_GAMMA_W) {gamma[SISO_GAMMA_W-1]}}, gamma};
    end
  endfunction

  // Symmetric saturation of a sum to 2^n - 1
  function signed [SCALED_W-1:0] clamp;
    input signed [SCALED_W-1:0] value;
    input signed [SCALED_W-1:0] limit;
    begin
      if (value > limit) clamp = limit;
      else if (value < -limit) clamp = -limit;
      else clamp = value;
    end
  endfunction

  genvar s;
  genvar u;
  genvar i;

  // Stage 1: single steps to the odd node
  wire [SM_W-1:0] alpha_mid[0:SISO_STATES-1];
  wire [SM_W-1:0] beta_mid[0:SISO_STATES-1];
  reg [SISO_VEC_W-1:0] alpha_s1;
  reg [SISO_VEC_W-1:0] beta_s1;
  reg [SISO_VEC_W-1:0] alpha_mid_s1;
  reg [SISO_VEC_W-1:0] beta_mid_s1;
  reg [4*SISO_GAMMA_W-1:0] gamma_even_s1;
  reg [4*SISO_GAMMA_W-1:0] gamma_odd_s1;
  reg [LLR_W-1:0] x_even_s1;
  reg [LLR_W-1:0] x_odd_s1;

  generate
    for (s = 0; s < SISO_STATES; s = s + 1) begin : g_mid
      localparam integer A = (s >> 2) & 1;
      localparam integer R0 = (s >> 1) & 1;
      localparam integer R1 = s & 1;
      localparam integer PRED0 = 4 * R0 + 2 * R1;
      localparam integer PRED1 = 4 * R0 + 2 * R1 + 1;
      localparam integer GAMMA0 = 2 * (A ^ R1) + (A ^ R0);
      localparam integer GAMMA1 = 2 * (A ^ R1 ^ 1) + (A ^ R0 ^ 1);
      localparam integer B0 = (s >> 2) & 1;
      localparam integer B1 = (s >> 1) & 1;
      localparam integer B2 = s & 1;
      localparam integer NEXT0 = 4 * (B1 ^ B2) + 2 * B0 + B1;
      localparam integer NEXT1 = 4 * (1 ^ B1 ^ B2) + 2 * B0 + B1;
      localparam integer BGAMMA0 = (B1 ^ B2) ^ B0 ^ B2;
      localparam integer BGAMMA1 = 2 + ((1 ^ B1 ^ B2) ^ B0 ^ B2);

      assign alpha_mid[s] = mod_max(
          alpha[PRED0*SM_W+:SM_W] + widen(
              gamma_even[GAMMA0*SISO_GAMMA_W+:SISO_GAMMA_W]
          ),
          alpha[PRED1*SM_W+:SM_W] + widen(
              gamma_even[GAMMA1*SISO_GAMMA_W+:SISO_GAMMA_W])
      );
      assign beta_mid[s] = mod_max(
          beta[NEXT0*SM_W+:SM_W] + widen(
              gamma_odd[BGAMMA0*SISO_GAMMA_W+:SISO_GAMMA_W]
          ),
          beta[NEXT1*SM_W+:SM_W] + widen(
              gamma_odd[BGAMMA1*SISO_GAMMA_W+:SISO_GAMMA_W])
      );

      always @(posedge clk) begin
        alpha_mid_s1[s*SM_W+:SM_W] <= alpha_mid[s];
        beta_mid_s1[s*SM_W+:SM_W]  <= beta_mid[s];
      end
    end
  endgenerate

  always @(posedge clk) begin
    alpha_s1 <= alpha;
    beta_s1 <= beta;
    gamma_even_s1 <= gamma_even;
    gamma_odd_s1 <= gamma_odd;
    x_even_s1 <= x_even;
    x_odd_s1 <= x_odd;
  end

  // Stage 2: path sums and the first max level, index (step, u, pair)
  wire [SM_W-1:0] path[0:1][0:1][0:SISO_STATES-1];
  reg [SM_W-1:0] max4_s2[0:1][0:1][0:3];
  reg [LLR_W-1:0] x_even_s2;
  reg [LLR_W-1:0] x_odd_s2;

  generate
    for (s = 0; s < SISO_STATES; s = s + 1) begin : g_path
      for (u = 0; u < 2; u = u + 1) begin : g_input
        localparam integer R0 = (s >> 2) & 1;
        localparam integer R1 = (s >> 1) & 1;
        localparam integer R2 = s & 1;
        localparam integer FEED = u ^ R1 ^ R2;
        localparam integer PAR = FEED ^ R0 ^ R2;
        localparam integer NEXT = 4 * FEED + 2 * R0 + R1;
        localparam integer GAMMA = 2 * u + PAR;
        assign path[0][u][s] = alpha_s1[s*SM_W+:SM_W] + widen(
            gamma_even_s1[GAMMA*SISO_GAMMA_W+:SISO_GAMMA_W]
        ) + beta_mid_s1[NEXT*SM_W+:SM_W];
        assign path[1][u][s] = alpha_mid_s1[s*SM_W+:SM_W] + widen(
            gamma_odd_s1[GAMMA*SISO_GAMMA_W+:SISO_GAMMA_W]
        ) + beta_s1[NEXT*SM_W+:SM_W];
      end
    end
  endgenerate

  integer step;
  integer bit_u;
  integer pair;
  always @(posedge clk) begin
    for (step = 0; step < 2; step = step + 1) begin
      for (bit_u = 0; bit_u < 2; bit_u = bit_u + 1) begin
        for (pair = 0; pair < 4; pair = pair + 1) begin
          max4_s2[step][bit_u][pair] <=
              mod_max(path[step][bit_u][2*pair], path[step][bit_u][2*pair+1]);
        end
      end
    end
    x_even_s2 <= x_even_s1;
    x_odd_s2  <= x_odd_s1;
  end

  // Stage 3: remaining max levels
  reg [SM_W-1:0] max_s3[0:1][0:1];
  reg [LLR_W-1:0] x_even_s3;
  reg [LLR_W-1:0] x_odd_s3;

  always @(posedge clk) begin
    for (step = 0; step < 2; step = step + 1) begin
      for (bit_u = 0; bit_u < 2; bit_u = bit_u + 1) begin
        max_s3[step][bit_u] <= mod_max(
            mod_max(
                max4_s2[step][bit_u][0], max4_s2[step][bit_u][1]
            ),
            mod_max(
                max4_s2[step][bit_u][2], max4_s2[step][bit_u][3])
        );
      end
    end
    x_even_s3 <= x_even_s2;
    x_odd_s3  <= x_odd_s2;
  end

  // Stage 4: LLR as the difference of the two maxima
  reg [SISO_LLR_W-1:0] llr_s4[0:1];
  reg [LLR_W-1:0] x_s4[0:1];

  always @(posedge clk) begin
    for (step = 0; step < 2; step = step + 1) begin
      llr_s4[step] <= max_s3[step][0] - max_s3[step][1];
    end
    x_s4[0] <= x_even_s3;
    x_s4[1] <= x_odd_s3;
  end

  // Stage 5: extrinsic scaled by 11/16, a-posteriori value and hard bit
  wire signed [SCALED_W-1:0] llr_wide[0:1];
  wire signed [SCALED_W-1:0] x_wide  [0:1];
  wire signed [SCALED_W-1:0] scaled  [0:1];
  wire signed [SCALED_W-1:0] ext_sat [0:1];
  wire signed [SCALED_W-1:0] app_sat [0:1];

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_out
      assign llr_wide[i] = {{(SCALED_W - SISO_LLR_W) {llr_s4[i][SISO_LLR_W-1]}}, llr_s4[i]};
      assign x_wide[i] = {{(SCALED_W - LLR_W) {x_s4[i][LLR_W-1]}}, x_s4[i]};
      assign scaled[i] = (llr_wide[i] <<< 4) + (llr_wide[i] <<< 2) + (llr_wide[i] <<< 1)
          - (x_wide[i] <<< 3) - (x_wide[i] <<< 1) - x_wide[i];
      assign ext_sat[i] = clamp(scaled[i] >>> 4, EXT_MAX);
      assign app_sat[i] = clamp(llr_wide[i] <<< 1, LLR_MAX);
    end
  endgenerate

  always @(posedge clk) begin
    ext_even  <= ext_sat[0][EXT_W-1:0];
    ext_odd   <= ext_sat[1][EXT_W-1:0];
    app_even  <= app_sat[0][LLR_W-1:0];
    app_odd   <= app_sat[1][LLR_W-1:0];
    hard_even <= llr_s4[0][SISO_LLR_W-1];
    hard_odd  <= llr_s4[1][SISO_LLR_W-1];
  end

endmodule

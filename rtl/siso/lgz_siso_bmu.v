// SISO branch metrics

module lgz_siso_bmu (
    clk,
    x_even,
    x_odd,
    y_even,
    y_odd,
    gamma_even,
    gamma_odd,
    branch,
    delta
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  parameter FORWARD = 1;

  input wire clk;
  input wire [LLR_W-1:0] x_even;
  input wire [LLR_W-1:0] x_odd;
  input wire [LLR_W-1:0] y_even;
  input wire [LLR_W-1:0] y_odd;
  output reg [4*SISO_GAMMA_W-1:0] gamma_even;
  output reg [4*SISO_GAMMA_W-1:0] gamma_odd;
  output reg [SISO_COMBOS*SISO_BRANCH_W-1:0] branch;
  output reg [SISO_STATES*SISO_COMPARES*SISO_DELTA_W-1:0] delta;

  // Branch combination {u1, p1, u2, p2} of candidate c of state s
  function integer combo;
    input integer forward;
    input integer s;
    input integer c;
    integer r0, r1, r2, a1, a2, u1, u2, p1, p2;
    begin
      if (forward != 0) begin
        a2 = (s >> 2) & 1;
        a1 = (s >> 1) & 1;
        r0 = s & 1;
        r1 = (c >> 1) & 1;
        r2 = c & 1;
        u1 = a1 ^ r1 ^ r2;
        u2 = a2 ^ r0 ^ r1;
      end else begin
        r0 = (s >> 2) & 1;
        r1 = (s >> 1) & 1;
        r2 = s & 1;
        u1 = (c >> 1) & 1;
        u2 = c & 1;
        a1 = u1 ^ r1 ^ r2;
        a2 = u2 ^ r0 ^ r1;
      end
      p1 = a1 ^ r0 ^ r2;
      p2 = a2 ^ a1 ^ r1;
      combo = 8 * u1 + 4 * p1 + 2 * u2 + p2;
    end
  endfunction

  // Candidate pair of comparator k
  function integer cmp_first;
    input integer k;
    begin
      cmp_first = (k < 3) ? 0 : (k < 5) ? 1 : 2;
    end
  endfunction

  function integer cmp_second;
    input integer k;
    begin
      cmp_second = (k < 3) ? k + 1 : (k < 5) ? k - 1 : 3;
    end
  endfunction

  wire signed [SISO_GAMMA_W-1:0] gamma_e[0:3];
  wire signed [SISO_GAMMA_W-1:0] gamma_o[0:3];
  wire signed [SISO_BRANCH_W-1:0] sum[0:SISO_COMBOS-1];
  // Halving drops bit 0 of the sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [LLR_W:0] xy_even;
  wire signed [LLR_W:0] xy_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Halve each step's metrics
  assign xy_even = $signed({x_even[LLR_W-1], x_even}) + $signed({y_even[LLR_W-1], y_even});
  assign xy_odd = $signed({x_odd[LLR_W-1], x_odd}) + $signed({y_odd[LLR_W-1], y_odd});
  assign gamma_e[0] = xy_even[LLR_W:1];
  assign gamma_e[1] = $signed(x_even) >>> 1;
  assign gamma_e[2] = $signed(y_even) >>> 1;
  assign gamma_e[3] = {SISO_GAMMA_W{1'b0}};
  assign gamma_o[0] = xy_odd[LLR_W:1];
  assign gamma_o[1] = $signed(x_odd) >>> 1;
  assign gamma_o[2] = $signed(y_odd) >>> 1;
  assign gamma_o[3] = {SISO_GAMMA_W{1'b0}};

  genvar g;
  genvar s;
  genvar k;

  // Add the two steps of every combination
  generate
    for (g = 0; g < SISO_COMBOS; g = g + 1) begin : g_combo
      assign sum[g] = $signed(
          {gamma_e[g>>2][SISO_GAMMA_W-1], gamma_e[g>>2]}
      ) + $signed(
          {gamma_o[g&3][SISO_GAMMA_W-1], gamma_o[g&3]}
      );
    end
  endgenerate

  // Register gammas and combinations
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      gamma_even[i*SISO_GAMMA_W+:SISO_GAMMA_W] <= gamma_e[i];
      gamma_odd[i*SISO_GAMMA_W+:SISO_GAMMA_W]  <= gamma_o[i];
    end
    for (i = 0; i < SISO_COMBOS; i = i + 1) begin
      branch[i*SISO_BRANCH_W+:SISO_BRANCH_W] <= sum[i];
    end
  end

  // Register the candidate differences of every comparator
  generate
    for (s = 0; s < SISO_STATES; s = s + 1) begin : g_state
      for (k = 0; k < SISO_COMPARES; k = k + 1) begin : g_cmp
        localparam integer FIRST = combo(FORWARD, s, cmp_first(k));
        localparam integer SECOND = combo(FORWARD, s, cmp_second(k));
        always @(posedge clk) begin
          delta[(s*SISO_COMPARES+k)*SISO_DELTA_W+:SISO_DELTA_W] <=
              $signed({sum[FIRST][SISO_BRANCH_W-1], sum[FIRST]}) -
              $signed({sum[SECOND][SISO_BRANCH_W-1], sum[SECOND]});
        end
      end
    end
  endgenerate

endmodule

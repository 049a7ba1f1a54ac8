// Radix-4 add-compare-select

module lgz_siso_acs (
    metric_in,
    branch,
    delta,
    metric_out
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  parameter FORWARD = 1;

  input wire [SISO_VEC_W-1:0] metric_in;
  input wire [SISO_COMBOS*SISO_BRANCH_W-1:0] branch;
  input wire [SISO_STATES*SISO_COMPARES*SISO_DELTA_W-1:0] delta;
  output wire [SISO_VEC_W-1:0] metric_out;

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

  // Metric index of candidate c of state s, predecessor or successor
  function integer source;
    input integer forward;
    input integer s;
    input integer c;
    integer r0, r1, r2, a1, a2;
    begin
      if (forward != 0) begin
        source = 4 * (s & 1) + c;
      end else begin
        r0 = (s >> 2) & 1;
        r1 = (s >> 1) & 1;
        r2 = s & 1;
        a1 = ((c >> 1) & 1) ^ r1 ^ r2;
        a2 = (c & 1) ^ r0 ^ r1;
        source = 4 * a2 + 2 * a1 + r0;
      end
    end
  endfunction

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

  genvar s;
  genvar c;
  genvar k;

  generate
    for (s = 0; s < SISO_STATES; s = s + 1) begin : g_state
      wire [SM_W-1:0] candidate[0:3];
      wire [SISO_COMPARES-1:0] wins;
      wire [SM_W-1:0] best;

      // Add the four candidates
      for (c = 0; c < 4; c = c + 1) begin : g_cand
        localparam integer SRC = source(FORWARD, s, c);
        localparam integer CMB = combo(FORWARD, s, c);
        wire [SISO_BRANCH_W-1:0] gamma = branch[CMB*SISO_BRANCH_W+:SISO_BRANCH_W];
        assign candidate[c] = metric_in[SRC*SM_W+:SM_W]
            + {{(SM_W - SISO_BRANCH_W) {gamma[SISO_BRANCH_W-1]}}, gamma};
      end

      // Compare the metric difference plus the precomputed branch difference
      for (k = 0; k < SISO_COMPARES; k = k + 1) begin : g_cmp
        localparam integer SRC_A = source(FORWARD, s, cmp_first(k));
        localparam integer SRC_B = source(FORWARD, s, cmp_second(k));
        wire [SISO_DELTA_W-1:0] diff = delta[(s*SISO_COMPARES+k)*SISO_DELTA_W+:SISO_DELTA_W];
        wire [SM_W-1:0] total = metric_in[SRC_A*SM_W+:SM_W] - metric_in[SRC_B*SM_W+:SM_W]
            + {{(SM_W - SISO_DELTA_W) {diff[SISO_DELTA_W-1]}}, diff};
        assign wins[k] = ~total[SM_W-1];
      end

      // Select the largest, lowest index on a tie
      assign best = (wins[0] & wins[1] & wins[2]) ? candidate[0] :
                    (~wins[0] & wins[3] & wins[4]) ? candidate[1] :
                    (~wins[1] & ~wins[3] & wins[5]) ? candidate[2] : candidate[3];
      assign metric_out[s*SM_W+:SM_W] = best;
    end
  endgenerate

endmodule

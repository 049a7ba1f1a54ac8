// SISO lanes

module lgz_siso (
    clk,
    rst_n,
    hi_start,
    hi_code,
    hi_first,
    cfg_sub_len,
    cfg_win,
    cfg_lanes_log2,
    tail_llr,
    in_valid,
    in_sys_even,
    in_sys_odd,
    in_apr_even,
    in_apr_odd,
    in_par_even,
    in_par_odd,
    out_valid,
    out_ext_even,
    out_ext_odd,
    out_app_even,
    out_app_odd,
    out_hard_even,
    out_hard_odd
);
  `include "lgz_params.vh"
  `include "lgz_siso.vh"

  input wire clk;
  input wire rst_n;
  input wire hi_start;
  input wire hi_code;
  input wire hi_first;
  input wire [SUB_W-1:0] cfg_sub_len;
  input wire [WIN_W-1:0] cfg_win;
  input wire [2:0] cfg_lanes_log2;
  input wire [12*LLR_W-1:0] tail_llr;
  input wire in_valid;
  input wire [LANES*LLR_W-1:0] in_sys_even;
  input wire [LANES*LLR_W-1:0] in_sys_odd;
  input wire [LANES*EXT_W-1:0] in_apr_even;
  input wire [LANES*EXT_W-1:0] in_apr_odd;
  input wire [LANES*LLR_W-1:0] in_par_even;
  input wire [LANES*LLR_W-1:0] in_par_odd;
  output wire out_valid;
  output wire [LANES*EXT_W-1:0] out_ext_even;
  output wire [LANES*EXT_W-1:0] out_ext_odd;
  output wire [LANES*LLR_W-1:0] out_app_even;
  output wire [LANES*LLR_W-1:0] out_app_odd;
  output wire [LANES-1:0] out_hard_even;
  output wire [LANES-1:0] out_hard_odd;

  // Take hi_start without in_valid as an acquisition pair, which carries the
  // previous lane's values, and hi_start with in_valid as pair 0
  wire in_acq = hi_start && !in_valid;
  wire pair_start = hi_start && in_valid;

  // Run the shared schedule
  wire alpha_valid;
  wire alpha_load_acq;
  wire alpha_load_pair;
  wire alpha_store;
  wire alpha_code;
  wire alpha_first;
  wire ring_we;
  wire [SISO_RING_AW-1:0] ring_waddr;
  wire cap_we;
  wire [SISO_CAP_AW-1:0] cap_waddr;
  wire cap_re;
  wire [SISO_CAP_AW-1:0] cap_raddr;
  wire [1:0] acq_tap;
  wire acq_border;
  wire acq_re;
  wire [SISO_ACQ_AW-1:0] acq_raddr;
  wire acq_valid;
  wire [1:0] acq_ahead_mode;
  wire acq_ahead_border;
  wire acq_ahead_code;
  wire acq_ahead_parity;
  wire acq_ahead_first;
  wire acq_first;
  wire acq_we;
  wire acq_store_end;
  wire [SISO_ACQ_AW-1:0] acq_waddr;
  wire ring_re;
  wire [SISO_RING_AW-1:0] ring_raddr;
  wire beta_valid;
  wire beta_load;
  wire beta_store_border;
  wire beta_code;
  wire beta_parity;
  wire beta_ahead_load_end;
  wire beta_ahead_code;

  lgz_siso_win u_win (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_acq             (in_acq),
      .hi_start           (pair_start),
      .hi_code            (hi_code),
      .hi_first           (hi_first),
      .cfg_sub_len        (cfg_sub_len),
      .cfg_win            (cfg_win),
      .in_valid           (in_valid),
      .alpha_valid        (alpha_valid),
      .alpha_load_acq     (alpha_load_acq),
      .alpha_load_pair    (alpha_load_pair),
      .alpha_store        (alpha_store),
      .alpha_code         (alpha_code),
      .alpha_first        (alpha_first),
      .ring_we            (ring_we),
      .ring_waddr         (ring_waddr),
      .cap_we             (cap_we),
      .cap_waddr          (cap_waddr),
      .cap_re             (cap_re),
      .cap_raddr          (cap_raddr),
      .acq_tap            (acq_tap),
      .acq_border         (acq_border),
      .acq_re             (acq_re),
      .acq_raddr          (acq_raddr),
      .acq_valid          (acq_valid),
      .acq_ahead_mode     (acq_ahead_mode),
      .acq_ahead_border   (acq_ahead_border),
      .acq_ahead_code     (acq_ahead_code),
      .acq_ahead_parity   (acq_ahead_parity),
      .acq_ahead_first    (acq_ahead_first),
      .acq_first          (acq_first),
      .acq_we             (acq_we),
      .acq_store_end      (acq_store_end),
      .acq_waddr          (acq_waddr),
      .ring_re            (ring_re),
      .ring_raddr         (ring_raddr),
      .beta_valid         (beta_valid),
      .beta_load          (beta_load),
      .beta_store_border  (beta_store_border),
      .beta_code          (beta_code),
      .beta_parity        (beta_parity),
      .beta_ahead_load_end(beta_ahead_load_end),
      .beta_ahead_code    (beta_ahead_code),
      .out_valid          (out_valid)
  );

  // Compute the tail vectors of both codes
  wire [2*SISO_VEC_W-1:0] tail_vec;

  lgz_siso_tail u_tail (
      .clk     (clk),
      .tail_llr(tail_llr),
      .tail_vec(tail_vec)
  );

  // Decode the lane count
  wire [LANES-1:0] lane_active;
  wire [LANES-1:0] lane_last;
  genvar i;

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_decode
      assign lane_active[i] = (i < (1 << cfg_lanes_log2));
      assign lane_last[i]   = ((i + 1) == (1 << cfg_lanes_log2));
    end
  endgenerate

  // Chain the border vectors between neighbours
  wire [2*SISO_VEC_W-1:0] alpha_border[0:LANES];
  wire [4*SISO_VEC_W-1:0] beta_border[0:LANES];
  wire [SISO_XY_W-1:0] lane_xy[0:LANES];

  assign alpha_border[LANES] = {2 * SISO_VEC_W{1'b0}};
  assign beta_border[LANES] = {4 * SISO_VEC_W{1'b0}};
  assign lane_xy[LANES] = {SISO_XY_W{1'b0}};

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_lane
      wire [2*SISO_VEC_W-1:0] prev_alpha;

      if (i == 0) begin : g_head
        assign prev_alpha = {2 * SISO_VEC_W{1'b0}};
      end else begin : g_body
        assign prev_alpha = alpha_border[i-1];
      end

      lgz_siso_lane u_lane (
          .clk                (clk),
          .lane_active        (lane_active[i]),
          .start_known        (i == 0),
          .end_tail           (lane_last[i]),
          .in_sys_even        (in_sys_even[i*LLR_W+:LLR_W]),
          .in_sys_odd         (in_sys_odd[i*LLR_W+:LLR_W]),
          .in_apr_even        (in_apr_even[i*EXT_W+:EXT_W]),
          .in_apr_odd         (in_apr_odd[i*EXT_W+:EXT_W]),
          .in_par_even        (in_par_even[i*LLR_W+:LLR_W]),
          .in_par_odd         (in_par_odd[i*LLR_W+:LLR_W]),
          .alpha_valid        (alpha_valid),
          .alpha_load_acq     (alpha_load_acq),
          .alpha_load_pair    (alpha_load_pair),
          .alpha_store        (alpha_store),
          .alpha_code         (alpha_code),
          .alpha_first        (alpha_first),
          .ring_we            (ring_we),
          .ring_waddr         (ring_waddr),
          .cap_we             (cap_we),
          .cap_waddr          (cap_waddr),
          .cap_re             (cap_re),
          .cap_raddr          (cap_raddr),
          .acq_tap            (acq_tap),
          .acq_border         (acq_border),
          .acq_re             (acq_re),
          .acq_raddr          (acq_raddr),
          .acq_valid          (acq_valid),
          .acq_ahead_mode     (acq_ahead_mode),
          .acq_ahead_border   (acq_ahead_border),
          .acq_ahead_code     (acq_ahead_code),
          .acq_ahead_parity   (acq_ahead_parity),
          .acq_ahead_first    (acq_ahead_first),
          .acq_first          (acq_first),
          .acq_we             (acq_we),
          .acq_store_end      (acq_store_end),
          .acq_waddr          (acq_waddr),
          .ring_re            (ring_re),
          .ring_raddr         (ring_raddr),
          .beta_valid         (beta_valid),
          .beta_load          (beta_load),
          .beta_store_border  (beta_store_border),
          .beta_code          (beta_code),
          .beta_parity        (beta_parity),
          .beta_ahead_load_end(beta_ahead_load_end),
          .beta_ahead_code    (beta_ahead_code),
          .prev_alpha         (prev_alpha),
          .next_beta          (beta_border[i+1]),
          .next_xy            (lane_xy[i+1]),
          .tail_vec           (tail_vec),
          .alpha_border       (alpha_border[i]),
          .beta_border        (beta_border[i]),
          .lane_xy            (lane_xy[i]),
          .out_ext_even       (out_ext_even[i*EXT_W+:EXT_W]),
          .out_ext_odd        (out_ext_odd[i*EXT_W+:EXT_W]),
          .out_app_even       (out_app_even[i*LLR_W+:LLR_W]),
          .out_app_odd        (out_app_odd[i*LLR_W+:LLR_W]),
          .out_hard_even      (out_hard_even[i]),
          .out_hard_odd       (out_hard_odd[i])
      );
    end
  endgenerate

endmodule

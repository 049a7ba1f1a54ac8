// SISO assertions

module lgz_siso_chk (
    input wire clk,
    input wire rst_n,
    input wire in_acq,
    input wire hi_start,
    input wire in_valid,
    input wire [8:0] cfg_sub_len,
    input wire [6:0] cfg_win,
    input wire out_valid
);
  localparam int OUT_LAG_MAX = 64;
  localparam int ACQ_STEPS = 8;
  localparam int OUT_DELAY = 6;

  int remaining;
  logic [OUT_LAG_MAX-1:0] out_due;
  int out_lag;

  assign out_lag = cfg_win / 2 + ACQ_STEPS + OUT_DELAY;

  // Track the pairs still due in this half-iteration and the outputs due
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= 0;
      out_due   <= '0;
    end else begin
      if (hi_start && in_valid) remaining <= cfg_sub_len / 2 - 1;
      else if (remaining > 0) remaining <= remaining - 1;
      out_due <= (out_due >> 1) | (in_valid ? (OUT_LAG_MAX'(1) << (out_lag - 1)) : '0);
    end
  end

  // Inputs only in the B/2 cycles from pair 0, without a gap
  wire pair_start = hi_start && in_valid;

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pair_start |-> remaining == 0)
  else begin
    lgz_check_pkg::fail();
    $error("hi_start while %0d pairs of the previous half-iteration are due", remaining);
  end

  a_valid_window :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> pair_start || remaining > 0)
  else begin
    lgz_check_pkg::fail();
    $error("in_valid outside the B/2 cycles after hi_start");
  end

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) remaining > 0 |-> in_valid)
  else begin
    lgz_check_pkg::fail();
    $error("in_valid dropped inside a half-iteration");
  end

  // Acquisition pairs in a run of Ab/2 = min(floor(W/4), B/2) that ends
  // just before pair 0
  int acq_count;
  int half_border;

  assign half_border = (cfg_win / 4 < cfg_sub_len / 2) ? cfg_win / 4 : cfg_sub_len / 2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acq_count <= 0;
    else if (pair_start) acq_count <= 0;
    else if (in_acq) acq_count <= acq_count + 1;
  end

  a_acq_count :
  assert property (@(posedge clk) disable iff (!rst_n) pair_start |-> acq_count == half_border)
  else begin
    lgz_check_pkg::fail();
    $error("%0d acquisition pairs before pair 0, expected %0d", acq_count, half_border);
  end

  a_acq_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_acq ##1 !in_acq |-> pair_start)
  else begin
    lgz_check_pkg::fail();
    $error("acquisition pairs not followed by pair 0");
  end

  a_acq_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) pair_start |-> $past(in_acq))
  else begin
    lgz_check_pkg::fail();
    $error("pair 0 without acquisition pairs just before it");
  end

  // Configuration held from the first hi_start to the last output. The
  // window control registers what it forms from cfg_win and cfg_sub_len and
  // uses it from pair 0 on, one cycle late.
  logic start_seen;
  logic [8:0] sub_len_last;
  logic [6:0] win_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen   <= 1'b0;
      sub_len_last <= '0;
      win_last     <= '0;
    end else begin
      start_seen   <= hi_start;
      sub_len_last <= cfg_sub_len;
      win_last     <= cfg_win;
    end
  end

  a_cfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) start_seen || out_due != '0 |->
      cfg_sub_len == sub_len_last && cfg_win == win_last)
  else begin
    lgz_check_pkg::fail();
    $error("configuration changed from B=%0d W=%0d to B=%0d W=%0d in a half-iteration",
           $sampled(sub_len_last), $sampled(win_last), $sampled(cfg_sub_len), $sampled(cfg_win));
  end

  // One output per input pair, W/2 + A + SISO_OUT_DELAY cycles later, with
  // the lag of the window length in force when the pair arrived
  a_out_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == out_due[0])
  else begin
    lgz_check_pkg::fail();
    $error("out_valid does not follow in_valid by W/2 + %0d cycles", ACQ_STEPS + OUT_DELAY);
  end

endmodule

module lgz_siso_win_chk (
    input wire clk,
    input wire rst_n,
    input wire acq_fire,
    input wire acq_busy,
    input wire border_pre,
    input wire beta_fire,
    input wire beta_busy
);

  // A window starts only when the previous one has finished
  a_acq_single :
  assert property (@(posedge clk) disable iff (!rst_n) acq_fire |-> !acq_busy)
  else begin
    lgz_check_pkg::fail();
    $error("acquisition started while another runs");
  end

  a_border_alone :
  assert property (@(posedge clk) disable iff (!rst_n) border_pre |-> !acq_fire && !acq_busy)
  else begin
    lgz_check_pkg::fail();
    $error("border acquisition overlaps a window acquisition");
  end

  a_beta_single :
  assert property (@(posedge clk) disable iff (!rst_n) beta_fire |-> !beta_busy)
  else begin
    lgz_check_pkg::fail();
    $error("beta window started while another runs");
  end

endmodule

module lgz_siso_lane_chk (
    input wire clk,
    input wire lane_active,
    input wire alpha_valid,
    input wire [87:0] alpha_in,
    input wire [479:0] alpha_delta,
    input wire acq_valid,
    input wire acq_load,
    input wire [87:0] acq_in,
    input wire [479:0] acq_delta,
    input wire beta_valid,
    input wire [87:0] beta_in,
    input wire [479:0] beta_delta
);
  localparam int STATES = 8;
  localparam int SM = 11;
  localparam int DW = 10;
  localparam int LIMIT = 636;

  // Skip the first edge
  logic armed;
  lgz_first_edge u_first_edge (
      .clk  (clk),
      .armed(armed)
  );

  // Metric index of candidate c of state s
  function automatic int source(bit forward, int s, int c);
    int r0, r1, r2, a1, a2;
    if (forward) return 4 * (s & 1) + c;
    r0 = (s >> 2) & 1;
    r1 = (s >> 1) & 1;
    r2 = s & 1;
    a1 = ((c >> 1) & 1) ^ r1 ^ r2;
    a2 = (c & 1) ^ r0 ^ r1;
    return 4 * a2 + 2 * a1 + r0;
  endfunction

  // Largest compared difference of one radix-4 step
  function automatic int widest(bit forward, logic [87:0] metric, logic [479:0] delta);
    int first [6];
    int second[6];
    int high;
    first  = '{0, 0, 0, 1, 1, 2};
    second = '{1, 2, 3, 2, 3, 3};
    high   = 0;
    for (int s = 0; s < STATES; s++) begin
      for (int k = 0; k < 6; k++) begin
        logic [SM-1:0] diff;
        int total;
        diff = metric[source(forward, s, first[k])*SM+:SM] -
            metric[source(forward, s, second[k])*SM+:SM];
        total = int'($signed(diff)) + int'($signed(delta[(s*6+k)*DW+:DW]));
        if (total < 0) total = -total;
        if (total > high) high = total;
      end
    end
    return high;
  endfunction

  // Every compared difference stays within the 635 of the branch-metric
  // bound, well below the modulo range. The messages take sampled values,
  // since the action block runs after the clock edge.
  a_alpha_bound :
  assert property (@(posedge clk) armed && lane_active && alpha_valid |-> widest(
      1'b1, alpha_in, alpha_delta
  ) < LIMIT)
  else begin
    lgz_check_pkg::fail();
    $error("alpha compare reaches %0d", widest(1'b1, $sampled(alpha_in), $sampled(alpha_delta)));
  end

  a_acq_bound :
  assert property (@(posedge clk) armed && lane_active && acq_valid && !acq_load |-> widest(
      1'b0, acq_in, acq_delta
  ) < LIMIT)
  else begin
    lgz_check_pkg::fail();
    $error("acquisition compare reaches %0d", widest(1'b0, $sampled(acq_in), $sampled(acq_delta)));
  end

  a_beta_bound :
  assert property (@(posedge clk) armed && lane_active && beta_valid |-> widest(
      1'b0, beta_in, beta_delta
  ) < LIMIT)
  else begin
    lgz_check_pkg::fail();
    $error("beta compare reaches %0d", widest(1'b0, $sampled(beta_in), $sampled(beta_delta)));
  end

endmodule

bind lgz_siso lgz_siso_chk u_siso_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_acq     (in_acq),
    .hi_start   (hi_start),
    .in_valid   (in_valid),
    .cfg_sub_len(cfg_sub_len),
    .cfg_win    (cfg_win),
    .out_valid  (out_valid)
);

bind lgz_siso_win lgz_siso_win_chk u_siso_win_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .acq_fire  (acq_fire),
    .acq_busy  (acq_busy),
    .border_pre(border_pre),
    .beta_fire (beta_fire),
    .beta_busy (beta_busy)
);

bind lgz_siso_lane lgz_siso_lane_chk u_siso_lane_chk (
    .clk        (clk),
    .lane_active(lane_active),
    .alpha_valid(alpha_valid),
    .alpha_in   (alpha_in),
    .alpha_delta(alpha_delta),
    .acq_valid  (acq_valid),
    .acq_load   (acq_load),
    .acq_in     (acq_in),
    .acq_delta  (acq_delta),
    .beta_valid (beta_valid),
    .beta_in    (beta_in),
    .beta_delta (beta_delta)
);

// An alpha load comes only with its pair
module lgz_siso_win_load_chk (
    input logic clk,
    input logic rst_n,
    input logic alpha_valid,
    input logic alpha_load
);
  a_load_valid :
  assert property (@(posedge clk) disable iff (!rst_n) alpha_load |-> alpha_valid)
  else begin
    lgz_check_pkg::fail();
    $error("alpha load without a valid pair");
  end
endmodule

bind lgz_siso_win lgz_siso_win_load_chk u_siso_win_load_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alpha_valid(alpha_valid),
    .alpha_load (alpha_load_pair || alpha_load_acq)
);

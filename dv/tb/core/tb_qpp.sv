// QPP address generator testbench

`timescale 1ns / 1ps

module tb_qpp;
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  localparam WATCHDOG = 3_000_000;

  reg clk;
  reg rst_n;
  reg init_start;
  reg init_set;
  reg [SUB_W-1:0] init_sub_len;
  reg [2:0] init_lanes_log2;
  reg [K_W-1:0] init_f1;
  reg [K_W-1:0] init_f2;
  wire init_busy;
  wire [LANES*MR_W-1:0] pi_even;
  wire [LANES*MR_W-1:0] delta_even;
  wire [LANES*MR_W-1:0] pi_odd;
  wire [LANES*MR_W-1:0] delta_odd;
  wire [MR_W-1:0] delta_inc;
  reg job_load;
  reg restart;
  reg advance;
  reg [SUB_W-1:0] cfg_sub_len;
  reg [2:0] cfg_lanes_log2;
  wire [LANES*LANE_W-1:0] keys_even;
  wire [LANES*LANE_W-1:0] keys_odd;
  wire [ROW_W-1:0] row_even;
  wire [ROW_W-1:0] row_odd;

  // Network under test
  reg [LANES*LANE_W-1:0] sort_keys;
  wire [SORT_SET_W-1:0] settings;
  wire [LANES*LANE_W-1:0] sorted_keys;
  reg [LANES*8-1:0] lane_data;
  reg [LANES*8-1:0] bank_data;
  wire [LANES*8-1:0] forward_data;
  wire [LANES*8-1:0] inverse_data;

  lgz_qpp_init u_init (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (init_start),
      .start_set      (init_set),
      .out_set        (init_set),
      .cfg_sub_len    (init_sub_len),
      .cfg_lanes_log2 (init_lanes_log2),
      .cfg_f1         (init_f1),
      .cfg_f2         (init_f2),
      .busy           (init_busy),
      .lane_pi_even   (pi_even),
      .lane_delta_even(delta_even),
      .lane_pi_odd    (pi_odd),
      .lane_delta_odd (delta_odd),
      .delta_inc      (delta_inc)
  );

  lgz_qpp_gen u_gen (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_load       (job_load),
      .restart        (restart),
      .advance        (advance),
      .cfg_sub_len    (cfg_sub_len),
      .cfg_lanes_log2 (cfg_lanes_log2),
      .init_pi_even   (pi_even),
      .init_delta_even(delta_even),
      .init_pi_odd    (pi_odd),
      .init_delta_odd (delta_odd),
      .init_delta_inc (delta_inc),
      .keys_even      (keys_even),
      .keys_odd       (keys_odd),
      .row_even       (row_even),
      .row_odd        (row_odd)
  );

  lgz_qpp_sort u_sort (
      .keys       (sort_keys),
      .settings   (settings),
      .sorted_keys(sorted_keys)
  );

  lgz_qpp_perm #(
      .WIDTH  (8),
      .INVERSE(0)
  ) u_forward (
      .settings(settings),
      .in_data (lane_data),
      .out_data(forward_data)
  );

  lgz_qpp_perm #(
      .WIDTH  (8),
      .INVERSE(1)
  ) u_inverse (
      .settings(settings),
      .in_data (bank_data),
      .out_data(inverse_data)
  );

  initial clk = 1'b0;
  always #1.25 clk = !clk;

  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
  end

  int unsigned rng_state;
  function automatic int unsigned rnd();
    rng_state = rng_state * 1664525 + 1013904223;
    return rng_state >> 8;
  endfunction

  int errors;
  int checks;

  // Return the n-th LTE code block size
  function automatic int k_size(input int index);
    if (index < 60) return 40 + 8 * index;
    if (index < 92) return 512 + 16 * (index - 59);
    if (index < 124) return 1024 + 32 * (index - 91);
    return 2048 + 64 * (index - 123);
  endfunction

  // Compare every lane's position with (f1 x + f2 x^2) mod K
  task automatic check_step(input int k, input int f1, input int f2, input int lanes, input int m);
    int sub;
    sub = k / lanes;
    for (int parity = 0; parity < 2; parity++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint x;
        int pos;
        int bank_seen;
        int offset_seen;
        x   = (lane * sub + 2 * m + parity + k) % k;
        pos = int'((longint'(f1) * x + (longint'(f2) * x % k) * x) % k);
        if (lane < lanes) begin
          bank_seen = parity ? u_gen.pi_odd[lane*MR_W+SUB_W+:LANE_W] :
              u_gen.pi_even[lane*MR_W+SUB_W+:LANE_W];
          offset_seen = parity ? u_gen.pi_odd[lane*MR_W+:SUB_W] : u_gen.pi_even[lane*MR_W+:SUB_W];
          checks++;
          if (bank_seen != pos / sub || offset_seen != pos % sub) begin
            if (errors < 10)
              $error(
                  "K=%0d f1=%0d f2=%0d lane %0d step %0d: expected bank %0d offset %0d, seen %0d %0d",
                  k,
                  f1,
                  f2,
                  lane,
                  2 * m + parity,
                  pos / sub,
                  pos % sub,
                  bank_seen,
                  offset_seen
              );
            errors++;
          end
          if ((parity ? keys_odd[lane*LANE_W+:LANE_W] : keys_even[lane*LANE_W+:LANE_W]) != pos / sub)
          begin
            if (errors < 10)
              $error("K=%0d lane %0d step %0d: key differs from the bank", k, lane, 2 * m + parity);
            errors++;
          end
          if (lane == 0 && (parity ? row_odd : row_even) != (pos % sub) / 2) begin
            if (errors < 10)
              $error(
                  "K=%0d step %0d: row %0d, expected %0d",
                  k,
                  2 * m + parity,
                  parity ? row_odd : row_even,
                  (pos % sub) / 2
              );
            errors++;
          end
        end else if ((parity ? keys_odd[lane*LANE_W+:LANE_W] : keys_even[lane*LANE_W+:LANE_W]) != lane)
        begin
          if (errors < 10) $error("K=%0d idle lane %0d does not keep its own key", k, lane);
          errors++;
        end
      end
    end
  endtask

  // Run the start-value program and walk one half-iteration twice, each
  // time from iB - Ab after (B-Ab)/2 skipped steps, with a random W
  task automatic run_size(input int k, input int f1, input int f2);
    int lanes;
    int lanes_log2;
    int sub;
    int win;
    int half_border;
    lanes = (k % 32 == 0) ? 16 : (k % 16 == 0) ? 8 : 4;
    lanes_log2 = (lanes == 16) ? 4 : (lanes == 8) ? 3 : 2;
    sub = k / lanes;
    win = 16 + 2 * (rnd() % 25);
    half_border = (win / 4 < sub / 2) ? win / 4 : sub / 2;
    init_sub_len <= sub[SUB_W-1:0];
    init_lanes_log2 <= lanes_log2[2:0];
    init_f1 <= f1[K_W-1:0];
    init_f2 <= f2[K_W-1:0];
    init_set <= !init_set;
    init_start <= 1'b1;
    @(posedge clk);
    init_start <= 1'b0;
    @(posedge clk);
    while (init_busy) @(posedge clk);
    cfg_sub_len <= sub[SUB_W-1:0];
    cfg_lanes_log2 <= lanes_log2[2:0];
    job_load <= 1'b1;
    @(posedge clk);
    job_load <= 1'b0;
    @(posedge clk);
    for (int pass = 0; pass < 2; pass++) begin
      advance <= 1'b1;
      repeat (sub / 2 - half_border) @(posedge clk);
      advance <= 1'b0;
      for (int m = -half_border; m < sub / 2; m++) begin
        #0.1;
        check_step(k, f1, f2, lanes, m);
        advance <= (m != sub / 2 - 1);
        restart <= (m == sub / 2 - 1);
        @(posedge clk);
      end
      advance <= 1'b0;
      restart <= 1'b0;
    end
  endtask

  // Check the sort and both slave directions on one permutation
  task automatic check_network(input int lanes);
    int key_of[LANES];
    for (int lane = 0; lane < LANES; lane++) key_of[lane] = lane;
    for (int lane = lanes - 1; lane > 0; lane--) begin
      int other;
      int swap;
      other = rnd() % (lane + 1);
      swap = key_of[lane];
      key_of[lane] = key_of[other];
      key_of[other] = swap;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      sort_keys[lane*LANE_W+:LANE_W] = key_of[lane][LANE_W-1:0];
      lane_data[lane*8+:8] = 8'(lane + 16 * (rnd() % 16));
      bank_data[lane*8+:8] = 8'(rnd());
    end
    #1;
    checks++;
    for (int lane = 0; lane < LANES; lane++) begin
      if (sorted_keys[lane*LANE_W+:LANE_W] != lane) begin
        $error("sorted key %0d is %0d", lane, sorted_keys[lane*LANE_W+:LANE_W]);
        errors++;
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (forward_data[key_of[lane]*8+:8] != lane_data[lane*8+:8]) begin
        $error("forward network: lane %0d did not reach bank %0d", lane, key_of[lane]);
        errors++;
      end
      if (inverse_data[lane*8+:8] != bank_data[key_of[lane]*8+:8]) begin
        $error("inverse network: bank %0d did not reach lane %0d", key_of[lane], lane);
        errors++;
      end
    end
    sort_keys[LANE_W+:LANE_W] = sort_keys[0+:LANE_W];
    #1;
    begin
      int equal;
      equal = 0;
      for (int lane = 0; lane < LANES - 1; lane++)
      if (sorted_keys[lane*LANE_W+:LANE_W] == sorted_keys[(lane+1)*LANE_W+:LANE_W]) equal++;
      if (equal != 1) begin
        $error("a doubled key gives %0d equal neighbours after the sort", equal);
        errors++;
      end
    end
  endtask

  int seed;
  int sizes;

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed;
    // Drop the reset just after time 0 so that its edge clears random start values
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    init_start = 1'b0;
    init_set = 1'b0;
    job_load = 1'b0;
    restart = 1'b0;
    advance = 1'b0;
    init_sub_len = '0;
    init_lanes_log2 = 3'd2;
    init_f1 = '0;
    init_f2 = '0;
    cfg_sub_len = '0;
    cfg_lanes_log2 = 3'd2;
    sort_keys = '0;
    lane_data = '0;
    bank_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    $display("network: 200 random permutations");
    for (int round = 0; round < 200; round++) check_network(4 << (round % 3));

    $display("generators: the 188 sizes with random coefficients, and four table pairs");
    for (int index = 0; index < 188; index++) begin
      int k;
      k = k_size(index);
      run_size(k, rnd() % k, rnd() % k);
      if (index % 32 == 31)
        $display("  %0d sizes done, %0d checks, %0d errors", index + 1, checks, errors);
    end
    run_size(40, 3, 10);
    run_size(1056, 17, 66);
    run_size(6144, 263, 480);
    run_size(6144, 6143, 6143);

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule

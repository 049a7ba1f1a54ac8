// SISO unit testbench

`timescale 1ns / 1ps

module tb_siso;
  `include "lgz_params.vh"

  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_decode_setup(
    input int k,
    input int f,
    input int f1,
    input int f2,
    input int half_iters,
    input int window,
    input int overlap,
    input int stop,
    input int cb_crc24b
  );
  import "DPI-C" function void lgz_model_set_llr(
    input int stream,
    input int pos,
    input int value
  );
  import "DPI-C" function int lgz_model_decode_run();
  import "DPI-C" function int lgz_model_lanes();
  import "DPI-C" function int lgz_model_llr(
    input int stream,
    input int pos
  );
  import "DPI-C" function int lgz_model_apr(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_ext(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_app(
    input int half_iter,
    input int pos
  );
  import "DPI-C" function int lgz_model_hard(
    input int half_iter,
    input int pos
  );

  localparam int MAX_JOBS = 32;
  localparam int MAX_PRINT = 20;
  localparam int WATCHDOG = 400000;

  // Stimulus patterns
  localparam int MODE_UNIFORM = 0;
  localparam int MODE_SATURATED = 1;
  localparam int MODE_CHANNEL = 2;
  localparam int MODE_STRONG = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg hi_start = 1'b0;
  reg hi_code = 1'b0;
  reg hi_first = 1'b0;
  reg [SUB_W-1:0] cfg_sub_len = '0;
  reg [WIN_W-1:0] cfg_win = '0;
  reg [2:0] cfg_lanes_log2 = '0;
  reg [12*LLR_W-1:0] tail_llr = '0;
  reg in_valid = 1'b0;
  reg [LANES*LLR_W-1:0] in_sys_even = '0;
  reg [LANES*LLR_W-1:0] in_sys_odd = '0;
  reg [LANES*EXT_W-1:0] in_apr_even = '0;
  reg [LANES*EXT_W-1:0] in_apr_odd = '0;
  reg [LANES*LLR_W-1:0] in_par_even = '0;
  reg [LANES*LLR_W-1:0] in_par_odd = '0;
  wire out_valid;
  wire [LANES*EXT_W-1:0] out_ext_even;
  wire [LANES*EXT_W-1:0] out_ext_odd;
  wire [LANES*LLR_W-1:0] out_app_even;
  wire [LANES*LLR_W-1:0] out_app_odd;
  wire [LANES-1:0] out_hard_even;
  wire [LANES-1:0] out_hard_odd;

  always #1.25 clk = ~clk;

  lgz_siso dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hi_start      (hi_start),
      .hi_code       (hi_code),
      .hi_first      (hi_first),
      .cfg_sub_len   (cfg_sub_len),
      .cfg_win       (cfg_win),
      .cfg_lanes_log2(cfg_lanes_log2),
      .tail_llr      (tail_llr),
      .in_valid      (in_valid),
      .in_sys_even   (in_sys_even),
      .in_sys_odd    (in_sys_odd),
      .in_apr_even   (in_apr_even),
      .in_apr_odd    (in_apr_odd),
      .in_par_even   (in_par_even),
      .in_par_odd    (in_par_odd),
      .out_valid     (out_valid),
      .out_ext_even  (out_ext_even),
      .out_ext_odd   (out_ext_odd),
      .out_app_even  (out_app_even),
      .out_app_odd   (out_app_odd),
      .out_hard_even (out_hard_even),
      .out_hard_odd  (out_hard_odd)
  );

  // Cycle watchdog
  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // Job description and results
  int job_k[MAX_JOBS];
  int job_win[MAX_JOBS];
  int job_overlap[MAX_JOBS];
  int job_half[MAX_JOBS];
  int job_mode[MAX_JOBS];
  int job_seed[MAX_JOBS];
  int job_sum[MAX_JOBS];
  int jobs;
  int job_whole[MAX_JOBS];
  int jitter = 0;
  int reset_job = -1;
  int reset_cycle = 0;
  int after_reset = 0;
  int errors = 0;
  int checked = 0;
  int rng_state;

  // Deterministic xorshift generator
  function automatic int next_random();
    int x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >>> 17) & 32'h00007fff;
    x = x ^ (x << 5);
    rng_state = x;
    return x & 32'h7fffffff;
  endfunction

  function automatic int random_range(int low, int high);
    return low + (next_random() % (high - low + 1));
  endfunction

  function automatic int clamp(int value, int limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // QPP parameters from the LTE interleaver table
  function automatic void qpp_params(int k, output int f1, output int f2);
    case (k)
      40: begin
        f1 = 3;
        f2 = 10;
      end
      48: begin
        f1 = 7;
        f2 = 12;
      end
      56: begin
        f1 = 19;
        f2 = 42;
      end
      64: begin
        f1 = 7;
        f2 = 16;
      end
      72: begin
        f1 = 7;
        f2 = 18;
      end
      80: begin
        f1 = 11;
        f2 = 20;
      end
      88: begin
        f1 = 5;
        f2 = 22;
      end
      96: begin
        f1 = 11;
        f2 = 24;
      end
      104: begin
        f1 = 7;
        f2 = 26;
      end
      112: begin
        f1 = 41;
        f2 = 84;
      end
      120: begin
        f1 = 103;
        f2 = 90;
      end
      128: begin
        f1 = 15;
        f2 = 32;
      end
      264: begin
        f1 = 17;
        f2 = 198;
      end
      512: begin
        f1 = 31;
        f2 = 64;
      end
      1024: begin
        f1 = 31;
        f2 = 64;
      end
      1056: begin
        f1 = 17;
        f2 = 66;
      end
      6144: begin
        f1 = 263;
        f2 = 480;
      end
      default: begin
        f1 = 0;
        f2 = 0;
        $fatal(1, "no QPP table entry for K=%0d", k);
      end
    endcase
  endfunction

  // Parallelism from the sub-block rule
  function automatic int lanes_for(int k);
    if ((k % 32) == 0) return 16;
    if ((k % 16) == 0) return 8;
    return 4;
  endfunction

  function automatic int log2_of(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic int pattern_value(int mode);
    case (mode)
      MODE_SATURATED: return (next_random() & 1) ? 127 : -127;
      MODE_CHANNEL: return clamp(40 + random_range(-90, 90), 127);
      MODE_STRONG: return 127;
      default: return random_range(-127, 127);
    endcase
  endfunction

  // Value of extrinsic copy (h+1) mod 2 at a position, read by an acquisition
  // pair at a model time: the last earlier write of h-1, h-3 and so on
  function automatic int acq_apr(int h, int pos, int read_time, ref int inverse[],
                                 ref int model_start[], input int sub, input int win,
                                 input int nwin);
    int older, step, w, len, j, stamp;
    if (h == 0) return 0;
    for (older = h - 1; older >= 0; older -= 2) begin
      step = (older % 2 == 1) ? inverse[pos] % sub : pos % sub;
      w = step / win;
      len = (w == nwin - 1) ? sub - w * win : win;
      j = step / 2 - w * (win / 2);
      stamp = model_start[older] + (w + 1) * (win / 2) + ACQ_LEN + (len / 2 - 1 - j) + PIPE;
      if (stamp < read_time) return lgz_model_ext(older, pos);
    end
    return 0;
  endfunction

  // Run one job on the model and the lanes
  task automatic run_job(int index);
    int k, win, overlap, half, mode;
    int f1, f2, lanes, sub, half_sub, half_win, latency, done;
    int perm[];
    int inverse[];
    int seen[];
    int model_start[];
    int half_border, source, slot;
    int start_time[];
    int exp_half  [];
    int exp_pair  [];
    int half_last [];
    int last_out, span, base, t, h, m, lane, w, j, len, nwin, step, pos, value;
    int exp_ext, exp_app, exp_hard, got_ext, got_app, got_hard;
    int mismatches, sum;

    k = job_k[index];
    win = job_win[index];
    overlap = job_overlap[index];
    half = job_half[index];
    mode = job_mode[index];
    rng_state = job_seed[index] * 32'h9e3779b1 + 32'h2545f491;
    if (rng_state == 0) rng_state = 1;
    qpp_params(k, f1, f2);
    lanes = lanes_for(k);
    sub = k / lanes;
    half_sub = sub / 2;
    half_win = win / 2;
    latency = half_win + ACQ_LEN + PIPE;
    nwin = (sub + win - 1) / win;
    half_border = (win / 4 < half_sub) ? win / 4 : half_sub;
    $display(
        "job %0d: K=%0d P=%0d B=%0d W=%0d windows=%0d overlap=%0d half-iterations=%0d mode=%0d",
        index, k, lanes, sub, win, nwin, overlap, half, mode);

    // Check the permutation is a bijection
    perm = new[k];
    inverse = new[k];
    seen = new[k];
    foreach (seen[i]) seen[i] = 0;
    for (int x = 0; x < k; x++) begin
      perm[x] = int'((longint'(f1) * x + longint'(f2) * x * x) % k);
      seen[perm[x]]++;
      inverse[perm[x]] = x;
    end
    foreach (seen[i]) begin
      if (seen[i] != 1) $fatal(1, "QPP K=%0d f1=%0d f2=%0d is not a permutation", k, f1, f2);
    end

    // Set up the model
    lgz_model_reset();
    lgz_model_decode_setup(k, 0, f1, f2, half, win, overlap, 0, 0);
    for (int s = 0; s < 3; s++) begin
      for (int p = 0; p < k + 4; p++) lgz_model_set_llr(s, p, pattern_value(mode));
    end
    done = lgz_model_decode_run();
    if (done != half) begin
      $error("job %0d: model ran %0d half-iterations, expected %0d", index, done, half);
      errors++;
    end
    if (lgz_model_lanes() != lanes) begin
      $error("job %0d: model P=%0d, expected %0d", index, lgz_model_lanes(), lanes);
      errors++;
    end

    // Schedule the half-iterations and their outputs. Pair 0 follows the
    // Ab/2 acquisition pairs; the model keeps its own times without jitter.
    start_time = new[half];
    model_start = new[half];
    base = (after_reset ? 0 : JOB_GAP) + half_border;
    for (h = 0; h < half; h++) begin
      model_start[h] = half_border + h * (overlap ? half_sub + half_border : half_sub + latency);
      if (h == 0) start_time[h] = base;
      else
        start_time[h] = start_time[h-1] + (overlap ? half_sub + half_border : half_sub + latency);
      if (h > 0 && jitter != 0) start_time[h] += random_range(0, latency);
    end
    last_out = start_time[half-1] + half_sub + half_win + ACQ_LEN + SISO_OUT_DELAY + 1;
    span = last_out + 2;
    exp_half = new[span];
    exp_pair = new[span];
    foreach (exp_half[i]) exp_half[i] = -1;
    half_last = new[half];
    for (h = 0; h < half; h++) begin
      half_last[h] = 0;
      for (w = 0; w < nwin; w++) begin
        len = (w == nwin - 1) ? sub - w * win : win;
        for (j = 0; j < len / 2; j++) begin
          t = start_time[h] + (w + 1) * half_win + ACQ_LEN + (len / 2 - 1 - j) + SISO_OUT_DELAY;
          if (exp_half[t] != -1) $fatal(1, "schedule collision at cycle %0d", t);
          exp_half[t] = h;
          exp_pair[t] = w * half_win + j;
          if (t > half_last[h]) half_last[h] = t;
        end
      end
    end

    // Configure the lanes right after the previous job's last output, and
    // start JOB_GAP cycles later or in the first cycle after a reset
    after_reset = 0;
    cfg_sub_len = sub[SUB_W-1:0];
    cfg_win = win[WIN_W-1:0];
    cfg_lanes_log2 = log2_of(lanes);
    for (int s = 0; s < 3; s++) begin
      for (int p = 0; p < 4; p++) begin
        tail_llr[(4*s+p)*LLR_W+:LLR_W] = lgz_model_llr(s, k + p);
      end
    end

    // Drive pairs and check outputs cycle by cycle
    mismatches = 0;
    sum = 0;
    for (t = 0; t < span; t++) begin
      if (index == reset_job && t == reset_cycle) break;
      in_valid = 1'b0;
      hi_start = 1'b0;
      for (h = 0; h < half; h++) begin
        if (t >= start_time[h] - half_border && t < start_time[h]) begin
          m = t - start_time[h] + half_border;
          hi_start = 1'b1;
          hi_code = h[0];
          hi_first = (h < 2);
          for (lane = 0; lane < LANES; lane++) begin
            int sys_value[2];
            int par_value[2];
            int apr_value[2];
            for (step = 0; step < 2; step++) begin
              if (lane < lanes) begin
                source = (lane + lanes - 1) % lanes;
                slot = 2 * m + step;
                pos = source * sub + sub - 2 * half_border + slot;
                if (h[0]) begin
                  sys_value[step] = lgz_model_llr(0, perm[pos]);
                  par_value[step] = lgz_model_llr(2, pos);
                  apr_value[step] = acq_apr(
                      h,
                      perm[pos],
                      model_start[h] - half_border + slot / 2,
                      inverse,
                      model_start,
                      sub,
                      win,
                      nwin
                  );
                end else begin
                  sys_value[step] = lgz_model_llr(0, pos);
                  par_value[step] = lgz_model_llr(1, pos);
                  apr_value[step] = acq_apr(
                      h,
                      pos,
                      model_start[h] - half_border + slot / 2,
                      inverse,
                      model_start,
                      sub,
                      win,
                      nwin
                  );
                end
              end else begin
                sys_value[step] = 0;
                par_value[step] = 0;
                apr_value[step] = 0;
              end
            end
            in_sys_even[lane*LLR_W+:LLR_W] = sys_value[0];
            in_sys_odd[lane*LLR_W+:LLR_W]  = sys_value[1];
            in_par_even[lane*LLR_W+:LLR_W] = par_value[0];
            in_par_odd[lane*LLR_W+:LLR_W]  = par_value[1];
            in_apr_even[lane*EXT_W+:EXT_W] = apr_value[0];
            in_apr_odd[lane*EXT_W+:EXT_W]  = apr_value[1];
          end
        end
        if (t >= start_time[h] && t < start_time[h] + half_sub) begin
          m = t - start_time[h];
          in_valid = 1'b1;
          hi_start = (m == 0);
          hi_code = h[0];
          hi_first = (h < 2);
          for (lane = 0; lane < LANES; lane++) begin
            int sys_value[2];
            int par_value[2];
            int apr_value[2];
            for (step = 0; step < 2; step++) begin
              if (lane < lanes) begin
                pos = lane * sub + 2 * m + step;
                if (h[0]) begin
                  sys_value[step] = lgz_model_llr(0, perm[pos]);
                  par_value[step] = lgz_model_llr(2, pos);
                  apr_value[step] = lgz_model_apr(h, perm[pos]);
                end else begin
                  sys_value[step] = lgz_model_llr(0, pos);
                  par_value[step] = lgz_model_llr(1, pos);
                  apr_value[step] = lgz_model_apr(h, pos);
                end
              end else begin
                sys_value[step] = 0;
                par_value[step] = 0;
                apr_value[step] = 0;
              end
            end
            in_sys_even[lane*LLR_W+:LLR_W] = sys_value[0];
            in_sys_odd[lane*LLR_W+:LLR_W]  = sys_value[1];
            in_par_even[lane*LLR_W+:LLR_W] = par_value[0];
            in_par_odd[lane*LLR_W+:LLR_W]  = par_value[1];
            in_apr_even[lane*EXT_W+:EXT_W] = apr_value[0];
            in_apr_odd[lane*EXT_W+:EXT_W]  = apr_value[1];
          end
        end
      end

      // Outputs of this cycle
      if (out_valid !== (exp_half[t] != -1)) begin
        errors++;
        mismatches++;
        if (mismatches <= MAX_PRINT)
          $error(
              "job %0d cycle %0d: out_valid expected %0d seen %b",
              index,
              t,
              exp_half[t] != -1,
              out_valid
          );
      end
      if (exp_half[t] != -1) begin
        h = exp_half[t];
        m = exp_pair[t];
        for (lane = 0; lane < LANES; lane++) begin
          for (step = 0; step < 2; step++) begin
            if (step == 0) begin
              got_ext  = $signed(out_ext_even[lane*EXT_W+:EXT_W]);
              got_app  = $signed(out_app_even[lane*LLR_W+:LLR_W]);
              got_hard = out_hard_even[lane];
            end else begin
              got_ext  = $signed(out_ext_odd[lane*EXT_W+:EXT_W]);
              got_app  = $signed(out_app_odd[lane*LLR_W+:LLR_W]);
              got_hard = out_hard_odd[lane];
            end
            if (lane < lanes) begin
              pos = lane * sub + 2 * m + step;
              if (h[0]) pos = perm[pos];
              exp_ext  = lgz_model_ext(h, pos);
              exp_app  = lgz_model_app(h, pos);
              exp_hard = lgz_model_hard(h, pos);
            end else begin
              pos = -1;
              exp_ext = 0;
              exp_app = 0;
              exp_hard = 0;
            end
            checked++;
            sum = sum * 31 + got_ext * 7 + got_app * 3 + got_hard;
            if (got_ext !== exp_ext || got_app !== exp_app || got_hard !== exp_hard) begin
              errors++;
              mismatches++;
              if (mismatches <= MAX_PRINT)
                $error(
                    "job %0d h=%0d lane %0d pair %0d step %0d position %0d: expected ext %0d app %0d hard %0d, seen ext %0d app %0d hard %0d",
                    index,
                    h,
                    lane,
                    m,
                    step,
                    pos,
                    exp_ext,
                    exp_app,
                    exp_hard,
                    got_ext,
                    got_app,
                    got_hard
                );
            end
          end
        end
        if (t == half_last[h]) begin
          $display("job %0d: half-iteration %0d checked, %0d mismatches so far", index, h,
                   mismatches);
        end
      end
      @(negedge clk);
    end
    in_valid = 1'b0;
    hi_start = 1'b0;
    job_sum[index] = sum;

    // Reset in mid-traffic, then start the next job at once
    if (index == reset_job) begin
      job_whole[index] = 0;
      $display("job %0d: reset at cycle %0d after %0d mismatches", index, t, mismatches);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      after_reset = 1;
      return;
    end
    job_whole[index] = 1;
    $display("job %0d: done, %0d mismatches, output signature %08x", index, mismatches, sum);
  endtask

  // Parse the job list
  initial begin
    string text;
    int parsed;
    jobs = 0;
    for (int i = 0; i < MAX_JOBS; i++) begin
      if ($value$plusargs($sformatf("job%0d=%%s", i), text)) begin
        parsed = $sscanf(
            text,
            "%d:%d:%d:%d:%d:%d",
            job_k[i],
            job_win[i],
            job_overlap[i],
            job_half[i],
            job_mode[i],
            job_seed[i]
        );
        if (parsed != 6) $fatal(1, "cannot parse +job%0d=%s", i, text);
        jobs = i + 1;
      end
    end
    if ($value$plusargs("sweep=%s", text)) begin
      int sweep_k, sweep_overlap, sweep_half, sweep_seed;
      parsed = $sscanf(text, "%d:%d:%d:%d", sweep_k, sweep_overlap, sweep_half, sweep_seed);
      if (parsed != 4) $fatal(1, "cannot parse +sweep=%s", text);
      for (int w = 16; w <= 64; w += 2) begin
        job_k[jobs] = sweep_k;
        job_win[jobs] = w;
        job_overlap[jobs] = sweep_overlap;
        job_half[jobs] = sweep_half;
        job_mode[jobs] = (sweep_seed + jobs) % 4;
        job_seed[jobs] = sweep_seed + jobs;
        jobs++;
      end
      $display("sweep of K=%0d over every window from 16 to 64", sweep_k);
    end
    if (jobs == 0)
      $fatal(1, "no +job0=K:W:overlap:half:mode:seed or +sweep=K:overlap:half:seed given");
    if ($value$plusargs("jitter=%d", jitter)) $display("random gaps between half-iterations");
    if ($value$plusargs("reset_job=%d", reset_job)) begin
      if (!$value$plusargs("reset_cycle=%d", reset_cycle))
        $fatal(1, "+reset_job needs +reset_cycle");
      $display("reset in job %0d at cycle %0d", reset_job, reset_cycle);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < jobs; i++) run_job(i);

    // Identical jobs must give identical outputs whatever ran before
    for (int i = 0; i < jobs; i++) begin
      for (int j = i + 1; j < jobs; j++) begin
        if (job_whole[i] && job_whole[j] && job_k[i] == job_k[j] && job_win[i] == job_win[j] &&
            job_overlap[i] == job_overlap[j] && job_half[i] == job_half[j] &&
            job_mode[i] == job_mode[j] && job_seed[i] == job_seed[j]) begin
          if (job_sum[i] != job_sum[j]) begin
            errors++;
            $error("jobs %0d and %0d are identical but their outputs differ (%08x, %08x)", i, j,
                   job_sum[i], job_sum[j]);
          end else begin
            $display("jobs %0d and %0d: identical outputs after different predecessors", i, j);
          end
        end
      end
    end

    $display("%0d lane outputs checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule

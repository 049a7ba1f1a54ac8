// Encoder rate matcher testbench

module lgz_enc_rm_tb;

  import "DPI-C" function int lgz_model_k_size(input int index);
  import "DPI-C" function int lgz_cb_build(
    input int k,
    input int f,
    output shortint unsigned map[18528]
  );

  localparam int POS_MAX = 6148;
  localparam int MAP_SIZE = 18528;
  localparam shortint unsigned NULL_ENTRY = 16'hFFFF;
  localparam longint WATCHDOG = 3000000;
  localparam int RUN_LATENCY = 16;
  localparam int COPY_LATENCY = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rm_job_valid = 1'b0;
  logic rm_job_ready;
  logic [12:0] rm_job_k = '0;
  logic [5:0] rm_job_f = '0;
  logic [16:0] rm_job_e = '0;
  logic [14:0] rm_job_k0 = '0;
  logic [14:0] rm_job_ncb = '0;
  logic cw_valid = 1'b0;
  logic [9:0] cw_index = '0;
  logic [7:0] cw_d0 = '0;
  logic [7:0] cw_d1 = '0;
  logic [7:0] cw_d2 = '0;
  logic cw_tail_valid = 1'b0;
  logic [11:0] cw_tail = '0;
  logic rm_load_drop = 1'b0;
  logic om_valid;
  logic om_ready = 1'b0;
  logic [63:0] om_data;
  logic om_last;
  logic rm_out_drop = 1'b0;

  lgz_enc_rm u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rm_job_valid (rm_job_valid),
      .rm_job_ready (rm_job_ready),
      .rm_job_k     (rm_job_k),
      .rm_job_f     (rm_job_f),
      .rm_job_e     (rm_job_e),
      .rm_job_k0    (rm_job_k0),
      .rm_job_ncb   (rm_job_ncb),
      .cw_valid     (cw_valid),
      .cw_index     (cw_index),
      .cw_d0        (cw_d0),
      .cw_d1        (cw_d1),
      .cw_d2        (cw_d2),
      .cw_tail_valid(cw_tail_valid),
      .cw_tail      (cw_tail),
      .rm_load_drop (rm_load_drop),
      .om_valid     (om_valid),
      .om_ready     (om_ready),
      .om_data      (om_data),
      .om_last      (om_last),
      .rm_out_drop  (rm_out_drop)
  );

  // Test settings
  string test_name;
  int errors = 0;
  int busy_pct = 0;
  int gap_pct = 0;
  int out_drop_pct = 0;
  int out_drop_any_pct = 0;
  longint cycle = 0;

  // Job description and its codeword
  typedef struct {
    int id;
    int k;
    int f;
    int e;
    int k0;
    int ncb;
    int drop_at;
  } job_t;

  bit codeword[3][POS_MAX];
  shortint unsigned cb_map[MAP_SIZE];

  // Expected words, in output order
  logic [63:0] exp_word[$];
  bit exp_last[$];
  int exp_job[$];
  int jobs_checked = 0;
  int jobs_dropped_out = 0;
  int jobs_dropped_load = 0;
  int words_checked = 0;
  longint first_word_cycle[int];
  longint last_word_cycle[int];
  longint tail_cycle[int];
  int group_bound[$];
  int bound_job[$];
  bit check_bound = 1'b0;
  longint run_start_cycle;
  int worst_slack = 1 << 30;
  job_t job_of[int];

  // Clock, cycle count and watchdog
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
  end

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int rows_of(int k);
    return (k + 4 + 31) / 32;
  endfunction

  // Draw a random LTE code block size
  function automatic int random_k(int max_index);
    return lgz_model_k_size($urandom_range(max_index));
  endfunction

  // First non-NULL position of the circular buffer
  function automatic int first_real(int k, int f);
    void'(lgz_cb_build(k, f, cb_map));
    for (int i = 0; i < 3 * 32 * rows_of(k); i++) if (cb_map[i] != NULL_ENTRY) return i;
    return -1;
  endfunction

  // Build a job with a valid Ncb and k0
  function automatic job_t make_job(int id, int k, int f, int e, int ncb, int k0);
    job_t j;
    int   kpi = 32 * rows_of(k);
    int   low = first_real(k, f) + 1;
    j.id  = id;
    j.k   = k;
    j.f   = f;
    j.e   = e;
    j.ncb = (ncb >= 0) ? ncb : chance(50) ? 3 * kpi : $urandom_range(3 * kpi, low);
    if (j.ncb < low) j.ncb = low;
    j.k0 = (k0 < 0) ? $urandom_range(j.ncb - 1) : k0;
    j.drop_at = -1;
    return j;
  endfunction

  // Fill the codeword with random bits
  task automatic prepare(job_t j);
    for (int s = 0; s < 3; s++)
      for (int p = 0; p < j.k + 4; p++) codeword[s][p] = $urandom_range(1);
  endtask

  // Lower bound of the non-NULL positions below Ncb, and the copy rule,
  // as the encoder cost defines them
  function automatic int cost_real(int k, int f, int ncb);
    int kpi = 32 * (k / 32 + 1);
    int nd = (28 - k % 32 + 32) % 32;
    int nulls = (ncb <= kpi) ? nd + f : 2 * (nd + f) + nd;
    return (ncb > nulls) ? ncb - nulls : 1;
  endfunction

  function automatic bit uses_copy(job_t j);
    return (j.k < 2016) && (j.e > cost_real(j.k, j.f, j.ncb));
  endfunction

  // Groups that the walker may take for one stretch of one region
  function automatic int stretch_groups(job_t j, int first, int last);
    int kpi = 32 * rows_of(j.k);
    int width = (first < kpi) ? 64 : 32;
    int count = (first < kpi) ? last - first + 1 : (last - kpi) / 2 - (first - kpi) / 2 + 1;
    bit wide = rows_of(j.k) >= width;
    return wide ? (count + width - 1) / width : count / width + 17;
  endfunction

  // Groups of one circle from k0, cut at K_Pi, at Ncb and at k0
  function automatic int circle_groups(job_t j);
    int kpi = 32 * rows_of(j.k);
    int pos = j.k0;
    int stretch = j.k0;
    int groups = 0;
    for (int n = 0; n < j.ncb; n++) begin
      int next = (pos + 1 == j.ncb) ? 0 : pos + 1;
      if ((n == j.ncb - 1) || (next == 0) || (next == kpi)) begin
        groups += stretch_groups(j, stretch, pos);
        stretch = next;
      end
      pos = next;
    end
    return groups;
  endfunction

  // Queue the expected words: walk the map from k0, skip NULL, wrap at Ncb,
  // and add up the group bound of the walk. A job through the linear copy
  // is bounded by one circle and then the reads of the copy.
  task automatic expect_job(job_t j);
    int pos = j.k0;
    int taken = 0;
    int stretch = j.k0;
    int groups = 0;
    int kpi = 32 * rows_of(j.k);
    logic [63:0] word = '0;
    void'(lgz_cb_build(j.k, j.f, cb_map));
    while (taken < j.e) begin
      shortint unsigned entry = cb_map[pos];
      if (entry != NULL_ENTRY) begin
        word[taken%64] = codeword[entry>>13][entry&16'h1FFF];
        taken++;
        if ((taken % 64 == 0) || (taken == j.e)) begin
          exp_word.push_back(word);
          exp_last.push_back(taken == j.e);
          exp_job.push_back(j.id);
          word = '0;
        end
      end
      if (taken == j.e) begin
        groups += stretch_groups(j, stretch, pos);
      end else if ((pos + 1 == j.ncb) || (pos + 1 == kpi)) begin
        groups += stretch_groups(j, stretch, pos);
        stretch = (pos + 1 == j.ncb) ? 0 : pos + 1;
      end
      pos = (pos + 1 == j.ncb) ? 0 : pos + 1;
    end
    if (uses_copy(j)) begin
      int real_count = 0;
      for (int i = 0; i < j.ncb; i++) if (cb_map[i] != NULL_ENTRY) real_count++;
      groups = circle_groups(j) + COPY_LATENCY +
          ((real_count >= 64) ? (j.e + 63) / 64 : (j.e + real_count - 1) / real_count);
    end else begin
      groups += RUN_LATENCY;
    end
    group_bound.push_back(groups);
    bound_job.push_back(j.id);
  endtask

  // Claim a store and send the groups and the tail
  task automatic load_job(job_t j, bit at_once);
    if (!at_once) @(negedge clk);
    rm_job_valid = 1'b1;
    rm_job_k = 13'(j.k);
    rm_job_f = 6'(j.f);
    rm_job_e = 17'(j.e);
    rm_job_k0 = 15'(j.k0);
    rm_job_ncb = 15'(j.ncb);
    @(posedge clk);
    if (at_once && !rm_job_ready) begin
      $error("job claim not taken in the first cycle after reset");
      errors++;
    end
    while (!rm_job_ready) @(posedge clk);
    @(negedge clk);
    rm_job_valid = 1'b0;
    rm_job_k = 13'($urandom);
    for (int g = 0; g < j.k / 8; g++) begin
      while (chance(
          gap_pct
      )) begin
        cw_valid = 1'b0;
        @(negedge clk);
      end
      if (g == j.drop_at) begin
        cw_valid = 1'b0;
        rm_load_drop = 1'b1;
        @(negedge clk);
        rm_load_drop = 1'b0;
        jobs_dropped_load++;
        return;
      end
      cw_valid = 1'b1;
      cw_index = 10'(g);
      for (int t = 0; t < 8; t++) begin
        cw_d0[t] = codeword[0][8*g+t];
        cw_d1[t] = codeword[1][8*g+t];
        cw_d2[t] = codeword[2][8*g+t];
      end
      @(negedge clk);
    end
    cw_valid = 1'b0;
    cw_d0 = 8'($urandom);
    while (chance(gap_pct)) @(negedge clk);
    if (j.drop_at == j.k / 8) begin
      rm_load_drop = 1'b1;
      @(negedge clk);
      rm_load_drop = 1'b0;
      jobs_dropped_load++;
      return;
    end
    cw_tail_valid = 1'b1;
    for (int s = 0; s < 3; s++) for (int t = 0; t < 4; t++) cw_tail[4*s+t] = codeword[s][j.k+t];
    expect_job(j);
    job_of[j.id] = j;
    @(negedge clk);
    tail_cycle[j.id] = cycle;
    cw_tail_valid = 1'b0;
    cw_tail = 12'($urandom);
  endtask

  // Drive the output handshake, with a drop now and then after a word
  bit drop_next = 1'b0;

  // A job counts as loaded five cycles after its tail, which is later than
  // the store needs, so an output drop then always finds it.
  function automatic bit head_loaded();
    if (exp_job.size() == 0) return 1'b0;
    if (!tail_cycle.exists(exp_job[0])) return 1'b0;
    return cycle >= tail_cycle[exp_job[0]] + 5;
  endfunction

  always @(negedge clk) begin
    rm_out_drop <= 1'b0;
    if (drop_next || (rst_n && head_loaded() && chance(out_drop_any_pct))) begin
      om_ready <= 1'b0;
      rm_out_drop <= 1'b1;
      drop_next <= 1'b0;
    end else begin
      om_ready <= !chance(busy_pct);
    end
  end

`ifndef LGZ_NETLIST
  // Count the linear copy's groups that cross its end, and the drops and
  // resets that meet the copy being built or read
  int wraps_part = 0;
  int wraps_whole = 0;
  int drops_building = 0;
  int drops_reading = 0;
  int resets_reading = 0;

  always @(posedge clk) begin
    if (rst_n && rm_out_drop) begin
      if (u_dut.u_pack.building) drops_building++;
      if (u_dut.u_line.running) drops_reading++;
    end
  end

  // Sample the reader at the clock, because the reset clears it at once
  logic reading_seen = 1'b0;

  always @(posedge clk) reading_seen <= rst_n && (u_dut.u_line.running === 1'b1);

  always @(negedge rst_n) begin
    if (reading_seen) resets_reading++;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_line.lin_issue && u_dut.u_line.wrap) begin
      if (u_dut.u_line.head_all) wraps_whole++;
      else if (u_dut.u_line.head_take != 0) wraps_part++;
    end
  end

  // Check the run time of each job against its group bound, without backpressure
  always @(posedge clk) begin
    if (rst_n && u_dut.run_start) run_start_cycle <= cycle;
    if (rst_n && u_dut.done && (group_bound.size() > 0)) begin
      automatic int bound = group_bound.pop_front();
      automatic int seen = int'(cycle - run_start_cycle);
      automatic int id = bound_job.pop_front();
      if (check_bound)
        $display(
            "job %0d K=%0d E=%0d Ncb=%0d: %0d cycles from output start to the last word, bound %0d, E/64 %0d",
            id,
            job_of[id].k,
            job_of[id].e,
            job_of[id].ncb,
            seen,
            bound,
            (job_of[id].e + 63) / 64
        );
      if (check_bound && (seen > bound)) begin
        $error("job ran %0d cycles from start to its last word, bound %0d", seen, bound);
        errors++;
      end
      if (check_bound && (bound - seen < worst_slack)) worst_slack = bound - seen;
    end
  end
`endif

  // Check every output word against the expected stream
  always @(posedge clk) begin
    if (rst_n && rm_out_drop) begin
      int victim;
      if (exp_job.size() == 0) begin
        $error("output drop with no job expected");
        errors++;
      end else begin
        victim = exp_job[0];
        while ((exp_job.size() > 0) && (exp_job[0] == victim)) begin
          void'(exp_word.pop_front());
          void'(exp_last.pop_front());
          void'(exp_job.pop_front());
        end
        jobs_dropped_out++;
      end
    end
    if (rst_n && om_valid && om_ready) begin
      if (exp_word.size() == 0) begin
        $error("unexpected output word %h", om_data);
        errors++;
      end else begin
        if (!first_word_cycle.exists(exp_job[0])) first_word_cycle[exp_job[0]] = cycle;
        if ((om_data !== exp_word[0]) || (om_last !== exp_last[0])) begin
          errors++;
          if (errors < 20)
            $error(
                "job %0d word %0d: seen %h last %0b, expected %h last %0b",
                exp_job[0],
                words_checked,
                om_data,
                om_last,
                exp_word[0],
                exp_last[0]
            );
        end
        words_checked++;
        if (exp_last[0]) begin
          automatic job_t done_job = job_of[exp_job[0]];
          jobs_checked++;
          last_word_cycle[exp_job[0]] = cycle;
          $display(
              "job %0d K=%0d F=%0d E=%0d k0=%0d Ncb=%0d: first word %0d cycles after the tail, last word %0d cycles later",
              done_job.id, done_job.k, done_job.f, done_job.e, done_job.k0, done_job.ncb,
              first_word_cycle[exp_job[0]] - tail_cycle[exp_job[0]],
              cycle - first_word_cycle[exp_job[0]]);
        end else if (chance(out_drop_pct)) begin
          drop_next <= 1'b1;
        end
        void'(exp_word.pop_front());
        void'(exp_last.pop_front());
        void'(exp_job.pop_front());
      end
    end
  end

  // Wait until every expected word has left
  task automatic drain(int limit);
    longint start = cycle;
    while ((exp_word.size() != 0) || om_valid) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        $error("output stalled with %0d words expected", exp_word.size());
        errors++;
        return;
      end
    end
    repeat (20) @(negedge clk);
    if (om_valid) begin
      $error("output word after the last expected one");
      errors++;
    end
  endtask

  // Load the jobs one after another, the first one in the current cycle when asked
  task automatic run_jobs(job_t jobs[$], bit at_once = 1'b0);
    foreach (jobs[n]) begin
      prepare(jobs[n]);
      load_job(jobs[n], at_once && (n == 0));
    end
    drain(400000);
  endtask

  task automatic reset_pulse(int length);
    @(negedge clk);
    rst_n = 1'b0;
    rm_job_valid = 1'b0;
    cw_valid = 1'b0;
    cw_tail_valid = 1'b0;
    rm_load_drop = 1'b0;
    drop_next <= 1'b0;
    exp_word.delete();
    exp_last.delete();
    exp_job.delete();
    group_bound.delete();
    bound_job.delete();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    job_t jobs[$];
    job_t j;
    automatic int id = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "k40";
    if (!$value$plusargs("busy=%d", busy_pct)) busy_pct = 0;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    $display("enc_rm: test %s, output busy %0d%%, input gaps %0d%%", test_name, busy_pct, gap_pct);
`ifndef LGZ_NETLIST
    check_bound = (busy_pct == 0) && (test_name != "drops") && (test_name != "reset");
`endif
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "k40": begin
        for (int n = 0; n < 16; n++) begin
          automatic int f = $urandom_range(39);
          jobs.push_back(make_job(id++, 40, f, $urandom_range(600, 1), -1, -1));
        end
        jobs.push_back(make_job(id++, 40, 0, 132, 192, 0));
        jobs.push_back(make_job(id++, 40, 39, 54, 192, 191));
        run_jobs(jobs);
      end
      "k6144": begin
        jobs.push_back(make_job(id++, 6144, 0, 18444, 18528, 0));
        jobs.push_back(make_job(id++, 6144, 63, 18444, 18528, 0));
        jobs.push_back(make_job(id++, 6144, 24, 20000, -1, -1));
        jobs.push_back(make_job(id++, 6144, 8, 9000, 18528, 6176 * 2 + 1));
        jobs.push_back(make_job(id++, 6144, 0, 40000, 12000, 11999));
        run_jobs(jobs);
      end
      "filler": begin
        for (int n = 0; n < 12; n++) begin
          automatic int k = random_k(187);
          automatic int f = (k > 63) ? 63 - $urandom_range(3) : k - 1;
          jobs.push_back(make_job(id++, k, f, $urandom_range(4 * k, 1), -1, -1));
        end
        run_jobs(jobs);
      end
      "short_e": begin
        for (int n = 0; n < 12; n++) begin
          automatic int k = random_k(187);
          jobs.push_back(
              make_job(
              id++, k, $urandom_range((k > 63) ? 63 : k - 1), $urandom_range(k - 1, 1), -1, -1));
        end
        jobs.push_back(make_job(id++, 6144, 0, 1, -1, -1));
        jobs.push_back(make_job(id++, 6144, 0, 64, 18528, 0));
        jobs.push_back(make_job(id++, 6144, 0, 65, 18528, 6176));
        run_jobs(jobs);
      end
      "wraps": begin
        jobs.push_back(make_job(id++, 40, 0, 131071, 192, 0));
        jobs.push_back(make_job(id++, 40, 5, 131071, -1, -1));
        jobs.push_back(make_job(id++, 48, 0, 20000, 192, 100));
        jobs.push_back(make_job(id++, 1024, 40, 100000, -1, -1));
        jobs.push_back(make_job(id++, 6144, 63, 131071, 18528, 18527));
        for (int n = 0; n < 6; n++) begin
          automatic int k = random_k(60);
          jobs.push_back(
              make_job(
              id++, k, $urandom_range((k > 63) ? 63 : k - 1), $urandom_range(30000, 3000), -1, -1));
        end
        run_jobs(jobs);
      end
      "small_rate": begin
        jobs.push_back(make_job(id++, 40, 0, 131071, 192, 0));
        jobs.push_back(make_job(id++, 40, 13, 131071, -1, -1));
        jobs.push_back(make_job(id++, 40, 0, 40000, 192, 100));
        jobs.push_back(make_job(id++, 40, 30, 20000, first_real(40, 30) + 40, -1));
        jobs.push_back(make_job(id++, 40, 39, 5000, first_real(40, 39) + 2, -1));
        jobs.push_back(make_job(id++, 1008, 0, 131071, 3072, 0));
        jobs.push_back(make_job(id++, 1008, 31, 131071, 3072, 2049));
        jobs.push_back(make_job(id++, 1008, 7, 100000, 1500, -1));
        jobs.push_back(make_job(id++, 520, 20, 60000, -1, -1));
        jobs.push_back(make_job(id++, 1056, 63, 131071, -1, -1));
        jobs.push_back(make_job(id++, 1984, 0, 131071, 6048, 1));
        jobs.push_back(make_job(id++, 2008, 40, 131071, 6048, 4031));
        jobs.push_back(make_job(id++, 1664, 47, 4491, 4490, 2594));
        jobs.push_back(make_job(id++, 2016, 0, 131071, 6144, 0));
        jobs.push_back(make_job(id++, 6144, 0, 131071, 18528, 0));
        jobs.push_back(make_job(id++, 40, 0, 5000, 17, 3));
        jobs.push_back(make_job(id++, 40, 0, 17, 17, 5));
        jobs.push_back(make_job(id++, 40, 30, 9, first_real(40, 30) + 5, -1));
        jobs.push_back(make_job(id++, 1008, 7, 1495, 1500, 700));
        jobs.push_back(make_job(id++, 1008, 7, 1481, 1500, 700));
        run_jobs(jobs);
`ifndef LGZ_NETLIST
        $display("small_rate: %0d copy groups took part of the head, %0d the whole of a short copy",
                 wraps_part, wraps_whole);
        if ((wraps_part == 0) || (wraps_whole == 0)) begin
          $error("small_rate: a kind of group across the end of the copy was not reached");
          errors++;
        end
`endif
      end
      "ncb_prefix": begin
        for (int n = 0; n < 10; n++) begin
          automatic int k = (n < 3) ? 40 : (n < 6) ? 6144 : random_k(187);
          automatic int f = $urandom_range((k > 63) ? 63 : k - 1);
          automatic int low = first_real(k, f) + 1;
          automatic int ncb = low + $urandom_range(n % 3);
          jobs.push_back(make_job(id++, k, f, $urandom_range(3000, 1), ncb, -1));
        end
        jobs.push_back(make_job(id++, 40, 39, 2000, first_real(40, 39) + 1, 0));
        run_jobs(jobs);
      end
      "kscan": begin
        for (int index = 0; index < 188; index++) begin
          automatic int k = lgz_model_k_size(index);
          jobs.push_back(
              make_job(
              id++, k, index % 64 < k ? index % 64 : 0, $urandom_range(3 * k + 12, 1), -1, -1));
        end
        run_jobs(jobs);
      end
      "random": begin
        for (int n = 0; n < 40; n++) begin
          automatic int k = random_k(187);
          automatic int f = $urandom_range((k > 63) ? 63 : k - 1);
          jobs.push_back(make_job(id++, k, f, $urandom_range(3 * k + 100, 1), -1, -1));
        end
        run_jobs(jobs);
      end
      "drops": begin
        out_drop_pct = 3;
        out_drop_any_pct = 1;
        for (int n = 0; n < 30; n++) begin
          automatic int k = random_k(187);
          automatic int f = $urandom_range((k > 63) ? 63 : k - 1);
          j = make_job(id++, k, f, $urandom_range(3 * k + 100, 1), -1, -1);
          if (chance(25)) j.drop_at = chance(20) ? k / 8 : $urandom_range(k / 8 - 1);
          jobs.push_back(j);
        end
        run_jobs(jobs);
        out_drop_pct = 0;
        out_drop_any_pct = 0;
        if ((jobs_dropped_load == 0) || (jobs_dropped_out == 0)) begin
          $error("drops: %0d load drops and %0d output drops, expected both", jobs_dropped_load,
                 jobs_dropped_out);
          errors++;
        end
        jobs.delete();
        jobs.push_back(make_job(id++, 40, 0, 100, -1, -1));
        run_jobs(jobs);
        out_drop_pct = 3;
        out_drop_any_pct = 1;
        jobs.delete();
        for (int n = 0; n < 24; n++) begin
          automatic int k = random_k(120);
          automatic int f = $urandom_range((k > 63) ? 63 : k - 1);
          automatic int ncb = $urandom_range(96 * rows_of(k), first_real(k, f) + 1);
          jobs.push_back(make_job(id++, k, f, $urandom_range(8000, ncb + 1), ncb, -1));
        end
        run_jobs(jobs);
        out_drop_pct = 0;
        out_drop_any_pct = 0;
        jobs.delete();
        jobs.push_back(make_job(id++, 40, 0, 5000, 192, 0));
        run_jobs(jobs);
`ifndef LGZ_NETLIST
        $display("drops: %0d output drops while a copy was built, %0d while one was read",
                 drops_building, drops_reading);
        if ((drops_building == 0) || (drops_reading == 0)) begin
          $error("drops: no output drop met a copy being built or read");
          errors++;
        end
`endif
      end
      "reset": begin
        j = make_job(id++, 6144, 0, 18444, 18528, 0);
        jobs.push_back(j);
        jobs.push_back(make_job(id++, 6144, 8, 18000, -1, -1));
        fork
          run_jobs(jobs);
          begin
            repeat (1000) @(negedge clk);
          end
        join_any
        disable fork;
        reset_pulse(3);
        jobs.delete();
        jobs.push_back(make_job(id++, 40, 3, 500, -1, -1));
        jobs.push_back(make_job(id++, 1024, 16, 3000, -1, -1));
        run_jobs(jobs, 1'b1);
        jobs.delete();
        jobs.push_back(make_job(id++, 2048, 0, 6000, -1, -1));
        fork
          run_jobs(jobs);
          begin
            repeat (140) @(negedge clk);
          end
        join_any
        disable fork;
        reset_pulse(1);
        jobs.delete();
        jobs.push_back(make_job(id++, 6144, 0, 18444, 18528, 0));
        run_jobs(jobs, 1'b1);
        jobs.delete();
        jobs.push_back(make_job(id++, 40, 0, 60000, 192, 0));
        fork
          run_jobs(jobs);
          begin
            repeat (300) @(negedge clk);
          end
        join_any
        disable fork;
        reset_pulse(2);
        jobs.delete();
        jobs.push_back(make_job(id++, 40, 7, 20000, -1, -1));
        jobs.push_back(make_job(id++, 1008, 0, 9000, 3072, 5));
        run_jobs(jobs, 1'b1);
`ifndef LGZ_NETLIST
        $display("reset: %0d resets met a copy being read", resets_reading);
        if (resets_reading == 0) begin
          $error("reset: no reset met a copy being read");
          errors++;
        end
`endif
      end
      "budget": begin
        for (int n = 0; n < 6; n++) jobs.push_back(make_job(id++, 6144, 0, 18444, 18528, 0));
        run_jobs(jobs);
        for (int n = 1; n < 6; n++) begin
          automatic longint span = last_word_cycle[n] - first_word_cycle[n] + 1;
          automatic longint period = last_word_cycle[n] - last_word_cycle[n-1];
          $display(
              "budget: job %0d output %0d cycles from first to last word, %0d cycles after the previous job",
              n, span, period);
          if (span > 320) begin
            $error("budget: output of 289 words took %0d cycles, limit 320", span);
            errors++;
          end
          if (period > 900) begin
            $error("budget: job period %0d cycles, limit 900", period);
            errors++;
          end
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    repeat (10) @(negedge clk);
`ifndef LGZ_NETLIST
    errors += u_dut.u_enc_rm_chk.failures + u_dut.u_pack.u_pack_chk.failures +
        u_dut.u_line.u_line_chk.failures;
`endif
    $display("enc_rm: %0d jobs checked, %0d words, %0d dropped while loading, %0d while output",
             jobs_checked, words_checked, jobs_dropped_load, jobs_dropped_out);
    if (check_bound)
      $display("enc_rm: run time bound held with at least %0d cycles to spare", worst_slack);
    if (jobs_checked == 0) begin
      $error("no job was checked");
      errors++;
    end
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED with %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule

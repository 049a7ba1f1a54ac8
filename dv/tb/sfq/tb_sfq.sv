// Scheduler unit testbench

module tb_sfq;
  `include "lgz_params.vh"
  `include "lgz_desc.vh"

  // Buckets per work queue of the scheduler under test
  parameter BUCKET_NUM = 64;
  localparam BUCKET_W = $clog2(BUCKET_NUM);

  localparam WEIGHT_W = 8;
  localparam QUANTUM_W = 24;
  localparam FLOWS = 2048;

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  reg enq_valid = 1'b0;
  reg [WQ_W-1:0] enq_wq = '0;
  reg [HANDLE_W-1:0] enq_handle = '0;
  reg [PASID_W-1:0] enq_pasid = '0;
  reg enq_priv = 1'b0;
  reg [DESC_W-1:0] enq_desc = '0;
  wire deq_dec_valid;
  wire [WQ_W-1:0] deq_dec_wq;
  wire deq_enc_valid;
  wire [WQ_W-1:0] deq_enc_wq;
  wire dec_disp_valid;
  reg dec_disp_ready = 1'b0;
  wire [DESC_W-1:0] dec_disp_desc;
  wire [HANDLE_W-1:0] dec_disp_handle;
  wire [PASID_W-1:0] dec_disp_pasid;
  wire dec_disp_priv;
  wire [WQ_W-1:0] dec_disp_wq;
  wire enc_disp_valid;
  reg enc_disp_ready = 1'b0;
  wire [DESC_W-1:0] enc_disp_desc;
  wire [HANDLE_W-1:0] enc_disp_handle;
  wire [PASID_W-1:0] enc_disp_pasid;
  wire enc_disp_priv;
  wire [WQ_W-1:0] enc_disp_wq;
  reg [WQ_NUM-1:0] cfg_wq_engine = '0;
  reg [WQ_NUM*WEIGHT_W-1:0] cfg_wq_weight = {WQ_NUM{8'd1}};
  reg [WQ_NUM*QUANTUM_W-1:0] cfg_wq_quantum = {WQ_NUM{24'd4096}};
  reg [15:0] cfg_salt_period = 16'd0;
  reg [WQ_NUM-1:0] cfg_wq_pr_enable = '0;
  reg dec_pr_full = 1'b0;
  reg enc_pr_full = 1'b0;

  // Jobs held by the job unit stand-in. Each flow holds at most HOLD_LIMIT
  // decode jobs from their dispatch to their retirement, as the scheduler's
  // specification gives it. Encode jobs have no limit.
  localparam int HOLD_LIMIT = 8;
  localparam int DEC_ENTRIES = 14;
  int tag_bucket[int];
  bit flow_moved[FLOWS];
  int enc_flow_held_peak = 0;
  int flow_dec_held[FLOWS];
  int flow_dec_peak = 0;
  longint flow_first_ret[FLOWS];
  typedef struct {
    int tag;
    int flow;
    int wq;
    int handle;
    bit engine;
    longint ends;
  } held_t;

  held_t held[$];
  bit table_mode = 1'b0;
  int table_entries[2] = '{14, 2};
  bit table_open[2] = '{1'b1, 1'b1};
  int held_count[2];
  int flow_held[FLOWS];
  int flow_held_peak[FLOWS];
  longint end_after[int];
  longint flow_retired_at[FLOWS];
  longint flow_take_at[FLOWS];
  reg hold_ret_valid = 1'b0;
  reg [WQ_W-1:0] hold_ret_wq = '0;
  reg [HANDLE_W-1:0] hold_ret_handle = '0;

  lgz_sfq #(
      .BUCKET_NUM(BUCKET_NUM)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enq_valid      (enq_valid),
      .enq_wq         (enq_wq),
      .enq_handle     (enq_handle),
      .enq_pasid      (enq_pasid),
      .enq_priv       (enq_priv),
      .enq_desc       (enq_desc),
      .deq_dec_valid  (deq_dec_valid),
      .deq_dec_wq     (deq_dec_wq),
      .deq_enc_valid  (deq_enc_valid),
      .deq_enc_wq     (deq_enc_wq),
      .dec_disp_valid (dec_disp_valid),
      .dec_disp_ready (dec_disp_ready),
      .dec_disp_desc  (dec_disp_desc),
      .dec_disp_handle(dec_disp_handle),
      .dec_disp_pasid (dec_disp_pasid),
      .dec_disp_priv  (dec_disp_priv),
      .dec_disp_wq    (dec_disp_wq),
      .enc_disp_valid (enc_disp_valid),
      .enc_disp_ready (enc_disp_ready),
      .enc_disp_desc  (enc_disp_desc),
      .enc_disp_handle(enc_disp_handle),
      .enc_disp_pasid (enc_disp_pasid),
      .enc_disp_priv  (enc_disp_priv),
      .enc_disp_wq    (enc_disp_wq),
      .hold_ret_valid (hold_ret_valid),
      .hold_ret_wq    (hold_ret_wq),
      .hold_ret_handle(hold_ret_handle),
      .cfg_wq_engine  (cfg_wq_engine),
      .cfg_wq_weight  (cfg_wq_weight),
      .cfg_wq_quantum (cfg_wq_quantum),
      .cfg_salt_period(cfg_salt_period),
      .cfg_wq_pr_enable(cfg_wq_pr_enable),
      .dec_pr_full    (dec_pr_full),
      .enc_pr_full    (enc_pr_full)
  );

  // Reference functions

  // Return the n-th LTE code block size, n = 0 .. 187
  function automatic int lte_k(int n);
    if (n < 60) return 40 + 8 * n;
    if (n < 92) return 512 + 16 * (n - 59);
    if (n < 124) return 1024 + 32 * (n - 91);
    return 2048 + 64 * (n - 123);
  endfunction

  // Encoder cost from the raw fields K, F, E and Ncb: the RSC pass, one cycle
  // per output word, and for fewer than 64 matrix rows the rate matcher's walk,
  // with a linear copy when E exceeds n. The scheduler's cost is 16 bits wide.
  function automatic int encoder_cost(bit [DESC_W-1:0] desc);
    int k, f, e, ncb, rows, dummies, nulls, used, n, groups, cycles, shift;
    k = desc[DESC_K_LSB+:13];
    f = desc[DESC_F_LSB+:6];
    e = desc[DESC_E_LSB+:17];
    ncb = desc[DESC_NCB_LSB+:15];
    rows = k / 32 + 1;
    dummies = (28 - k % 32 + 32) % 32;
    nulls = dummies + f;
    used = ncb <= 32 * rows ? nulls : 2 * nulls + dummies;
    n = ncb > used ? ncb - used : 1;
    groups = (e + 63) / 64;
    cycles = (k + 4 + 7) / 8;
    shift = n >= 64 ? 0 : n >= 16 ? 1 : n >= 8 ? 2 : n >= 4 ? 3 : n >= 2 ? 4 : 5;
    if (rows >= 64) cycles += groups;
    else if (e <= n) cycles += groups + 64;
    else cycles += (groups << shift) + ncb / 64 + 64;
    cycles += JOB_GAP;
    return cycles < 65535 ? cycles : 65535;
  endfunction

  // Decoder and encoder cost as written in the cost functions, from the
  // raw fields: P by K's divisibility, B, W/2 and Ab/2 rounded down
  function automatic int model_cost(bit [DESC_W-1:0] desc, bit encoder);
    int k, h, w, e, lanes, sub, lat, acq;
    k = desc[DESC_K_LSB+:13];
    h = desc[DESC_HI_LSB+:5];
    w = desc[DESC_WIN_LSB+:7];
    e = desc[DESC_E_LSB+:17];
    if (encoder) return encoder_cost(desc);
    lanes = 4;
    if ((k % 32) == 0) lanes = 16;
    else if ((k % 16) == 0) lanes = 8;
    sub = k / lanes;
    lat = w / 2 + ACQ_LEN + PIPE;
    acq = (w / 4 < sub / 2) ? w / 4 : sub / 2;
    if (desc[DESC_OVERLAP]) return h * (sub / 2 + acq) + lat + JOB_GAP;
    return acq + h * (sub / 2 + lat) + JOB_GAP;
  endfunction

  // Bucket hash and salt LFSR as defined for the scheduler, the bucket being
  // the top bits of the product
  function automatic int model_bucket(int pasid, int salt);
    longint mixed, rotated, product;
    int amount;
    mixed   = (pasid ^ (((salt & 15) << 16) | (salt & 'hFFFF))) & 'hFFFFF;
    amount  = salt & 15;
    rotated = ((mixed << amount) | (mixed >> (20 - amount))) & 'hFFFFF;
    product = (rotated * 'h9E377) & 'hFFFFF;
    return product >> (20 - BUCKET_W);
  endfunction

  // Order of the first round after reset for one job in each of the given
  // buckets: the round stands at bucket 0 as if its turn had just ended, so it
  // serves the buckets after it in index order and bucket 0 last
  function automatic void model_first_round(input int buckets[$], output int order[$]);
    order = buckets;
    order.sort() with ((item + BUCKET_NUM - 1) % BUCKET_NUM);
  endfunction

  function automatic int model_salt_step(int salt);
    bit [15:0] value;
    value = salt[15:0];
    return {value[14:0], value[15] ^ value[13] ^ value[12] ^ value[10]};
  endfunction

  // Scoreboard

  typedef struct {
    bit [DESC_W-1:0] desc;
    int pasid;
    bit priv;
    int cost;
  } job_t;

  job_t jobs[int];
  int flow_queue[int][$];
  int tag_next = 1;
  int enq_total = 0;
  int disp_total = 0;
  int deq_total = 0;
  int queued[WQ_NUM];
  int flow_queued[FLOWS];
  longint flow_time[FLOWS];
  int flow_jobs[FLOWS];
  longint wq_time[WQ_NUM];
  int wq_disp[WQ_NUM];
  int errors = 0;
  int cycle = 0;
  int watchdog_limit = 2000000;
  int cost_checked = 0;
  int wq_rotations[WQ_NUM];
  int wq_salt[WQ_NUM];
  int wq_since_rotate[WQ_NUM];
  int flow_bucket[FLOWS];
  int flow_rotation_seen[FLOWS];
  int moved_busy = 0;
  int moved_paused = 0;
  int cost_expected[$];
  bit [DESC_W-1:0] cost_desc[$];
  int dispatch_log[$];

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung test
  always @(posedge clk) begin
    if (cycle > watchdog_limit)
      $fatal(1, "watchdog: %0d cycles, %0d of %0d jobs dispatched", cycle, disp_total, enq_total);
  end

  function automatic int flow_of(int wq, int handle);
    return wq * 256 + handle;
  endfunction

  // Enqueue one job in this cycle
  task automatic enqueue(input int wq, input int handle, input int pasid, input bit priv,
                         input bit [DESC_W-1:0] desc_in);
    bit [DESC_W-1:0] desc;
    int tag, flow, bucket;
    desc = desc_in;
    tag = tag_next++;
    desc[DESC_TAG_LSB+:32] = tag;
    flow = flow_of(wq, handle);
    jobs[tag] = '{
        desc: desc,
        pasid: pasid,
        priv: priv,
        cost: model_cost(desc, cfg_wq_engine[wq])
    };
    flow_queue[flow].push_back(tag);

    // Count moves of a flow that still has queued jobs
    bucket = model_bucket(pasid, wq_salt[wq]);
    if (flow_queued[flow] > 0 && bucket != flow_bucket[flow]) begin
      flow_moved[flow] = 1'b1;
      moved_busy++;
      if (wq_rotations[wq] - flow_rotation_seen[flow] >= 2) moved_paused++;
    end
    flow_bucket[flow] = bucket;
    flow_rotation_seen[flow] = wq_rotations[wq];

    // Expect the hashed bucket at dispatch while the flow has never moved
    // A moved flow's later jobs leave from the bucket of its parked list.
    if (cfg_salt_period == 0 && !flow_moved[flow]) tag_bucket[tag] = bucket;
    flow_queued[flow]++;
    queued[wq]++;
    enq_total++;

    enq_valid = 1'b1;
    enq_wq = wq[WQ_W-1:0];
    enq_handle = handle[HANDLE_W-1:0];
    enq_pasid = pasid[PASID_W-1:0];
    enq_priv = priv;
    enq_desc = desc;
    cost_expected.push_back(jobs[tag].cost);
    cost_desc.push_back(desc);
    @(negedge clk);
    enq_valid = 1'b0;
  endtask

  // Compare the cost computed at enqueue with the model
  int cost_seen_expected;
  bit [DESC_W-1:0] cost_seen_desc;
  wire cost_check_enq = dut.w_enq;
  wire [15:0] cost_check_value = dut.w_cost;

  always @(negedge clk) begin
    if (rst_n && cost_check_enq) begin
      cost_seen_expected = cost_expected.pop_front();
      cost_seen_desc = cost_desc.pop_front();
      if (cost_check_value !== cost_seen_expected[15:0]) begin
        $error("cost mismatch: K=%0d H=%0d W=%0d overlap=%0d: expected %0d, seen %0d",
               cost_seen_desc[DESC_K_LSB+:13], cost_seen_desc[DESC_HI_LSB+:5],
               cost_seen_desc[DESC_WIN_LSB+:7], cost_seen_desc[DESC_OVERLAP], cost_seen_expected,
               cost_check_value);
        errors++;
      end
      cost_checked++;
    end
  end

  // Compare the bucket with the hash of the salt in use, and the salt steps
  int hash_expected[$];
  int hash_checked = 0;
  int salt_seen[WQ_NUM];
  int salt_steps = 0;

  always @(posedge clk) begin
    if (rst_n && enq_valid) hash_expected.push_back(model_bucket(enq_pasid, dut.salt[enq_wq]));
    for (int q = 0; q < WQ_NUM; q++) begin
      if (rst_n && dut.salt[q] != salt_seen[q][15:0]) begin
        if (dut.salt[q] != model_salt_step(salt_seen[q])) begin
          $error("WQ %0d salt went from %04h to %04h, expected %04h", q, salt_seen[q], dut.salt[q],
                 model_salt_step(salt_seen[q]));
          errors++;
        end
        salt_steps++;
      end
      salt_seen[q] = dut.salt[q];
    end
  end

  always @(negedge clk) begin
    if (rst_n && dut.w_enq) begin
      int expected;
      expected = hash_expected.pop_front();
      if (int'(dut.w_bucket) != expected) begin
        $error("bucket mismatch: expected %0d, seen %0d", expected, dut.w_bucket);
        errors++;
      end
      hash_checked++;
    end
  end

  // Build a random decode descriptor
  function automatic bit [DESC_W-1:0] random_desc(int half_iters);
    bit [DESC_W-1:0] desc;
    desc = '0;
    desc[DESC_OPCODE_LSB+:8] = OP_DECODE;
    desc[DESC_K_LSB+:13] = lte_k($urandom_range(0, 187));
    desc[DESC_HI_LSB+:5] = half_iters;
    desc[DESC_WIN_LSB+:7] = 32;
    desc[DESC_E_LSB+:17] = $urandom_range(1, 20000);
    desc[DESC_IN_ADDR_LSB+:64] = {$urandom, $urandom};
    return desc;
  endfunction

  // Vary the window and overlap as well
  function automatic bit [DESC_W-1:0] random_desc_any();
    bit [DESC_W-1:0] desc;
    desc = random_desc($urandom_range(2, 16));
    desc[DESC_WIN_LSB+:7] = 2 * $urandom_range(8, 32);
    desc[DESC_OVERLAP] = $urandom_range(0, 1);
    desc[DESC_F_LSB+:6] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 63) : 0;
    desc[DESC_NCB_LSB+:15] = $urandom_range(0, 1) ? 3 * 32 * (desc[DESC_K_LSB+:13] / 32 + 1) :
        $urandom_range(0, 32767);
    // The cost is taken from the raw fields, so some jobs carry fields
    // that validation would refuse later
    if ($urandom_range(0, 3) == 0) begin
      desc[DESC_K_LSB+:13] = $urandom_range(0, 1) ? $urandom_range(0, 511) :
          $urandom_range(0, 8191);
      desc[DESC_HI_LSB+:5] = $urandom_range(0, 31);
      desc[DESC_WIN_LSB+:7] = $urandom_range(0, 127);
    end
    return desc;
  endfunction

  // Tag of a job that its engine held when its work queue was rebound
  int rebind_tag = -1;

  // Check each dispatch against the head of its flow
  bit engine_check = 1'b1;

  task automatic check_dispatch(input int engine, input bit [DESC_W-1:0] desc, input int handle,
                                input int pasid, input bit priv, input int wq);
    int tag, flow, expected;
    tag  = desc[DESC_TAG_LSB+:32];
    flow = flow_of(wq, handle);
    if (engine_check && cfg_wq_engine[wq] != engine && tag != rebind_tag) begin
      $error("job tag %0d of WQ %0d left on engine %0d", tag, wq, engine);
      errors++;
    end
    if (flow_queue[flow].size() == 0) begin
      $error("dispatch of tag %0d for flow (row %0d, WQ %0d) with nothing queued", tag, handle, wq);
      errors++;
      return;
    end
    expected = flow_queue[flow].pop_front();
    if (tag != expected) begin
      $error("flow (row %0d, WQ %0d) order: expected tag %0d, seen tag %0d", handle, wq, expected,
             tag);
      errors++;
    end
    if (!jobs.exists(tag)) begin
      $error("dispatch of unknown tag %0d", tag);
      errors++;
      return;
    end
    if (jobs[tag].desc !== desc || jobs[tag].pasid != pasid || jobs[tag].priv != priv) begin
      $error(
          "tag %0d contents: expected PASID %0h priv %0d, seen PASID %0h priv %0d (descriptor equal %0d)",
          tag, jobs[tag].pasid, jobs[tag].priv, pasid, priv, jobs[tag].desc === desc);
      errors++;
    end
    dispatch_log.push_back(flow);
    flow_take_at[flow] = cycle;
    flow_time[flow] += jobs[tag].cost;
    flow_jobs[flow]++;
    flow_queued[flow]--;
    wq_time[wq] += jobs[tag].cost;
    wq_disp[wq]++;
    jobs.delete(tag);
    disp_total++;

    // Follow the salt of the work queue
    wq_since_rotate[wq]++;
    if (cfg_salt_period != 0 && wq_since_rotate[wq] >= cfg_salt_period) begin
      wq_since_rotate[wq] = 0;
      wq_salt[wq] = model_salt_step(wq_salt[wq]);
      wq_rotations[wq]++;
    end
  endtask

  // Decoder stand-ins, each busy for its job's cost, when enabled. A build with two
  // decoder pipelines takes a job whenever one of them is free, the lower one first.
  localparam int STANDIN_MAX = 2;
  bit standin_mode = 1'b0;
  int standin_count = 1;
  int ready_percent = 100;
  int busy[STANDIN_MAX];
  longint standin_time[STANDIN_MAX];
  int enc_busy = 0;
  bit engine_hold[2] = '{1'b0, 1'b0};

  always @(posedge clk) begin
    int free;
    if (rst_n && dec_disp_valid && dec_disp_ready) begin
      check_dispatch(0, dec_disp_desc, dec_disp_handle, dec_disp_pasid, dec_disp_priv, dec_disp_wq);
      if (standin_mode) begin
        int chosen;
        chosen = -1;
        for (int p = standin_count - 1; p >= 0; p--) if (busy[p] == 0) chosen = p;
        if (chosen < 0) begin
          $error("dispatch to the decoder while every stand-in is busy");
          errors++;
        end else begin
          busy[chosen] = model_cost(dec_disp_desc, 1'b0) - 1;
          standin_time[chosen] += model_cost(dec_disp_desc, 1'b0);
        end
      end
    end
    if (rst_n && enc_disp_valid && enc_disp_ready) begin
      check_dispatch(1, enc_disp_desc, enc_disp_handle, enc_disp_pasid, enc_disp_priv, enc_disp_wq);
      if (standin_mode) enc_busy = encoder_cost(enc_disp_desc) - 1;
    end
    if (rst_n && deq_dec_valid) begin
      deq_total++;
      queued[deq_dec_wq]--;
    end
    if (rst_n && deq_enc_valid) begin
      deq_total++;
      queued[deq_enc_wq]--;
    end
    if (standin_mode) begin
      free = 0;
      for (int p = 0; p < standin_count; p++) begin
        if (busy[p] > 0) busy[p] = busy[p] - 1;
        if (busy[p] == 0) free++;
      end
      dec_disp_ready <= free != 0;
      if (enc_busy > 0) enc_busy = enc_busy - 1;
      enc_disp_ready <= enc_busy == 0;
    end else if (!table_mode) begin
      dec_disp_ready <= !engine_hold[0] && (held_count[0] < DEC_ENTRIES) &&
          ($urandom_range(1, 100) <= ready_percent);
      enc_disp_ready <= !engine_hold[1] && ($urandom_range(1, 100) <= ready_percent);
    end
  end

  // Never hold one work queue's jobs in both output registers
  always @(posedge clk) begin
    if (rst_n && dec_disp_valid && enc_disp_valid && dec_disp_wq == enc_disp_wq) begin
      $error("WQ %0d has a job in both output registers, tags %0d and %0d", dec_disp_wq,
             dec_disp_desc[DESC_TAG_LSB+:32], enc_disp_desc[DESC_TAG_LSB+:32]);
      errors++;
    end
  end

  // Job unit stand-in
  // Every job that an engine takes is held until it retires. It ends after
  // its stand-in's time, after the time a test gives its tag, or else after
  // 1 to 20 cycles, and retires once it has ended and every older held job of
  // its flow has retired, at most one job per cycle. In table mode each
  // engine takes a job only while it holds fewer than its entries.

  task automatic hold_job(input bit engine, input bit [DESC_W-1:0] desc, input int handle,
                          input int wq);
    held_t job;
    job.tag = desc[DESC_TAG_LSB+:32];
    job.flow = flow_of(wq, handle);
    job.wq = wq;
    job.handle = handle;
    job.engine = engine;
    if (end_after.exists(job.tag)) job.ends = cycle + end_after[job.tag];
    else if (standin_mode) job.ends = cycle + model_cost(desc, engine);
    else job.ends = cycle + $urandom_range(1, 20);
    held.push_back(job);
    held_count[engine]++;
    flow_held[job.flow]++;
    if (flow_held[job.flow] > flow_held_peak[job.flow])
      flow_held_peak[job.flow] = flow_held[job.flow];
    if (engine) begin
      if (flow_held[job.flow] > enc_flow_held_peak) enc_flow_held_peak = flow_held[job.flow];
      return;
    end

    // Count the decode job in its flow
    flow_dec_held[job.flow]++;
    if (flow_dec_held[job.flow] > flow_dec_peak) flow_dec_peak = flow_dec_held[job.flow];
    if (flow_dec_held[job.flow] > HOLD_LIMIT) begin
      $error("flow (row %0d, WQ %0d) holds %0d decode jobs, limit %0d", handle, wq,
             flow_dec_held[job.flow], HOLD_LIMIT);
      errors++;
    end
  endtask

  // Expect the hashed bucket at dispatch while the flow has never moved
  always @(negedge clk) begin
    if (rst_n && dut.w_disp) begin
      int tag;
      tag = dut.store_rdata[DESC_TAG_LSB+:32];
      if (tag_bucket.exists(tag) && int'(dut.w_bucket) != tag_bucket[tag]) begin
        $error("tag %0d left bucket %0d, hashed to bucket %0d", tag, dut.w_bucket, tag_bucket[tag]);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      held_count[0] = 0;
      held_count[1] = 0;
      for (int f = 0; f < FLOWS; f++) begin
        flow_held[f] = 0;
        flow_dec_held[f] = 0;
      end
      hold_ret_valid <= 1'b0;
    end else begin
      bit seen[int];
      int chosen;
      seen.delete();
      chosen = -1;
      for (int i = 0; i < held.size() && chosen < 0; i++) begin
        if (!seen.exists(held[i].flow) && held[i].ends <= cycle) chosen = i;
        seen[held[i].flow] = 1'b1;
      end
      // Give back the flow of a decode job only
      hold_ret_valid <= (chosen >= 0) && !held[chosen].engine;
      if (chosen >= 0) begin
        hold_ret_wq <= held[chosen].wq[WQ_W-1:0];
        hold_ret_handle <= held[chosen].handle[HANDLE_W-1:0];
        held_count[held[chosen].engine]--;
        if (!held[chosen].engine) begin
          flow_dec_held[held[chosen].flow]--;
          if (flow_first_ret[held[chosen].flow] < 0) flow_first_ret[held[chosen].flow] = cycle;
        end
        flow_held[held[chosen].flow]--;
        flow_retired_at[held[chosen].flow] = cycle;
        held.delete(chosen);
      end
      if (dec_disp_valid && dec_disp_ready)
        hold_job(1'b0, dec_disp_desc, dec_disp_handle, dec_disp_wq);
      if (enc_disp_valid && enc_disp_ready)
        hold_job(1'b1, enc_disp_desc, enc_disp_handle, enc_disp_wq);
      if (table_mode) begin
        dec_disp_ready <= table_open[0] && (held_count[0] < table_entries[0]);
        enc_disp_ready <= table_open[1] && (held_count[1] < table_entries[1]);
      end
    end
  end

  // Page request pools of the job unit stand-in
  // Each engine counts its live jobs of pr_enable work queues from the cycle
  // after their dispatch handshake and raises its full flag when the count
  // reaches the pool, one cycle later with pool_lag set. A job leaves the
  // pool after a random time, or never while pool_hold is set.
  int pool_size[2] = '{14, 14};
  int pool_lag = 0;
  bit pool_hold = 1'b0;
  longint pool_release[2][$];
  int pool_peak[2];
  int pr_dispatched[2];
  int pool_checked = 0;
  bit pool_full_early[2];

  always @(posedge clk) begin
    bit full_now[2];
    bit added[2];
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) pool_release[e].delete();
      dec_pr_full <= 1'b0;
      enc_pr_full <= 1'b0;
      pool_full_early[0] <= 1'b0;
      pool_full_early[1] <= 1'b0;
    end else begin
      // Retire the jobs whose time has come
      for (int e = 0; e < 2; e++) begin
        if (!pool_hold) begin
          for (int i = pool_release[e].size() - 1; i >= 0; i--)
          if (pool_release[e][i] <= cycle) pool_release[e].delete(i);
        end
      end

      // Count the jobs taken in this cycle
      added[0] = dec_disp_valid && dec_disp_ready && cfg_wq_pr_enable[dec_disp_wq];
      added[1] = enc_disp_valid && enc_disp_ready && cfg_wq_pr_enable[enc_disp_wq];
      if (added[0]) begin
        pool_release[0].push_back(cycle + $urandom_range(1, 300));
        pr_dispatched[0]++;
      end
      if (added[1]) begin
        pool_release[1].push_back(cycle + $urandom_range(1, 300));
        pr_dispatched[1]++;
      end
      for (int e = 0; e < 2; e++) begin
        if (added[e] && pool_release[e].size() > pool_size[e]) begin
          $error("engine %0d holds %0d jobs of page request work queues, pool %0d", e,
                 pool_release[e].size(), pool_size[e]);
          errors++;
        end
        if (pool_release[e].size() > pool_peak[e]) pool_peak[e] = pool_release[e].size();
        full_now[e] = pool_release[e].size() >= pool_size[e];
      end
      pool_checked++;

      // Raise the full flags, at once or a cycle late
      pool_full_early[0] <= full_now[0];
      pool_full_early[1] <= full_now[1];
      dec_pr_full <= (pool_lag != 0) ? pool_full_early[0] : full_now[0];
      enc_pr_full <= (pool_lag != 0) ? pool_full_early[1] : full_now[1];
    end
  end

  // Helpers

  int used_slots;
  always @(*) used_slots = enq_total - deq_total;

  task automatic do_reset();
    enq_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int q = 0; q < WQ_NUM; q++) begin
      wq_salt[q] = 16'hACE1 ^ q;
      wq_rotations[q] = 0;
      wq_since_rotate[q] = 0;
    end
    for (int f = 0; f < FLOWS; f++) flow_first_ret[f] = -1;
  endtask

  task automatic drain(input int limit);
    int start;
    start = cycle;
    while (disp_total < enq_total && cycle - start < limit) @(negedge clk);
    repeat (5) @(negedge clk);
  endtask

  task automatic final_checks();
    int left;
    left = 0;
    foreach (flow_queue[f]) left += flow_queue[f].size();
    if (left != 0 || disp_total != enq_total) begin
      $error("lost jobs: %0d enqueued, %0d dispatched, %0d still expected", enq_total, disp_total,
             left);
      errors++;
    end
    if (deq_total != disp_total) begin
      $error("deq pulses: %0d, dispatches: %0d", deq_total, disp_total);
      errors++;
    end
    if (cost_checked != enq_total) begin
      $error("cost checked for %0d of %0d jobs", cost_checked, enq_total);
      errors++;
    end
    if (hash_checked != enq_total) begin
      $error("bucket checked for %0d of %0d jobs", hash_checked, enq_total);
      errors++;
    end
    $display("checks: %0d jobs dispatched in flow order, %0d costs, %0d buckets, %0d salt steps",
             enq_total, cost_checked, hash_checked, salt_steps);
    $display("checks: at most %0d decode jobs of one flow held, limit %0d", flow_dec_peak,
             HOLD_LIMIT);
  endtask

  // Random traffic on several flows and work queues
  task automatic random_traffic(input int count, input int wqs, input int handles,
                                input int enq_percent);
    int sent;
    sent = 0;
    while (sent < count) begin
      int wq, handle;
      wq = $urandom_range(0, wqs - 1);
      handle = $urandom_range(0, handles - 1);
      if (used_slots < SLOT_NUM - 1 && $urandom_range(1, 100) <= enq_percent) begin
        enqueue(wq, handle, 'h1000 + handle * 7 + wq, handle[0], random_desc_any());
        sent++;
      end else begin
        @(negedge clk);
      end
      if (sent % 500 == 0 && sent != 0 && enq_valid)
        $display("[%0d] %0d jobs sent, %0d dispatched", cycle, sent, disp_total);
    end
  endtask

  // Tests

  string test_name;

  // One flow, then a few flows, with random engine backpressure
  task automatic test_basic();
    $display("basic: one flow of 20 jobs");
    for (int i = 0; i < 20; i++) enqueue(0, 5, 'h12345, 1'b1, random_desc(4));
    drain(200000);
    $display("basic: 400 jobs on 16 flows of 3 work queues, ready %0d%%", ready_percent);
    random_traffic(400, 3, 6, 40);
    drain(400000);
  endtask

  // Fill the whole store with the engine stopped, drain it, and fill it again
  task automatic test_full();
    for (int round = 0; round < 2; round++) begin
      int disp_start;
      disp_start = disp_total;
      ready_percent = 0;
      $display("full: round %0d, filling %0d slots", round, SLOT_NUM);
      for (int i = 0; i < SLOT_NUM; i++)
      enqueue(i % 4, i % 37, 'h200 + (i % 37), 1'b0, random_desc(2));
      repeat (50) @(negedge clk);
      if (disp_total - disp_start > 1) begin
        $error("full: %0d jobs left with the engine stopped", disp_total - disp_start);
        errors++;
      end
      ready_percent = 100;
      drain(200000);
      $display("full: round %0d drained, %0d dispatched", round, disp_total);
    end
  endtask

  // Keep the store full, enqueueing in the cycle after each freed slot
  task automatic test_refill();
    ready_percent = 30;
    $display("refill: keep the store full for 3000 jobs");
    while (enq_total < 3000) begin
      if (used_slots < SLOT_NUM)
        enqueue($urandom_range(0, 7), $urandom_range(0, 255), $urandom_range(0, 'hFFFFF), 1'b0,
                random_desc(2));
      else @(negedge clk);
    end
    drain(400000);
  endtask

  // Push free slots through the RAM near a full store
  int cover_arrival = 0;
  int cover_ram_full = 0;
  int cover_read_full = 0;
  int cover_arrival_release = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_free.take_arrival) cover_arrival++;
    if (rst_n && dut.u_free.ram_write && used_slots >= SLOT_NUM - 8) cover_ram_full++;
    if (rst_n && dut.u_free.ram_read && used_slots >= SLOT_NUM - 8) cover_read_full++;
    if (rst_n && dut.u_free.push_arrival && dut.u_free.release_valid) cover_arrival_release++;
  end

  task automatic test_churn();
    $display("churn: 6 rounds of fill, partial drain and refill at full speed");
    for (int round = 0; round < 6; round++) begin
      int stop_at;
      ready_percent = 0;
      while (used_slots < SLOT_NUM)
      enqueue($urandom_range(0, 3), $urandom_range(0, 63), $urandom_range(0, 'hFFFFF), 1'b0,
              random_desc(2));
      ready_percent = 100;
      repeat ($urandom_range(100, 2000)) @(negedge clk);
      ready_percent = 50;
      stop_at = cycle + 1000;
      while (cycle < stop_at) begin
        if (used_slots < SLOT_NUM)
          enqueue($urandom_range(0, 3), $urandom_range(0, 63), $urandom_range(0, 'hFFFFF), 1'b0,
                  random_desc(2));
        else @(negedge clk);
      end
      ready_percent = 100;
      stop_at = cycle + 2000;
      while (cycle < stop_at) begin
        if (used_slots < SLOT_NUM && $urandom_range(0, 3) == 0)
          enqueue($urandom_range(0, 3), $urandom_range(0, 63), $urandom_range(0, 'hFFFFF), 1'b0,
                  random_desc(2));
        else @(negedge clk);
      end
      $display("churn: round %0d, %0d jobs", round, enq_total);
    end
    ready_percent = 100;
    drain(400000);
    $display("churn: near a full store, %0d releases to the RAM and %0d reads from it",
             cover_ram_full, cover_read_full);
    $display("churn: %0d slots handed out in the cycle they arrived from the RAM", cover_arrival);
    $display("churn: %0d releases in the cycle of an arrival from the RAM", cover_arrival_release);
    if (cover_ram_full == 0 || cover_read_full == 0) begin
      $error("churn: the RAM part of the free list was not used near a full store");
      errors++;
    end
  endtask

  // Append behind a lone job at every offset from its dispatch
  int cover_bypass = 0;
  int cover_snoop = 0;

  always @(posedge clk) begin
    if (rst_n && dut.disp_grant && dut.next_we && dut.next_waddr == dut.fsm_slot) cover_bypass++;
    if (rst_n && dut.disp_grant && dut.snoop_hit && !(dut.next_we && dut.next_waddr == dut.fsm_slot))
      cover_snoop++;
  end

  task automatic test_sweep();
    ready_percent = 100;
    cfg_wq_quantum[2*24+:24] = 24'd60;
    if (model_bucket('h6160, wq_salt[2]) == model_bucket('h7171, wq_salt[2])) begin
      $error("sweep: the two filler flows share a bucket");
      errors++;
    end
    $display("sweep: a second job of the flow at 0 to 15 cycles after the first, three rounds");
    for (int round = 0; round < 3; round++) begin
      for (int gap = 0; gap < 16; gap++) begin
        // Release slots out of their link order, so a stale link rarely
        // points at the right successor
        repeat ($urandom_range(
            1, 3
        )) begin
          enqueue(2, 30, 'h6160, 1'b0, random_desc(2));
          enqueue(2, 31, 'h7171, 1'b0, random_desc(2));
        end
        drain(20000);
        enqueue(1, 20 + round, 'h5150 + round, 1'b0, random_desc(2));
        repeat (gap) @(negedge clk);
        enqueue(1, 20 + round, 'h5150 + round, 1'b0, random_desc(2));
        if (round > 0) enqueue(1, 20 + round, 'h5150 + round, 1'b0, random_desc(2));
        drain(10000);
      end
    end
    $display(
        "sweep: %0d dispatches took a link written in their own cycle, %0d one written while waiting",
        cover_bypass, cover_snoop);
    if (cover_bypass == 0 || cover_snoop == 0) begin
      $error("sweep: a link race was not reached");
      errors++;
    end
  endtask

  // Backlogged flows with different costs get equal decoder time
  task automatic test_drr();
    int handles[4] = '{3, 9, 17, 40};
    int halves[4] = '{2, 6, 12, 16};
    int buckets[int];
    longint window_time[4];
    longint mean, bound, max_cost;
    int stop_at;
    cfg_wq_quantum[0+:24] = 24'd1500;
    ready_percent = 100;
    standin_mode = 1'b1;
    for (int f = 0; f < 4; f++) begin
      int b;
      b = model_bucket('h3000 + handles[f], wq_salt[0]);
      if (buckets.exists(b))
        $display("drr: rows %0d and %0d share bucket %0d", buckets[b], handles[f], b);
      buckets[b] = handles[f];
    end
    if (buckets.size() != 4) begin
      $error(
          "drr: the chosen PASIDs do not fall in four buckets, the share check needs them apart");
      errors++;
    end
    $display("drr: 4 flows with 2, 6, 12 and 16 half-iterations, quantum 1500");
    stop_at = 300;
    while (disp_total < stop_at) begin
      int f;
      f = $urandom_range(0, 3);
      if (flow_queued[flow_of(0, handles[f])] < 30)
        enqueue(0, handles[f], 'h3000 + handles[f], 1'b0, random_desc(halves[f]));
      else @(negedge clk);
    end
    max_cost = 0;
    mean = 0;
    for (int f = 0; f < 4; f++) begin
      window_time[f] = flow_time[flow_of(0, handles[f])];
      mean += window_time[f];
    end
    mean  = mean / 4;
    bound = 2 * (1500 + 4000);
    for (int f = 0; f < 4; f++) begin
      $display("drr: row %0d: %0d jobs, %0d cycles (mean %0d)", handles[f], flow_jobs[flow_of(
               0, handles[f])], window_time[f], mean);
      if (window_time[f] > mean + bound || window_time[f] + bound < mean) begin
        $error("drr: row %0d got %0d cycles, expected %0d within %0d", handles[f], window_time[f],
               mean, bound);
        errors++;
      end
    end
    drain(2000000);
  endtask

  // Weighted round robin between two work queues of the decoder
  task automatic test_wrr();
    int per_wq[2];
    cfg_wq_weight[0+:8] = 8'd1;
    cfg_wq_weight[8+:8] = 8'd3;
    ready_percent = 100;
    $display("wrr: WQ 0 weight 1, WQ 1 weight 3, both backlogged");
    while (disp_total < 400) begin
      int wq;
      wq = $urandom_range(0, 1);
      if (queued[wq] < 40 && used_slots < 200) enqueue(wq, 7, 'h77, 1'b0, random_desc(2));
      else @(negedge clk);
    end
    per_wq[0] = wq_disp[0];
    per_wq[1] = wq_disp[1];
    $display("wrr: dispatched %0d from WQ 0 and %0d from WQ 1", per_wq[0], per_wq[1]);
    if (per_wq[1] < 3 * per_wq[0] - 4 || per_wq[1] > 3 * per_wq[0] + 4) begin
      $error("wrr: expected a 1:3 split within 4, seen %0d:%0d", per_wq[0], per_wq[1]);
      errors++;
    end
    drain(400000);
  endtask

  // Page request work queues stop at their engine's pool, the others go on
  task automatic test_pr_pool();
    int pr_queued[2];
    int start;
    cfg_wq_engine = 8'b1110_0000;
    cfg_wq_pr_enable = 8'b0010_0011;
    pool_size[0] = 3;
    pool_size[1] = 2;
    ready_percent = 70;
    pool_hold = 1'b1;
    $display("pr_pool: WQ 0 and 1 (decoder) and 5 (encoder) with page requests, pools 3 and 2,");
    $display("pr_pool: no job leaves a pool, 600 jobs on every work queue");
    random_traffic(600, 8, 10, 50);

    // Wait for every job of the other work queues
    start = cycle;
    while (cycle - start < 400000 &&
           (queued[2] + queued[3] + queued[4] + queued[6] + queued[7] != 0 || dec_disp_valid && !cfg_wq_pr_enable[dec_disp_wq] || enc_disp_valid && !cfg_wq_pr_enable[enc_disp_wq]))
    @(negedge clk);
    repeat (200) @(negedge clk);
    pr_queued[0] = queued[0] + queued[1];
    pr_queued[1] = queued[5];
    $display("pr_pool: other work queues drained, %0d and %0d page request jobs dispatched, %0d and %0d queued",
             pr_dispatched[0], pr_dispatched[1], pr_queued[0], pr_queued[1]);
    if (queued[2] + queued[3] + queued[4] + queued[6] + queued[7] != 0) begin
      $error("pr_pool: the other work queues stopped behind the full pools");
      errors++;
    end
    for (int e = 0; e < 2; e++) begin
      if (pr_dispatched[e] != pool_size[e]) begin
        $error("pr_pool: engine %0d dispatched %0d page request jobs with a pool of %0d", e,
               pr_dispatched[e], pool_size[e]);
        errors++;
      end
    end

    // Let the pools drain and take the rest
    $display("pr_pool: jobs now leave the pools after 1 to 300 cycles");
    pool_hold = 1'b0;
    drain(2000000);
    $display("pr_pool: peaks %0d and %0d, %0d and %0d page request jobs, %0d cycles checked",
             pool_peak[0], pool_peak[1], pr_dispatched[0], pr_dispatched[1], pool_checked);
    for (int e = 0; e < 2; e++) begin
      if (pool_peak[e] != pool_size[e]) begin
        $error("pr_pool: engine %0d peaked at %0d, pool %0d", e, pool_peak[e], pool_size[e]);
        errors++;
      end
    end

    // Every queue at once, with the pools filling and draining
    while (pool_release[0].size() + pool_release[1].size() != 0) @(negedge clk);
    $display("pr_pool: 1500 jobs with pools of 1 and 1");
    pool_size[0] = 1;
    pool_size[1] = 1;
    random_traffic(1500, 8, 12, 60);
    drain(2000000);
  endtask

  // Encoder work queues dispatch on their own port
  task automatic test_engines();
    cfg_wq_engine = 8'b1100_0000;
    ready_percent = 60;
    $display("engines: WQ 6 and 7 on the encoder, 600 jobs on all queues");
    random_traffic(600, 8, 10, 50);
    drain(400000);
    if (wq_disp[6] == 0 || wq_disp[0] == 0) begin
      $error("engines: no traffic on one of the engines");
      errors++;
    end
  endtask

  // Rebind a work queue while the engine it leaves holds its oldest job
  task automatic test_rebind();
    int held_tag;
    int start;
    for (int old_engine = 0; old_engine < 2; old_engine++) begin
      $display("rebind: WQ 0 from engine %0d to engine %0d with its oldest job held", old_engine,
               1 - old_engine);
      cfg_wq_engine[0] = old_engine[0];
      engine_hold[old_engine] = 1'b1;
      for (int i = 0; i < 6; i++) enqueue(0, 3, 'h2345, 1'b0, random_desc(4));
      enqueue(1, 4, 'h3456, 1'b1, random_desc(4));

      // Wait for the oldest job in the old engine's output register
      start = cycle;
      while (!(old_engine == 0 ? dec_disp_valid : enc_disp_valid) && cycle - start < 2000)
        @(negedge clk);
      if (!(old_engine == 0 ? dec_disp_valid : enc_disp_valid)) begin
        $error("rebind: engine %0d holds no job after %0d cycles", old_engine, cycle - start);
        errors++;
      end
      held_tag = old_engine == 0 ? dec_disp_desc[DESC_TAG_LSB+:32] :
          enc_disp_desc[DESC_TAG_LSB+:32];
      rebind_tag = held_tag;

      // Let the new engine take jobs while the old one still holds
      cfg_wq_engine[0] = 1'b1 - old_engine[0];
      repeat (300) @(negedge clk);
      $display("[%0d] rebind: tag %0d held, %0d of %0d jobs dispatched", cycle, held_tag,
               disp_total, enq_total);
      engine_hold[old_engine] = 1'b0;
      drain(20000);
      rebind_tag = -1;
    end
  endtask

  // Salt rotation while flows still have queued jobs, and paused flows
  task automatic test_rotate();
    cfg_salt_period = 16'd2;
    ready_percent   = 50;
    $display("rotate: salt period 2, 3000 jobs on 24 flows with pauses");
    while (enq_total < 3000) begin
      int handle;
      handle = $urandom_range(0, 23);
      // Let some rows pause while others run
      if (handle < 8 && ((cycle / 700) % 2) == 1) begin
        @(negedge clk);
        continue;
      end
      if (used_slots < 300 && $urandom_range(1, 100) <= 30)
        enqueue(handle % 2, handle, 'h4000 + 13 * handle, 1'b0, random_desc(2));
      else @(negedge clk);
    end
    drain(800000);
    $display(
        "rotate: %0d jobs hashed away from their flow's queued jobs, %0d of them after two rotations",
        moved_busy, moved_paused);
    if (moved_busy < 50 || moved_paused < 10) begin
      $error("rotate: too few moves of busy flows (%0d) or paused flows (%0d) to test parking",
             moved_busy, moved_paused);
      errors++;
    end
  endtask

  // Start of the deficit round after reset
  task automatic test_round_start();
    int pasid_of[int];
    int buckets[$];
    int expected[$];
    int row_of[int];
    int seen;
    cfg_wq_quantum[0+:24] = 24'd100000;
    ready_percent = 0;

    // Pick PASIDs that hash to bucket 0 and to three other buckets
    for (int pasid = 'h5000; pasid < 'h6000 && pasid_of.size() < 4; pasid++) begin
      int b;
      b = model_bucket(pasid, wq_salt[0]);
      if (!pasid_of.exists(b) && (b == 0 || pasid_of.size() < 3 || pasid_of.exists(0)))
        pasid_of[b] = pasid;
    end
    if (!pasid_of.exists(0) || pasid_of.size() != 4) begin
      $error("round_start: no PASID set with bucket 0 and three others");
      errors++;
      return;
    end
    foreach (pasid_of[b]) buckets.push_back(b);
    model_first_round(buckets, expected);
    $display("round_start: one job in buckets %p, expected order %p", buckets, expected);

    // Enqueue bucket 0 first and the first expected bucket next, back to back
    row_of[0] = 10;
    enqueue(0, row_of[0], pasid_of[0], 1'b0, random_desc(2));
    for (int i = 0; i < expected.size(); i++) begin
      if (expected[i] == 0) continue;
      row_of[expected[i]] = 11 + i;
      enqueue(0, row_of[expected[i]], pasid_of[expected[i]], 1'b0, random_desc(2));
    end
    repeat (20) @(negedge clk);
    dispatch_log.delete();
    ready_percent = 100;
    drain(20000);

    // Compare the dispatch order with the model
    seen = 0;
    foreach (expected[i]) begin
      if (i >= dispatch_log.size() || dispatch_log[i] != flow_of(0, row_of[expected[i]])) begin
        $error("round_start: dispatch %0d should come from bucket %0d (row %0d), seen flow %0d", i,
               expected[i], row_of[expected[i]], i < dispatch_log.size() ? dispatch_log[i] : -1);
        errors++;
      end else seen++;
    end
    $display("round_start: %0d of %0d dispatches in the expected order", seen, expected.size());
  endtask

  // Measure fairness of 8 PASIDs on one WQ, one submitting ten times as often
  task automatic test_fair();
    int pasids[8];
    int quota = 48;
    real sum, sum_sq, jain;
    longint per_pasid[8];
    int target = 4000;
    cfg_salt_period = 16'd64;
    cfg_wq_quantum[0+:24] = 24'd4096;
    standin_mode = 1'b1;
    void'($value$plusargs("standins=%d", standin_count));
    if (standin_count < 1 || standin_count > STANDIN_MAX)
      $fatal(1, "fair: %0d stand-ins", standin_count);
    for (int p = 0; p < 8; p++) pasids[p] = $urandom_range(1, 'hFFFFF);
    $display(
        "fair: 8 PASIDs, PASID 0 (%05h) submits ten times as often, quota %0d each, salt period 64, %0d decoder stand-ins",
        pasids[0], quota, standin_count);
    while (disp_total < target) begin
      int p, pick;
      pick = $urandom_range(0, 16);
      p = (pick < 10) ? 0 : pick - 9;
      if (flow_queued[flow_of(0, p)] < quota) enqueue(0, p, pasids[p], 1'b0, random_desc(11));
      else @(negedge clk);
      if (disp_total % 500 == 0 && enq_valid)
        $display("[%0d] fair: %0d jobs dispatched", cycle, disp_total);
    end
    sum = 0;
    sum_sq = 0;
    for (int p = 0; p < 8; p++) begin
      per_pasid[p] = flow_time[flow_of(0, p)];
      sum += per_pasid[p];
      sum_sq += real'(per_pasid[p]) * real'(per_pasid[p]);
      $display("fair: PASID %05h: %0d jobs, %0d decoder cycles", pasids[p], flow_jobs[flow_of(0, p
               )], per_pasid[p]);
    end
    for (int p = 0; p < standin_count; p++)
      $display("fair: stand-in %0d: %0d decoder cycles", p, standin_time[p]);
    if (standin_count > 1 && (standin_time[0] == 0 || standin_time[1] == 0)) begin
      $error("fair: a decoder stand-in took no job");
      errors++;
    end
    jain = sum * sum / (8.0 * sum_sq);
    $display(
        "fair: Jain's index of decoder time, summed over %0d stand-ins, over %0d jobs: %0.4f (target 0.95)",
        standin_count, disp_total, jain);
    if (jain < 0.95) begin
      $error("fair: Jain's index %0.4f below 0.95", jain);
      errors++;
    end
    standin_mode = 1'b0;
    drain(8000000);
  endtask

  // Encode jobs whose cost passes 16 bits are charged 65,535. A small matrix
  // with a short circular buffer copies its output in single bits, so K=40,
  // Ncb=20 and a long E cost about 32 cycles per 64 output bits.
  task automatic test_enc_saturate();
    int e_values[4] = '{64, 128000, 130000, 131071};
    int saturated = 0;
    int below = 0;
    cfg_wq_engine = 8'b0100_0000;
    cfg_wq_quantum[6*24+:24] = 24'd70000;
    $display("enc_saturate: 4 encode jobs of K=40 Ncb=20 on WQ 6, E from 64 to 131,071");
    foreach (e_values[i]) begin
      bit [DESC_W-1:0] desc;
      int cost;
      desc = '0;
      desc[DESC_OPCODE_LSB+:8] = OP_ENCODE;
      desc[DESC_K_LSB+:13] = 40;
      desc[DESC_E_LSB+:17] = e_values[i];
      desc[DESC_NCB_LSB+:15] = 20;
      cost = model_cost(desc, 1'b1);
      $display("enc_saturate: E=%0d costs %0d in the model", e_values[i], cost);
      if (cost == 65535) saturated++;
      else if (cost > 60000) below++;
      enqueue(6, 3, 'h5A5A5, 1'b0, desc);
    end
    if (saturated == 0 || below == 0) begin
      $error("enc_saturate: %0d saturated and %0d large unsaturated costs, expected both", saturated,
             below);
      errors++;
    end
    drain(400000);
  endtask

  // Measure fairness of encoder time between PASIDs whose small-matrix jobs are
  // copied linearly by the rate matcher and PASIDs with K=6144 jobs, with an
  // encoder stand-in busy for each job's cost
  task automatic test_enc_fair();
    int pasids[8];
    int quota = 48;
    real sum, sum_sq, jain;
    longint per_pasid[8];
    int target = 1000;
    int buckets[int];
    cfg_wq_engine = 8'b0100_0000;
    cfg_wq_quantum[6*24+:24] = 24'd1100;
    cfg_salt_period = 16'd0;
    standin_mode = 1'b1;

    // Keep each PASID in a bucket of its own, so that every flow gets its own turn
    for (int p = 0; p < 8; p++) begin
      do begin
        pasids[p] = $urandom_range(1, 'hFFFFF);
      end while (buckets.exists(model_bucket(pasids[p], wq_salt[6])));
      buckets[model_bucket(pasids[p], wq_salt[6])] = p;
    end
    $display("enc_fair: 4 PASIDs with K=40 E=5000 Ncb=192 copy jobs, 4 with K=6144 jobs, WQ 6");
    while (disp_total < target) begin
      int p;
      bit [DESC_W-1:0] desc;
      p = $urandom_range(0, 7);
      desc = '0;
      desc[DESC_OPCODE_LSB+:8] = OP_ENCODE;
      desc[DESC_K_LSB+:13] = p < 4 ? 40 : 6144;
      desc[DESC_E_LSB+:17] = p < 4 ? 5000 : 18444;
      desc[DESC_NCB_LSB+:15] = p < 4 ? 192 : 18528;
      if (flow_queued[flow_of(6, p)] < quota) enqueue(6, p, pasids[p], 1'b0, desc);
      else @(negedge clk);
    end
    sum = 0;
    sum_sq = 0;
    for (int p = 0; p < 8; p++) begin
      per_pasid[p] = flow_time[flow_of(6, p)];
      sum += per_pasid[p];
      sum_sq += real'(per_pasid[p]) * real'(per_pasid[p]);
      $display("enc_fair: PASID %05h: %0d jobs, %0d encoder cycles", pasids[p],
               flow_jobs[flow_of(6, p)], per_pasid[p]);
    end
    jain = sum * sum / (8.0 * sum_sq);
    $display("enc_fair: Jain's index of encoder time over %0d jobs: %0.4f (target 0.95)",
             disp_total, jain);
    if (jain < 0.95) begin
      $error("enc_fair: Jain's index %0.4f below 0.95", jain);
      errors++;
    end
    standin_mode = 1'b0;
    drain(2000000);
  endtask

  // Build a short decode job: K=40, two half-iterations
  function automatic bit [DESC_W-1:0] short_desc();
    bit [DESC_W-1:0] desc;
    desc = '0;
    desc[DESC_OPCODE_LSB+:8] = OP_DECODE;
    desc[DESC_K_LSB+:13] = 40;
    desc[DESC_HI_LSB+:5] = 2;
    desc[DESC_WIN_LSB+:7] = 32;
    desc[DESC_E_LSB+:17] = 132;
    return desc;
  endfunction

  // Wait until the engine's output register has held a job for some cycles
  task automatic wait_held(input bit engine, input int cycles);
    int still;
    still = 0;
    while (still < cycles) begin
      @(negedge clk);
      if (engine ? (enc_disp_valid && !enc_disp_ready) : (dec_disp_valid && !dec_disp_ready))
        still++;
      else still = 0;
    end
  endtask

  // Bind a work queue to the other engine while its jobs sit in the store,
  // in an engine's output register and in the job unit's table. The order of
  // the takes is the order in which the job unit enters jobs in its table,
  // so every flow must be taken in submission order across both engines.
  task automatic test_rebind_table();
    int first;
    int rebinds = 0;
    bit sending;
    engine_check = 1'b0;
    table_mode = 1'b1;
    table_entries[0] = 3;
    table_entries[1] = 3;
    cfg_wq_engine = '0;

    // Decoder to encoder
    $display("rebind_table: WQ 0 on the decoder, first job held 3000 cycles, 21 jobs, table of 3");
    first = tag_next;
    end_after[first] = 3000;
    for (int i = 0; i < 21; i++) enqueue(0, 3, 'h5A5A5, 1'b0, short_desc());
    wait_held(1'b0, 40);
    $display("[%0d] rebind_table: %0d taken, one in the decoder register, WQ 0 to the encoder", cycle,
             disp_total);
    @(posedge clk);
    #1 cfg_wq_engine[0] = 1'b1;
    @(negedge clk);
    for (int i = 0; i < 3; i++) enqueue(0, 3, 'h5A5A5, 1'b0, short_desc());
    drain(100000);
    $display("[%0d] rebind_table: %0d jobs taken", cycle, disp_total);

    // Encoder to decoder
    $display("rebind_table: WQ 0 on the encoder, first job held for 3000 cycles, 12 jobs");
    first = tag_next;
    end_after[first] = 3000;
    for (int i = 0; i < 12; i++) enqueue(0, 3, 'h5A5A5, 1'b0, short_desc());
    wait_held(1'b1, 40);
    $display("[%0d] rebind_table: %0d taken, one in the encoder register, WQ 0 to the decoder", cycle,
             disp_total);
    @(posedge clk);
    #1 cfg_wq_engine[0] = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 3; i++) enqueue(0, 3, 'h5A5A5, 1'b0, short_desc());
    drain(100000);
    $display("[%0d] rebind_table: %0d jobs taken", cycle, disp_total);

    // Random rebinding of four work queues under random backpressure
    $display("rebind_table: 2000 jobs on 4 work queues, each rebound every 20 to 400 cycles");
    table_mode = 1'b0;
    ready_percent = 30;
    sending = 1'b1;
    fork
      begin
        random_traffic(2000, 4, 6, 40);
        sending = 1'b0;
      end
      begin
        // Change the binding just after a clock edge, so an enqueue's cost
        // and its engine come from the same binding
        while (sending) begin
          repeat ($urandom_range(20, 400)) @(posedge clk);
          #1 cfg_wq_engine[$urandom_range(0, 3)] ^= 1'b1;
          rebinds++;
        end
      end
    join
    $display("rebind_table: %0d rebindings", rebinds);
    drain(400000);
  endtask

  // A long job of one flow with its ended short jobs must not take every
  // entry of the decoder, so another work queue's flow and a flow of another
  // bucket of the same work queue are taken and retire while the long job
  // runs.

  task automatic test_flow_hold();
    int long_tag;
    longint long_taken;
    longint long_ends;
    int b_taken;
    int c_taken;
    int c_pasid;
    longint b_last;
    longint c_last;
    int flow_b;
    int flow_c;
    flow_b = flow_of(1, 2);
    flow_c = flow_of(0, 3);
    table_mode = 1'b1;
    table_entries[0] = 14;
    table_entries[1] = 2;

    // Find a PASID for flow C outside flow A's bucket
    c_pasid = 'hC0C0C;
    while (model_bucket(c_pasid, wq_salt[0]) == model_bucket('hA0A0A, wq_salt[0])) c_pasid++;
    $display("flow_hold: flow A (WQ 0, bucket %0d) K=6144 job held 5000 cycles, then 20 K=40 jobs",
             model_bucket('hA0A0A, wq_salt[0]));
    long_tag = tag_next;
    end_after[long_tag] = 5000;
    begin
      bit [DESC_W-1:0] desc;
      desc = short_desc();
      desc[DESC_K_LSB+:13] = 6144;
      desc[DESC_HI_LSB+:5] = 16;
      desc[DESC_WIN_LSB+:7] = 64;
      enqueue(0, 1, 'hA0A0A, 1'b0, desc);
    end
    while (flow_held[flow_of(0, 1)] == 0) @(negedge clk);
    long_taken = cycle;
    long_ends  = long_taken + 5000;
    for (int i = 0; i < 20; i++) begin
      end_after[tag_next] = 90;
      enqueue(0, 1, 'hA0A0A, 1'b0, short_desc());
    end
    repeat (300) @(negedge clk);
    $display("[%0d] flow_hold: A holds %0d entries", cycle, flow_held[flow_of(0, 1)]);
    $display("[%0d] flow_hold: B (WQ 1) and C (WQ 0, bucket %0d) submit 4 K=40 jobs each", cycle,
             model_bucket(c_pasid, wq_salt[0]));
    if (flow_held[flow_of(0, 1)] != HOLD_LIMIT) begin
      $error("flow_hold: flow A holds %0d decoder entries, expected the limit of %0d",
             flow_held[flow_of(0, 1)], HOLD_LIMIT);
      errors++;
    end
    for (int i = 0; i < 4; i++) begin
      end_after[tag_next] = 90;
      enqueue(1, 2, 'hB0B0B, 1'b0, short_desc());
      end_after[tag_next] = 90;
      enqueue(0, 3, c_pasid, 1'b0, short_desc());
    end
    while ((flow_jobs[flow_b] < 4 || flow_jobs[flow_c] < 4) && cycle < long_ends) @(negedge clk);
    b_taken = flow_jobs[flow_b];
    c_taken = flow_jobs[flow_c];
    while ((flow_held[flow_b] != 0 || flow_held[flow_c] != 0) && cycle < long_ends) @(negedge clk);
    b_last = flow_retired_at[flow_b];
    c_last = flow_retired_at[flow_c];
    $display("[%0d] flow_hold: B had %0d of 4 jobs taken, last retirement at %0d", cycle, b_taken,
             b_last);
    $display("[%0d] flow_hold: C had %0d of 4 jobs taken, last retirement at %0d", cycle, c_taken,
             c_last);
    $display("[%0d] flow_hold: A's long job ends at %0d", cycle, long_ends);
    if (b_taken != 4 || flow_held[flow_b] != 0) begin
      $error("flow_hold: flow B waited for flow A's long job");
      errors++;
    end
    if (c_taken != 4 || flow_held[flow_c] != 0) begin
      $error("flow_hold: flow C waited for flow A's long job");
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);
    $display("flow_hold: flow A peaked at %0d held jobs, limit %0d", flow_held_peak[flow_of(0, 1)],
             HOLD_LIMIT);
    if (flow_held_peak[flow_of(0, 1)] > HOLD_LIMIT) begin
      $error("flow_hold: flow A held %0d jobs, above the limit of %0d",
             flow_held_peak[flow_of(0, 1)], HOLD_LIMIT);
      errors++;
    end
  endtask

  function automatic bit [DESC_W-1:0] short_enc_desc();
    bit [DESC_W-1:0] desc;
    desc = '0;
    desc[DESC_OPCODE_LSB+:8] = OP_ENCODE;
    desc[DESC_K_LSB+:13] = 40;
    desc[DESC_E_LSB+:17] = 132;
    desc[DESC_NCB_LSB+:15] = 132;
    return desc;
  endfunction

  // Encode jobs have no bucket limit: one encoder flow behind its long job
  // fills every encoder entry. A decoder work queue whose bucket is at its
  // limit and that is bound to the encoder passes its other jobs to the
  // encoder at once. The encoder's work queue, bound to the decoder
  // afterwards, finds its bucket's full limit, because encode jobs were
  // never counted.

  task automatic test_enc_hold();
    int long_tag;
    longint long_ends;
    table_mode = 1'b1;
    table_entries[0] = 14;
    table_entries[1] = 14;
    cfg_wq_engine = 8'b0000_0100;

    $display(
        "enc_hold: encoder flow E (WQ 2) job held 3000 cycles, then 20 jobs, 14 encoder entries");
    long_tag = tag_next;
    end_after[long_tag] = 3000;
    enqueue(2, 4, 'hE0E0E, 1'b0, short_enc_desc());
    while (flow_held[flow_of(2, 4)] == 0) @(negedge clk);
    long_ends = cycle + 3000;
    for (int i = 0; i < 20; i++) begin
      end_after[tag_next] = 90;
      enqueue(2, 4, 'hE0E0E, 1'b0, short_enc_desc());
    end
    repeat (400) @(negedge clk);
    $display("[%0d] enc_hold: E holds %0d encoder entries", cycle, flow_held[flow_of(2, 4)]);
    if (flow_held[flow_of(2, 4)] != table_entries[1]) begin
      $error("enc_hold: flow E holds %0d encoder entries, expected all %0d", flow_held[flow_of(2, 4)],
             table_entries[1]);
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);

    $display("enc_hold: decoder flow D (WQ 3) job held 3000 cycles, then 12 jobs");
    $display("enc_hold: WQ 3 goes to the encoder with its bucket at the limit");
    long_tag = tag_next;
    end_after[long_tag] = 3000;
    enqueue(3, 5, 'hD0D0D, 1'b0, short_desc());
    while (flow_held[flow_of(3, 5)] == 0) @(negedge clk);
    long_ends = cycle + 3000;
    for (int i = 0; i < 12; i++) begin
      end_after[tag_next] = 90;
      enqueue(3, 5, 'hD0D0D, 1'b0, short_desc());
    end
    repeat (300) @(negedge clk);
    $display("[%0d] enc_hold: D holds %0d decoder entries", cycle, flow_held[flow_of(3, 5)]);
    if (flow_held[flow_of(3, 5)] != HOLD_LIMIT) begin
      $error("enc_hold: flow D holds %0d decoder entries, expected the limit of %0d",
             flow_held[flow_of(3, 5)], HOLD_LIMIT);
      errors++;
    end
    #1 cfg_wq_engine[3] = 1'b1;
    @(negedge clk);
    while (flow_jobs[flow_of(3, 5)] < 13 && cycle < long_ends) @(negedge clk);
    $display("[%0d] enc_hold: D had %0d of 13 jobs taken, its long job ends at %0d", cycle,
             flow_jobs[flow_of(3, 5)], long_ends);
    if (flow_jobs[flow_of(3, 5)] != 13) begin
      $error("enc_hold: the encoder waited for the decoder's limit on a rebound work queue");
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);

    $display("enc_hold: WQ 2 to the decoder, flow E's decode job held 3000 cycles, then 12 jobs");
    cfg_wq_engine[2] = 1'b0;
    long_tag = tag_next;
    end_after[long_tag] = 3000;
    enqueue(2, 4, 'hE0E0E, 1'b0, short_desc());
    while (flow_held[flow_of(2, 4)] == 0) @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      end_after[tag_next] = 90;
      enqueue(2, 4, 'hE0E0E, 1'b0, short_desc());
    end
    repeat (300) @(negedge clk);
    $display("[%0d] enc_hold: E holds %0d decoder entries", cycle, flow_held[flow_of(2, 4)]);
    if (flow_held[flow_of(2, 4)] != HOLD_LIMIT) begin
      $error("enc_hold: flow E holds %0d decoder entries, expected the limit of %0d",
             flow_held[flow_of(2, 4)], HOLD_LIMIT);
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);
    $display("enc_hold: encoder flows peaked at %0d held jobs", enc_flow_held_peak);
  endtask

  // A bucket that reaches its limit during its turn ends the turn and loses
  // its deficit. With a quantum of ten job costs, flow A's first turn stops
  // at the limit after 8 jobs, and its next turn, once its long job has
  // retired, serves exactly 10 jobs, not the 12 that a kept deficit would
  // give. Flow C in another bucket stays backlogged throughout.

  task automatic test_limit_deficit();
    int cost;
    int c_pasid;
    int flow_a;
    int flow_c;
    int runs[$];
    int run_flow[$];
    flow_a = flow_of(0, 1);
    flow_c = flow_of(0, 3);
    table_mode = 1'b1;
    table_entries[0] = 14;
    table_entries[1] = 2;
    cost = model_cost(short_desc(), 1'b0);
    cfg_wq_quantum[0+:24] = 24'(10 * cost);
    c_pasid = 'hC0C0C;
    while (model_bucket(c_pasid, wq_salt[0]) == model_bucket('hA0A0A, wq_salt[0])) c_pasid++;
    $display("limit_deficit: job cost %0d, quantum %0d, flow A held 500 cycles by its first job",
             cost, 10 * cost);
    end_after[tag_next] = 500;
    for (int i = 0; i < 40; i++) enqueue(0, 1, 'hA0A0A, 1'b0, short_desc());
    repeat (200) @(negedge clk);
    $display("[%0d] limit_deficit: A holds %0d entries, flow C submits 150 jobs", cycle,
             flow_held[flow_a]);
    for (int i = 0; i < 150; i++) enqueue(0, 3, c_pasid, 1'b0, short_desc());
    drain(100000);
    while (held.size() != 0) @(negedge clk);

    // Split the work queue's dispatches into runs of one flow
    foreach (dispatch_log[i]) begin
      if (runs.size() > 0 && run_flow[$] == dispatch_log[i]) runs[$]++;
      else begin
        runs.push_back(1);
        run_flow.push_back(dispatch_log[i]);
      end
    end
    if (runs.size() < 4 || run_flow[0] != flow_a || run_flow[1] != flow_c ||
        run_flow[2] != flow_a) begin
      $error("limit_deficit: expected runs of A, C, A, C, seen %0d runs", runs.size());
      errors++;
    end else begin
      $display("limit_deficit: A's first run %0d jobs, C's run %0d, A's second run %0d jobs",
               runs[0], runs[1], runs[2]);
      if (runs[0] != HOLD_LIMIT) begin
        $error("limit_deficit: A's first turn served %0d jobs, expected the limit of %0d", runs[0],
               HOLD_LIMIT);
        errors++;
      end
      if (runs[2] != 10) begin
        $error("limit_deficit: A's turn after the limit served %0d jobs, expected 10", runs[2]);
        errors++;
      end
    end
  endtask


  // Held jobs follow their flow across salt rotations

  // Build a long decode job: K=6144, 16 half-iterations, W=64
  function automatic bit [DESC_W-1:0] long_desc();
    bit [DESC_W-1:0] desc;
    desc = short_desc();
    desc[DESC_K_LSB+:13] = 6144;
    desc[DESC_HI_LSB+:5] = 16;
    desc[DESC_WIN_LSB+:7] = 64;
    return desc;
  endfunction

  // Step the salt model several times
  function automatic int salt_after(int salt, int steps);
    int value;
    value = salt;
    for (int i = 0; i < steps; i++) value = model_salt_step(value);
    return value;
  endfunction

  // Submit one job of a flow that ends the given cycles after its take
  task automatic enqueue_held(input int wq, input int handle, input int pasid,
                              input bit [DESC_W-1:0] desc, input int hold);
    end_after[tag_next] = hold;
    enqueue(wq, handle, pasid, 1'b0, desc);
  endtask

  // Wait until a flow has had a number of jobs taken, or fail after a bound
  task automatic wait_taken(input int flow, input int count, input int limit, input string name);
    int start;
    start = cycle;
    while (flow_jobs[flow] < count && cycle - start < limit) @(negedge clk);
    if (flow_jobs[flow] < count) begin
      $error("%s: flow %0d had %0d of %0d jobs taken after %0d cycles", name, flow, flow_jobs[flow],
             count, limit);
      errors++;
    end
  endtask

  // Compare the salt model with the salt in use
  task automatic check_salt(input int wq, input int expected, input string name);
    if (wq_salt[wq] != expected || int'(dut.salt[wq]) != expected) begin
      $error("%s: WQ %0d salt %04h, model %04h, expected %04h", name, wq, dut.salt[wq], wq_salt[wq],
             expected);
      errors++;
    end
  endtask

  // Check that a flow on another work queue is served while a long job holds
  task automatic check_other_flow(input int flow_other, input int wq, input int handle,
                                  input int pasid, input longint long_ends, input string name);
    int start;
    $display("[%0d] %s: WQ %0d row %0d submits 4 K=40 jobs", cycle, name, wq, handle);
    start = flow_jobs[flow_other];
    for (int i = 0; i < 4; i++) enqueue_held(wq, handle, pasid, short_desc(), 90);
    while ((flow_jobs[flow_other] < start + 4 || flow_held[flow_other] != 0) && cycle < long_ends)
      @(negedge clk);
    $display("[%0d] %s: the other flow had %0d of 4 jobs taken, last retirement at %0d", cycle, name,
             flow_jobs[flow_other] - start, flow_retired_at[flow_other]);
    if (flow_jobs[flow_other] != start + 4 || flow_held[flow_other] != 0) begin
      $error("%s: the other flow waited for the long job, which ends at %0d", name, long_ends);
      errors++;
    end
  endtask

  // A flow that moves at an enqueue takes its held jobs along: 8 jobs held,
  // then 13 more after the salt has rotated 8 times, which hash elsewhere
  task automatic test_share_move();
    int flow_a, salt0, pasid_a;
    longint long_ends;
    flow_a = flow_of(0, 1);
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    cfg_salt_period = 16'd1;
    salt0 = wq_salt[0];
    pasid_a = 'hA0A0A;
    while (model_bucket(pasid_a, salt0) == model_bucket(pasid_a, salt_after(salt0, 8))) pasid_a++;
    $display("share_move: salt period 1, flow A (PASID %05h) K=6144 job held 5000 cycles, 7 K=40 jobs",
             pasid_a);
    enqueue_held(0, 1, pasid_a, long_desc(), 5000);
    for (int i = 0; i < 7; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    wait_taken(flow_a, 8, 2000, "share_move");
    long_ends = flow_take_at[flow_a] + 5000 - 7;
    repeat (200) @(negedge clk);
    check_salt(0, salt_after(salt0, 8), "share_move");
    $display("[%0d] share_move: A holds %0d, moves from bucket %0d to %0d with 13 K=40 jobs", cycle,
             flow_dec_held[flow_a], model_bucket(pasid_a, salt0), model_bucket(pasid_a, wq_salt[0]));
    for (int i = 0; i < 13; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    repeat (300) @(negedge clk);
    $display("[%0d] share_move: A holds %0d decoder entries", cycle, flow_dec_held[flow_a]);
    if (flow_dec_held[flow_a] != HOLD_LIMIT) begin
      $error("share_move: flow A holds %0d decode jobs, expected the limit of %0d",
             flow_dec_held[flow_a], HOLD_LIMIT);
      errors++;
    end
    check_other_flow(flow_of(1, 2), 1, 2, 'hB0B0B, long_ends, "share_move");
    drain(100000);
    while (held.size() != 0) @(negedge clk);
  endtask

  // A flow whose parked list is spliced takes its held jobs to the target
  // bucket: the long job, then three jobs, of which the first is taken
  // before 17 more arrive, parked behind the other two
  int cover_splice_held = 0;

  always @(negedge clk) begin
    if (rst_n && dut.w_disp && dut.splice && dut.rec_hold != 0) cover_splice_held++;
  end

  task automatic test_share_splice();
    int flow_a, s0, s1, s2, pasid_a;
    longint long_ends;
    flow_a = flow_of(0, 1);
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    cfg_salt_period = 16'd1;
    s0 = wq_salt[0];
    s1 = salt_after(s0, 1);
    s2 = salt_after(s0, 2);
    pasid_a = 'hA0A0A;
    while (model_bucket(pasid_a, s0) == model_bucket(pasid_a, s1) ||
           model_bucket(pasid_a, s1) == model_bucket(pasid_a, s2) ||
           model_bucket(pasid_a, s0) == model_bucket(pasid_a, s2))
      pasid_a++;
    $display("share_splice: flow A (PASID %05h) in buckets %0d, %0d, %0d at the first three salts",
             pasid_a, model_bucket(pasid_a, s0), model_bucket(pasid_a, s1), model_bucket(pasid_a, s2));
    enqueue_held(0, 1, pasid_a, long_desc(), 5000);
    wait_taken(flow_a, 1, 2000, "share_splice");
    long_ends = flow_take_at[flow_a] + 5000;
    for (int i = 0; i < 3; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    wait_taken(flow_a, 2, 2000, "share_splice");
    check_salt(0, s2, "share_splice");
    $display("[%0d] share_splice: two jobs wait in bucket %0d, 17 jobs hash to bucket %0d", cycle,
             model_bucket(pasid_a, s1), model_bucket(pasid_a, s2));
    for (int i = 0; i < 17; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    repeat (300) @(negedge clk);
    $display("[%0d] share_splice: A holds %0d decoder entries, %0d splices moved held jobs", cycle,
             flow_dec_held[flow_a], cover_splice_held);
    if (flow_dec_held[flow_a] != HOLD_LIMIT) begin
      $error("share_splice: flow A holds %0d decode jobs, expected the limit of %0d",
             flow_dec_held[flow_a], HOLD_LIMIT);
      errors++;
    end
    if (cover_splice_held == 0) begin
      $error("share_splice: no splice of a flow with held jobs was reached");
      errors++;
    end
    check_other_flow(flow_of(1, 2), 1, 2, 'hB0B0B, long_ends, "share_splice");
    drain(100000);
    while (held.size() != 0) @(negedge clk);
  endtask

  // A flow that moves into a bucket whose flow holds jobs takes it past the
  // limit, and neither flow's next job is taken until the sum is below it
  task automatic test_share_over();
    int flow_a, flow_c, flow_d, s0, s1, pasid_a, pasid_c, pasid_d, bucket_a, bucket_c;
    longint a_first, c_last;
    flow_a = flow_of(0, 1);
    flow_c = flow_of(0, 3);
    flow_d = flow_of(0, 5);
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    cfg_salt_period = 16'd0;
    s0 = wq_salt[0];
    s1 = salt_after(s0, 1);

    // Keep C in its bucket across the rotation, and move A into it
    pasid_c = 'hC0C0C;
    while (model_bucket(pasid_c, s0) != model_bucket(pasid_c, s1)) pasid_c++;
    bucket_c = model_bucket(pasid_c, s0);
    pasid_a = 'hA0A0A;
    while (model_bucket(pasid_a, s1) != bucket_c || model_bucket(pasid_a, s0) == bucket_c) pasid_a++;
    bucket_a = model_bucket(pasid_a, s0);
    pasid_d = 'hD0D0D;
    while (model_bucket(pasid_d, s0) == bucket_a || model_bucket(pasid_d, s0) == bucket_c) pasid_d++;
    $display("share_over: C holds 3 jobs in bucket %0d for 1500 cycles, A 8 in bucket %0d for 3000",
             bucket_c, bucket_a);
    enqueue_held(0, 3, pasid_c, long_desc(), 1500);
    for (int i = 0; i < 2; i++) enqueue_held(0, 3, pasid_c, short_desc(), 90);
    enqueue_held(0, 1, pasid_a, long_desc(), 3000);
    for (int i = 0; i < 7; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    wait_taken(flow_c, 3, 2000, "share_over");
    wait_taken(flow_a, 8, 2000, "share_over");

    // Rotate the salt once with a job of a third flow
    cfg_salt_period = 16'd1;
    enqueue_held(0, 5, pasid_d, short_desc(), 20);
    wait_taken(flow_d, 1, 2000, "share_over");
    cfg_salt_period = 16'd0;
    check_salt(0, s1, "share_over");
    $display("[%0d] share_over: A (%0d held) and C (%0d held) submit one job each, both to bucket %0d",
             cycle, flow_dec_held[flow_a], flow_dec_held[flow_c], bucket_c);
    enqueue_held(0, 1, pasid_a, short_desc(), 90);
    enqueue_held(0, 3, pasid_c, short_desc(), 90);
    wait_taken(flow_a, 9, 10000, "share_over");
    wait_taken(flow_c, 4, 10000, "share_over");
    a_first = flow_first_ret[flow_a];
    c_last = flow_retired_at[flow_c];
    $display("[%0d] share_over: C's last held job retired at %0d, A's first at %0d", cycle, c_last,
             a_first);
    $display("[%0d] share_over: A's job taken at %0d, C's at %0d", cycle, flow_take_at[flow_a],
             flow_take_at[flow_c]);
    if (a_first < 0 || flow_take_at[flow_a] <= a_first || flow_take_at[flow_c] <= a_first) begin
      $error("share_over: a job of the bucket was taken while it held 8 or more");
      errors++;
    end
    if (!(c_last < a_first)) begin
      $error("share_over: C's held jobs did not retire before A's, so the shared limit was not shown");
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);
  endtask

  // Retirements that arrive during a burst of enqueues are queued and all
  // counted: flow C's 5 jobs retire in the burst, and C's 8 later jobs then
  // take the 6 free entries, while flow A, which moved in the burst, waits
  int ret_count_peak = 0;

  always @(negedge clk) begin
    if (rst_n && int'(dut.ret_count) > ret_count_peak) ret_count_peak = int'(dut.ret_count);
  end

  task automatic test_share_burst();
    int flow_a, flow_c, pasid_a, salt0;
    longint c_take, burst_start, burst_end;
    flow_a = flow_of(0, 1);
    flow_c = flow_of(1, 2);
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    cfg_salt_period = 16'd1;
    cfg_wq_engine = 8'b0000_0100;
    salt0 = wq_salt[0];
    pasid_a = 'hA0A0A;
    while (model_bucket(pasid_a, salt0) == model_bucket(pasid_a, salt_after(salt0, 8))) pasid_a++;
    $display("share_burst: flow A holds 8 decode jobs, flow C (WQ 1) 5 that end 600 cycles after the first");
    enqueue_held(0, 1, pasid_a, long_desc(), 4000);
    for (int i = 0; i < 7; i++) enqueue_held(0, 1, pasid_a, short_desc(), 90);
    enqueue_held(1, 2, 'hC0C0C, short_desc(), 600);
    for (int i = 0; i < 4; i++) enqueue_held(1, 2, 'hC0C0C, short_desc(), 90);
    wait_taken(flow_c, 1, 2000, "share_burst");
    c_take = flow_take_at[flow_c];
    wait_taken(flow_a, 8, 2000, "share_burst");
    wait_taken(flow_c, 5, 2000, "share_burst");
    while (cycle < c_take + 500) @(negedge clk);

    // Fill the read stage with enqueues while C's jobs retire
    $display("[%0d] share_burst: 300 enqueues back to back, C's first job ends at %0d", cycle,
             c_take + 600);
    burst_start = cycle;
    for (int i = 0; i < 300; i++) begin
      if (i == 150) enqueue_held(0, 1, pasid_a, short_desc(), 90);
      else if (i >= 160 && i < 168) enqueue_held(1, 2, 'hC0C0C, short_desc(), 3000);
      else enqueue(2, 4, 'hE0E0E, 1'b0, short_enc_desc());
    end
    burst_end = cycle;
    repeat (400) @(negedge clk);
    $display("[%0d] share_burst: burst ended at %0d, %0d retirements queued at most", cycle,
             burst_end, ret_count_peak);
    $display("[%0d] share_burst: C holds %0d decode jobs, A %0d", cycle, flow_dec_held[flow_c],
             flow_dec_held[flow_a]);
    $display("[%0d] share_burst: C's held jobs retired from %0d to %0d", cycle, flow_first_ret[flow_c],
             flow_retired_at[flow_c]);
    if (flow_first_ret[flow_c] <= burst_start || flow_retired_at[flow_c] >= burst_end) begin
      $error("share_burst: C's jobs did not retire during the burst");
      errors++;
    end
    if (ret_count_peak < 5) begin
      $error("share_burst: only %0d retirements were queued at once, expected C's 5",
             ret_count_peak);
      errors++;
    end
    if (flow_dec_held[flow_c] != DEC_ENTRIES - HOLD_LIMIT || flow_dec_held[flow_a] != HOLD_LIMIT) begin
      $error("share_burst: C holds %0d and A %0d, expected %0d and %0d", flow_dec_held[flow_c],
             flow_dec_held[flow_a], DEC_ENTRIES - HOLD_LIMIT, HOLD_LIMIT);
      errors++;
    end
    drain(100000);
    while (held.size() != 0) @(negedge clk);
  endtask

  // A flow that moves into the only open bucket of a work queue right after
  // the scheduler chose that work queue leaves its search with no bucket.
  // The next job of the bucket and the moved flow's job wait until the
  // moved flow's long job retires.
  int cover_empty_map = 0;
  int cover_closed_dispatch = 0;

  always @(negedge clk) begin
    if (rst_n && dut.state == 4'd1 && !dut.sfq_keep_s1 && dut.map_empty) cover_empty_map++;
    if (rst_n && dut.w_disp && !dut.w_engine && dut.bucket_full[{dut.w_wq, dut.w_bucket}])
      cover_closed_dispatch++;
  end

  task automatic test_share_guard();
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    $display("share_guard: 16 rounds, flow A with 8 held jobs moves into flow C's bucket 0 to 7 cycles after C's job");
    for (int round = 0; round < 16; round++) begin
      int gap, row_a, row_c, salt0, salt8, pasid_a, pasid_c, bucket;
      gap = round % 8;
      row_a = 1 + round;
      row_c = 40 + round;
      salt0 = wq_salt[0];
      salt8 = salt_after(salt0, 8);
      pasid_a = 'hA0000 + round * 4096;
      while (model_bucket(pasid_a, salt0) == model_bucket(pasid_a, salt8)) pasid_a++;
      bucket = model_bucket(pasid_a, salt8);
      pasid_c = 'hC0000 + round * 4096;
      while (model_bucket(pasid_c, salt8) != bucket) pasid_c++;

      cfg_salt_period = 16'd1;
      enqueue_held(0, row_a, pasid_a, long_desc(), 300);
      for (int i = 0; i < 7; i++) enqueue_held(0, row_a, pasid_a, short_desc(), 90);
      wait_taken(flow_of(0, row_a), 8, 2000, "share_guard");
      cfg_salt_period = 16'd0;
      check_salt(0, salt8, "share_guard");
      enqueue_held(0, row_c, pasid_c, short_desc(), 90);
      repeat (gap) @(negedge clk);
      enqueue_held(0, row_a, pasid_a, short_desc(), 90);
      drain(10000);
      while (held.size() != 0) @(negedge clk);
      if (flow_jobs[flow_of(0, row_a)] != 9 || flow_jobs[flow_of(0, row_c)] != 1) begin
        $error("share_guard: round %0d: A had %0d of 9 and C %0d of 1 jobs taken", round,
               flow_jobs[flow_of(0, row_a)], flow_jobs[flow_of(0, row_c)]);
        errors++;
      end
    end
    $display("share_guard: %0d searches found no open bucket, %0d jobs left a bucket at its limit",
             cover_empty_map, cover_closed_dispatch);
    if (cover_empty_map == 0) begin
      $error("share_guard: no search found its work queue without an open bucket");
      errors++;
    end
  endtask

  // Random flows that share few PASIDs and buckets, with long held jobs, a
  // salt period of 1, bursts of enqueues and random rebinding. Every
  // flow must stay within its limit and in submission order, and every job
  // must leave once the held jobs retire.
  int stress_move_held = 0;
  int stress_splice_held = 0;
  int cover_ret_back_to_back = 0;
  int cover_disp_at_limit = 0;
  int cover_map_exit = 0;
  bit stress_prev_ret = 1'b0;

  always @(negedge clk) begin
    if (rst_n && dut.move && dut.rec_hold != 0) stress_move_held++;
    if (rst_n && dut.w_disp && dut.splice && dut.rec_hold != 0) stress_splice_held++;
    // Count a retirement forwarded to or from an update of the same flow
    if (rst_n && dut.fwd_valid && dut.fwd_flow == dut.w_flow && (dut.w_ret || stress_prev_ret) &&
        (dut.w_enq || dut.w_disp || dut.w_ret))
      cover_ret_back_to_back++;
    stress_prev_ret = dut.w_ret;
    if (rst_n && dut.w_disp && !dut.w_engine && dut.bucket_full[{dut.w_wq, dut.w_bucket}])
      cover_disp_at_limit++;
    if (rst_n && dut.state == 4'd1 && !dut.sfq_keep_s1 && dut.map_empty) cover_map_exit++;
  end

  task automatic test_share_stress();
    int rebinds = 0;
    int bursts = 0;
    int long_jobs = 0;
    bit sending;
    engine_check = 1'b0;
    table_mode = 1'b1;
    table_entries[0] = DEC_ENTRIES;
    table_entries[1] = 2;
    cfg_wq_engine = '0;
    cfg_salt_period = 16'd1;
    $display("share_stress: 4000 jobs of 24 flows on 4 work queues, 6 PASIDs, salt period 1");
    sending = 1'b1;
    fork
      begin
        int sent;
        sent = 0;
        while (sent < 4000) begin
          int wq, handle, pasid, run;
          run = ($urandom_range(1, 100) <= 5) ? $urandom_range(10, 60) : 1;
          if (run > 1) bursts++;
          for (int i = 0; i < run && sent < 4000; i++) begin
            wq = $urandom_range(0, 3);
            handle = $urandom_range(0, 5);
            pasid = 'h3A000 + 17 * handle;
            if (used_slots < SLOT_NUM - 2 && (run > 1 || $urandom_range(1, 100) <= 35)) begin
              if ($urandom_range(1, 100) <= 4) begin
                end_after[tag_next] = $urandom_range(800, 3000);
                long_jobs++;
              end else begin
                end_after[tag_next] = $urandom_range(1, 60);
              end
              enqueue(wq, handle, pasid, 1'b0, random_desc_any());
              sent++;
            end else begin
              @(negedge clk);
            end
          end
          if (sent % 1000 == 0 && sent != 0 && enq_valid)
            $display("[%0d] share_stress: %0d jobs sent, %0d taken", cycle, sent, disp_total);
        end
        sending = 1'b0;
      end
      begin
        while (sending) begin
          repeat ($urandom_range(50, 600)) @(posedge clk);
          #1;
          if ($urandom_range(0, 3) == 0) begin
            cfg_wq_engine[$urandom_range(0, 3)] ^= 1'b1;
            rebinds++;
          end
        end
      end
    join
    $display("[%0d] share_stress: %0d bursts, %0d long jobs, %0d rebindings", cycle, bursts, long_jobs,
             rebinds);
    drain(400000);
    while (held.size() != 0) @(negedge clk);
    // Let all 14 decoder entries retire inside a burst of enqueues
    begin
      int flow_a, flow_b, start_a, start_b;
      longint first_take, burst_start;
      flow_a = flow_of(0, 10);
      flow_b = flow_of(1, 11);
      cfg_wq_engine = 8'b0000_0100;
      cfg_salt_period = 16'd0;
      repeat (4) @(negedge clk);
      $display("[%0d] share_stress: flows A and B hold 8 and 6 jobs that end together in a burst",
               cycle);
      for (int i = 0; i < 8; i++) enqueue_held(0, 10, 'hA1A1A, short_desc(), 2000 - 6 * i);
      for (int i = 0; i < 6; i++) enqueue_held(1, 11, 'hB1B1B, short_desc(), 1950 - 6 * i);
      first_take = cycle;
      while (held_count[0] < DEC_ENTRIES && cycle - first_take < 2000) @(negedge clk);
      if (held_count[0] != DEC_ENTRIES) begin
        $error("share_stress: %0d of %0d decoder entries held", held_count[0], DEC_ENTRIES);
        errors++;
      end
      ret_count_peak = 0;
      while (held_count[0] == DEC_ENTRIES && held.size() > 0 &&
             held[0].ends > cycle + 30) @(negedge clk);
      burst_start = cycle;
      for (int i = 0; i < 160; i++) enqueue(2, 4, 'hE0E0E, 1'b0, short_enc_desc());
      $display("[%0d] share_stress: burst from %0d, %0d decoder entries left, %0d retirements queued at most",
               cycle, burst_start, held_count[0], ret_count_peak);
      if (held_count[0] != 0 || ret_count_peak < DEC_ENTRIES) begin
        $error("share_stress: %0d entries still held and %0d retirements queued, expected 0 and %0d",
               held_count[0], ret_count_peak, DEC_ENTRIES);
        errors++;
      end

      // Expect each flow to take its full limit again at once
      start_a = flow_jobs[flow_a];
      start_b = flow_jobs[flow_b];
      for (int i = 0; i < 8; i++) enqueue_held(0, 10, 'hA1A1A, short_desc(), 3000);
      for (int i = 0; i < 6; i++) enqueue_held(1, 11, 'hB1B1B, short_desc(), 3000);
      wait_taken(flow_a, start_a + 8, 1500, "share_stress");
      wait_taken(flow_b, start_b + 6, 1500, "share_stress");
      drain(400000);
      while (held.size() != 0) @(negedge clk);
    end

    $display("share_stress: %0d moves and %0d splices with held jobs, %0d updates of one flow back to back",
             stress_move_held, stress_splice_held, cover_ret_back_to_back);
    $display("share_stress: %0d decode jobs left a bucket at its limit, %0d searches without a bucket",
             cover_disp_at_limit, cover_map_exit);
    $display("share_stress: at most %0d decode jobs of one flow, %0d retirements queued at most",
             flow_dec_peak, ret_count_peak);
    if (stress_move_held == 0 || stress_splice_held == 0 || cover_ret_back_to_back == 0) begin
      $error("share_stress: moves, splices or back-to-back updates with held jobs not reached");
      errors++;
    end
    if (flow_dec_peak < HOLD_LIMIT) begin
      $error("share_stress: no flow reached its limit of %0d", HOLD_LIMIT);
      errors++;
    end
  endtask

  // Reset in mid-traffic, then traffic from the first cycle after reset
  task automatic test_reset();
    ready_percent = 50;
    $display("reset: 200 jobs, reset with jobs queued");
    random_traffic(200, 4, 8, 60);
    rst_n = 1'b0;
    @(negedge clk);
    jobs.delete();
    cost_expected.delete();
    cost_desc.delete();
    hash_expected.delete();
    hash_checked = 0;
    foreach (flow_queue[f]) flow_queue[f].delete();
    for (int f = 0; f < FLOWS; f++) flow_queued[f] = 0;
    for (int q = 0; q < WQ_NUM; q++) queued[q] = 0;
    enq_total = 0;
    disp_total = 0;
    deq_total = 0;
    cost_checked = 0;
    @(negedge clk);
    rst_n = 1'b1;
    for (int q = 0; q < WQ_NUM; q++) begin
      wq_salt[q] = 16'hACE1 ^ q;
      wq_since_rotate[q] = 0;
    end
    $display("reset: enqueue in the first cycle after reset");
    enqueue(2, 9, 'h999, 1'b1, random_desc(3));
    random_traffic(300, 4, 8, 60);
    drain(400000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("tb_sfq: test %s, %0d buckets per work queue", test_name, BUCKET_NUM);
    do_reset();
    case (test_name)
      "basic": test_basic();
      "full": test_full();
      "refill": test_refill();
      "churn": test_churn();
      "sweep": test_sweep();
      "drr": test_drr();
      "wrr": test_wrr();
      "engines": test_engines();
      "rebind": test_rebind();
      "pr_pool": begin
        void'($value$plusargs("pool_lag=%d", pool_lag));
        test_pr_pool();
      end
      "rotate": test_rotate();
      "fair": begin
        watchdog_limit = 20000000;
        test_fair();
      end
      "enc_fair": begin
        watchdog_limit = 20000000;
        test_enc_fair();
      end
      "reset": test_reset();
      "rebind_table": test_rebind_table();
      "flow_hold": test_flow_hold();
      "enc_hold": test_enc_hold();
      "enc_saturate": test_enc_saturate();
      "limit_deficit": test_limit_deficit();
      "share_move": test_share_move();
      "share_splice": test_share_splice();
      "share_over": test_share_over();
      "share_burst": test_share_burst();
      "share_guard": test_share_guard();
      "share_stress": test_share_stress();
      "round_start": test_round_start();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    final_checks();
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule

// Requirement and test-plan tests

// Reset the block and present one APB write a chosen number of cycles after reset rises
task automatic reset_with_apb_write(int lead, logic [11:0] addr, logic [31:0] data,
                                    logic [3:0] strobe, bit expect_error,
                                    output int unsigned waits);
  bit done;
  done = 0;
  @(negedge clk);
  set_reset(0);
  repeat (8) @(posedge clk);
  @(negedge clk);

  // Post the write in the step that raises reset, so that its setup phase is the first cycle
  if (lead == 0) begin
    fork
      begin
        apb.write(addr, data, expect_error, strobe);
        done = 1;
      end
    join_none
    set_reset(1);
  end else begin
    set_reset(1);
    repeat (lead) @(posedge clk);
    @(negedge clk);
    fork
      begin
        apb.write(addr, data, expect_error, strobe);
        done = 1;
      end
    join_none
  end
  clear_counts();
  wait (done);
  waits = apb.last_waits;
  $display("[%0d] apb_first_cycle: write %h to %h, setup %0d cycles after reset, %0d wait states",
           cycle, data, addr, lead, waits);
  if (waits == 0)
    fail($sformatf("apb_first_cycle: write to %h answered without a wait state", addr));
  if (lead >= 2 && waits != 1)
    fail($sformatf(
         "apb_first_cycle: write to %h after the synchronizer took %0d wait states", addr, waits));
  cover_hit($sformatf("apb_write_after_reset_%0d", lead));
endtask

task automatic test_apb_first_cycle();
  int unsigned waits;
  logic [31:0] data;
  int unsigned polls;
  int unsigned id;
  bring_up();

  // Read-write registers take the value
  reset_with_apb_write(0, REG_SALT_PERIOD, 32'h0000_0005, 4'hF, 0, waits);
  apb.expect_read(REG_SALT_PERIOD, 32'h0000_0005);
  reset_with_apb_write(1, REG_ERR_VECTOR, 32'h8000_0123, 4'hF, 0, waits);
  apb.expect_read(REG_ERR_VECTOR, 32'h8000_0123);
  reset_with_apb_write(2, REG_PTAB_ROW, 32'h0000_0037, 4'hF, 0, waits);
  apb.expect_read(REG_PTAB_ROW, 32'h0000_0037);
  reset_with_apb_write(3, REG_SALT_PERIOD, 32'h0000_0040, 4'hF, 0, waits);
  apb.expect_read(REG_SALT_PERIOD, 32'h0000_0040);

  // Refused writes change nothing
  reset_with_apb_write(0, REG_ID, 32'h0000_0001, 4'hF, 1, waits);
  apb.expect_read(REG_ID, 32'h4C47_5A01);
  reset_with_apb_write(0, REG_ERR_VECTOR, 32'h8000_01F4, 4'h7, 1, waits);
  apb.expect_read(REG_ERR_VECTOR, 32'h0000_0000);
  reset_with_apb_write(0, 12'h044, 32'h0000_0001, 4'hF, 1, waits);

  // A command written in the first cycle runs
  reset_with_apb_write(0, REG_CMD, 32'h0000_0000, 4'hF, 0, waits);
  polls = 0;
  do begin
    apb.read(REG_CMD_STATUS, data);
    polls++;
  end while (!data[1] && polls < 200);
  if (!data[1]) fail("apb_first_cycle: command written in the first cycle never reported done");

  // A work queue enabled in the first cycle takes and runs jobs
  reset_with_apb_write(0, REG_WQ_CFG, 32'h0000_0201, 4'hF, 0, waits);
  apb.expect_read(REG_WQ_CFG, 32'h0000_0201);
  polls = 0;
  do begin
    apb.read(REG_STATUS, data);
    polls++;
  end while (!data[0] && polls < 2000);
  if (!data[0]) fail("apb_first_cycle: STATUS.initialized never set");
  apb.write(REG_WQ_QUANTUM, 32'd200000);
  add_pasid(PASID_A, 8'h03);
  $display("[%0d] apb_first_cycle: jobs on the queue enabled in the first cycle", cycle);
  id = submit(PASID_A, 0, default_code(40), LLR_CODEWORD, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DONE)
    fail($sformatf("apb_first_cycle: write to queue 0 was %s", jobs[id].state.name()));
  void'(submit(PASID_A, 0, default_code(1056, 9), LLR_CODEWORD));

  // The queue left disabled by the reset drops a non-deferrable write
  id = submit(PASID_A, 1, default_code(40), LLR_CODEWORD, 0);
  wait_job(id);
  if (jobs[id].state != JOB_DROPPED)
    fail($sformatf("apb_first_cycle: write to disabled queue 1 was %s", jobs[id].state.name()));
  finish_test();
endtask

// Chain retransmissions on HARQ images whose writes land only at their B responses
task automatic test_harq_write_at_b();
  code_t code;
  int unsigned id;
  int sizes[3] = '{40, 1056, 6144};
  int unsigned pasids[2] = '{PASID_A, PASID_B};
  int rvs[4] = '{0, 2, 3, 1};
  longint unsigned harq_va[2];
  bring_up();
  add_pasid(PASID_A, 8'h03);
  add_pasid(PASID_B, 8'h03);
  memory.write_at_b = 1;
  memory.order_check = 1;
  memory.latency_min = 4;
  memory.latency_max = 30;
  memory.write_latency_min = 400;
  memory.write_latency_max = 1500;
  foreach (sizes[s]) begin

    // Run one chain alone, so that each HARQ read follows writes to its own image, then two
    for (int chains = 1; chains <= 2; chains++) begin
      $display("[%0d] harq_write_at_b: K %0d, rv 0, 2, 3, 1 on %0d images, B after 400 to 1500 cycles",
               cycle, sizes[s], chains);
      for (int n = 0; n < 4; n++) begin
        for (int p = 0; p < chains; p++) begin
          code = default_code(sizes[s], sizes[s] == 1056 ? 11 : 0);
          code.e = sizes[s] == 40 ? 70 : 2 * sizes[s] + 100;
          code.k0 = k0_of(sizes[s], code.ncb, rvs[n]);
          code.harq_in = n != 0;
          code.harq_out = 1;
          code.out_llr = (n + p) % 2;
          code.half_iters = 4;
          id = submit(pasids[p], p, code, LLR_CODEWORD, 1, 0, n == 0 ? 0 : harq_va[p]);
          if (n == 0) harq_va[p] = jobs[id].harq_va;
        end
      end
      wait_all_done();
    end
  end
  $display("[%0d] harq_write_at_b: %0d reads issued within %0d cycles of an overlapping B response",
           cycle, memory.reads_behind_b, memory.behind_window);
  if (memory.reads_behind_b == 0)
    fail("harq_write_at_b: no HARQ read came right behind the B responses of its image");
  else cover_hit("read_behind_b");
  finish_test();
endtask

// Model the bucket hash and salt of the scheduler
function automatic logic [15:0] salt_after(int unsigned wq, int unsigned steps);
  logic [15:0] salt;
  salt = 16'hACE1 ^ wq[15:0];
  repeat (steps) salt = {salt[14:0], salt[15] ^ salt[13] ^ salt[12] ^ salt[10]};
  return salt;
endfunction

function automatic int bucket_of(int unsigned pasid, logic [15:0] salt);
  logic [19:0] mixed;
  logic [19:0] rotated;
  logic [19:0] product;
  int shift;
  mixed = pasid[19:0] ^ {salt[3:0], salt[15:0]};
  shift = salt[3:0];
  rotated = shift == 0 ? mixed : 20'((mixed << shift) | (mixed >> (20 - shift)));
  product = 20'(rotated * 20'h9E377);
  return product[19:14];
endfunction

// Rotate the salt at every dispatch while flows hold queued jobs
task automatic test_salt_rotation();
  int unsigned flows[4] = '{PASID_B, PASID_C, PASID_D, PASID_E};
  int unsigned ways[4] = '{1, 2, 3, 1};
  int unsigned ids[$];
  int unsigned flow_jobs[4][$];
  int salt_steps[int unsigned];
  int rank[int unsigned];
  int unsigned order[$];
  int unsigned events;
  int unsigned unknown;
  logic [31:0] depth_before;
  logic [31:0] depth_after;
  logic [31:0] depth;
  code_t code;
  int unsigned id;
  int waited;
  bring_up();
  add_pasid(PASID_A, 8'h01, 64, 0);
  foreach (flows[f]) add_pasid(flows[f], 8'h01, 64, ways[f]);
  apb.write(REG_SALT_PERIOD, 32'd1);
  apb.expect_read(REG_SALT_PERIOD, 32'd1);

  // Keep the decoder busy so that jobs wait in the store
  $display("[%0d] salt_rotation: 14 long jobs of pasid %h, salt period 1", cycle, PASID_A);
  for (int i = 0; i < 14; i++) begin
    code = default_code(2048);
    code.half_iters = 12;
    ids.push_back(submit(PASID_A, 0, code, LLR_CODEWORD));
  end
  foreach (ids[i]) wait_accepted(ids[i]);
  waited = 0;
  do begin
    apb.read(REG_WQ_DEPTH, depth);
    waited++;
  end while (depth[9:0] == 0 && waited < 2000);
  if (depth[9:0] == 0) fail("salt_rotation: no job waits in the store behind the decoder");

  // Submit one job per flow, then wait for a dispatch, and note the salt of each enqueue
  for (int round = 0; round < 8; round++) begin
    foreach (flows[f]) begin
      code = default_code(k_size($urandom_range(20, 0)));
      code.half_iters = 2 + 2 * $urandom_range(1, 0);
      apb.read(REG_WQ_DEPTH, depth_before);
      id = submit(flows[f], 0, code, LLR_CODEWORD);
      wait_accepted(id);
      repeat (8) @(posedge clk);
      apb.read(REG_WQ_DEPTH, depth_after);
      flow_jobs[f].push_back(id);
      if (depth_after[9:0] == depth_before[9:0] + 1) salt_steps[id] = count_accepted - depth_after[9:0];
      else unknown++;
    end
    waited = 0;
    do begin
      apb.read(REG_WQ_DEPTH, depth);
      waited++;
    end while (depth[9:0] >= depth_after[9:0] && waited < 1000);
  end
  wait_all_done();

  // Rank the jobs in dispatch order
  foreach (jobs[job]) if (jobs[job].state == JOB_DONE && jobs[job].dispatched) order.push_back(job);
  order.sort() with (jobs[item].dispatch_seq);
  foreach (order[i]) rank[order[i]] = i + 1;

  // Count enqueues hashed away from an older job of the flow that was still queued
  foreach (flow_jobs[f]) begin
    for (int n = 0; n < flow_jobs[f].size(); n++) begin
      id = flow_jobs[f][n];
      if (!salt_steps.exists(id)) continue;
      if (salt_steps[id] >= salt_steps_confirmed())
        fail($sformatf("salt_rotation: job %0d enqueued at salt step %0d, beyond the steps that salt_hash_steps confirms",
                       id, salt_steps[id]));
      for (int m = 0; m < n; m++) begin
        int unsigned older;
        older = flow_jobs[f][m];
        if (!salt_steps.exists(older) || rank[older] <= salt_steps[id]) continue;
        if (bucket_of(flows[f], salt_after(0, salt_steps[id])) !=
            bucket_of(flows[f], salt_after(0, salt_steps[older]))) begin
          events++;
          cover_hit("salt_rotation_queued");
          break;
        end
      end
    end
  end
  $display("[%0d] salt_rotation: %0d enqueues hashed away from a queued job of their flow, %0d of %0d enqueues with an unknown salt",
           cycle, events, unknown, 32);
  if (events < 3)
    fail($sformatf("salt_rotation: only %0d enqueues met a rotation with the flow's jobs queued",
                   events));
  finish_test();
endtask

// Check the first round of a work queue against the scheduler's hash
task automatic test_salt_hash_order();
  int unsigned flows[$];
  int flow_bucket[$];
  int unsigned ids[$];
  int unsigned expected[$];
  int unsigned seen[$];
  int unsigned filler[$];
  bit set_used[64];
  bit bucket_used[64];
  int unsigned candidate;
  int bucket;
  int unsigned queued;
  logic [31:0] depth;
  code_t code;
  bit matched;
  bring_up();
  add_pasid(PASID_A, 8'h0E, 64, 0);
  set_used[pasid_set(PASID_A)] = 1;

  // Pick flows in distinct sets: seven buckets above 0, one in bucket 0 and one sharing a bucket
  candidate = 20'h0_0101;
  while (flows.size() < 9) begin
    candidate = (candidate + 20'h0_3391) & 20'hF_FFFF;
    bucket = bucket_of(candidate, salt_after(0, 0));
    if (set_used[pasid_set(candidate)]) continue;
    if (flows.size() < 7 && (bucket == 0 || bucket_used[bucket])) continue;
    if (flows.size() == 7 && bucket != 0) continue;
    if (flows.size() == 8 && (bucket == 0 || !bucket_used[bucket])) continue;
    set_used[pasid_set(candidate)] = 1;
    bucket_used[bucket] = 1;
    flows.push_back(candidate);
    flow_bucket.push_back(bucket);
    add_pasid(candidate, 8'h01, 64, 0);
  end

  apb.write(REG_SALT_PERIOD, 32'd1);

  // Run two rounds: the first with the reset salt, the second after nine salt steps
  matched = 1;
  for (int round = 0; round < 2; round++) begin
    int salt_steps;
    salt_steps = 9 * round;

    // Hold the decoder with jobs of queues 1 to 3. Each of these flows stays below its limit of
    // 8 places, so a job left in their queues shows that the decoder itself is full.
    $display("[%0d] salt_hash_order: round %0d, %0d long jobs on queues 1 to 3 hold the decoder",
             cycle, round, BLOCKERS_MAX);
    filler.delete();
    for (int i = 0; i < BLOCKERS_MAX; i++) begin
      code = default_code(2048);
      code.half_iters = 12;
      filler.push_back(submit(PASID_A, 1 + i % 3, code, LLR_CODEWORD));
    end
    foreach (filler[i]) wait_accepted(filler[i]);

    // Give the engine time to take all it can, so that queue 0 waits from its first job on
    repeat (300) @(posedge clk);
    queued = 0;
    for (int wq = 1; wq <= 3; wq++) begin
      apb.read(REG_WQ_DEPTH + 16 * wq, depth);
      queued += depth[9:0];
    end
    if (queued == 0) fail("salt_hash_order: the decoder took every job of queues 1 to 3");

    // Queue one job per flow on queue 0 while none of them can be dispatched
    ids.delete();
    foreach (flows[f]) begin
      flow_bucket[f] = bucket_of(flows[f], salt_after(0, salt_steps));
      code = default_code(40);
      code.half_iters = 2;
      ids.push_back(submit(flows[f], 0, code, LLR_CODEWORD));
      wait_accepted(ids[f]);
      $display("[%0d] salt_hash_order: pasid %h in bucket %0d of salt %h", cycle, flows[f],
               flow_bucket[f], salt_after(0, salt_steps));
    end
    apb.read(REG_WQ_DEPTH, depth);
    if (depth[9:0] != flows.size())
      fail($sformatf("salt_hash_order: queue 0 holds %0d jobs before the round, expected %0d",
                     depth[9:0], flows.size()));
    wait_all_done();

    // Predict buckets in increasing order from 1, bucket 0 last, each in enqueue order
    expected.delete();
    seen.delete();
    for (int key = 1; key <= 64; key++) begin
      foreach (ids[f]) if ((flow_bucket[f] == 0 ? 64 : flow_bucket[f]) == key) expected.push_back(ids[f]);
    end
    foreach (ids[f]) seen.push_back(ids[f]);
    seen.sort() with (jobs[item].dispatch_seq);
    foreach (expected[i]) begin
      if (seen[i] != expected[i]) begin
        matched = 0;
        fail($sformatf(
             "salt_hash_order: round %0d dispatch %0d was job %0d of pasid %h, the hash gives job %0d of pasid %h",
             round, i, seen[i], jobs[seen[i]].pasid, expected[i], jobs[expected[i]].pasid));
        break;
      end
    end
  end
  if (matched) cover_hit("salt_hash_order");
  finish_test();
endtask

// Read the outstanding count of a table row
task automatic read_outstanding(int unsigned row, output int unsigned count);
  logic [31:0] data;
  apb.write(REG_PTAB_ROW, row);
  apb.write(REG_PTAB_CMD, 32'd2);
  apb.read(REG_PTAB_QUOTA, data);
  count = data[25:16];
endtask

// Send one deferrable write that must be retried and check that it leaves no state
task automatic expect_retry(int unsigned pasid, int unsigned wq, code_t code, int reason,
                            int unsigned row, bit priv = 0);
  int unsigned id;
  logic [1:0] bresp;
  logic buser;
  logic [31:0] retried;
  logic [31:0] accepted;
  logic [31:0] depth;
  logic [31:0] log_count;
  logic [31:0] data;
  int unsigned outstanding_before;
  int unsigned outstanding_after;
  bit logged;
  logged = reason >= 2 && reason <= 5;
  id = submit(pasid, wq, code, LLR_CODEWORD, 1, priv, 0, 0, 0, 0, 0);
  jobs[id].no_record = 1;
  if (row < 256) read_outstanding(row, outstanding_before);
  apb.read(REG_STAT_RETRIED, retried);
  apb.read(REG_STAT_ACCEPTED, accepted);
  apb.read(REG_WQ_DEPTH + 16 * wq, depth);
  apb.read(REG_ERRLOG_COUNT, log_count);

  $display("[%0d] retry: pasid %h wq %0d, reason %0d", cycle, pasid, wq, reason);
  portal.write_raw({1'b0, wq[2:0], 6'($urandom_range(63, 0)), 6'd0}, 8'd0, 3'd6, '1,
                   {1'b1, priv, pasid[19:0]}, pack_words(jobs[id].words), bresp, buser);
  cover_hit($sformatf("retry_reason_%0d", reason));
  if (bresp != 2'b00 || buser != 1'b0)
    fail($sformatf("retry: reason %0d write got resp %0d user %0d, expected retry", reason,
                   bresp, buser));

  // Nothing but the retry count and the log may change
  repeat (4) @(posedge clk);
  apb.expect_read(REG_STAT_RETRIED, retried + 1);
  apb.expect_read(REG_STAT_ACCEPTED, accepted);
  apb.expect_read(REG_WQ_DEPTH + 16 * wq, depth, 32'h3FF);
  if (row < 256) begin
    read_outstanding(row, outstanding_after);
    if (outstanding_after != outstanding_before)
      fail($sformatf("retry: reason %0d changed the outstanding count of row %0d from %0d to %0d",
                     reason, row, outstanding_before, outstanding_after));
  end
  apb.expect_read(REG_ERRLOG_COUNT, log_count[4:0] + logged, 32'h1F);
  if (logged) begin
    apb.read(REG_ERRLOG_COUNT, data);
    for (int i = 1; i < data[4:0]; i++) apb.write(REG_ERRLOG_POP, 0);
    apb.expect_read(REG_ERRLOG_HEAD, {17'd0, wq[2:0], 4'(reason), 8'd1}, 32'h7FFF);
    apb.expect_read(REG_ERRLOG_PASID, pasid, 32'h000F_FFFF);
    apb.write(REG_ERRLOG_POP, 0);
  end
endtask

task automatic test_retry_no_state();
  code_t code;
  code_t long_code;
  int unsigned id;
  int unsigned filler[$];
  int unsigned filler_first[$];
  int unsigned filler_second[$];
  int left_first;
  int left_second;
  logic [31:0] depth_second;
  int unsigned row_c;
  int unsigned row_d;
  int unsigned unknown_pasid;
  logic [31:0] data;
  int unsigned polls;
  bit refused;
  bring_up();
  add_pasid(PASID_A, 8'h7F, 64, 0);
  add_pasid(PASID_B, 8'h01, 64, 1, 1);
  add_pasid(PASID_C, 8'h03, 1, 2);
  add_pasid(PASID_D, 8'h03, 64, 3, 0, 8'h04);
  setup_enc_wq(2);
  apb.write(REG_WQ_CFG + 16 * 4, 32'h0000_0100);
  row_c = pasid_set(PASID_C) * 4 + 2;
  row_d = pasid_set(PASID_D) * 4 + 3;
  unknown_pasid = PASID_E ^ 20'h5_0000;
  code = default_code(40);

  // Table checks
  expect_retry(unknown_pasid, 0, code, 2, 256);
  table_write(pasid_set(PASID_E) * 4 + 1, PASID_E, 1, 0, 0, 8'h02, 8'h01, 8, refused);
  if (refused) fail("retry_no_state: table row of the disabled pasid refused");
  expect_retry(PASID_E, 0, code, 2, pasid_set(PASID_E) * 4 + 1);
  expect_retry(PASID_B, 0, code, 3, pasid_set(PASID_B) * 4 + 1);
  expect_retry(PASID_D, 0, code, 4, row_d);
  expect_retry(PASID_A, 2, code, 4, pasid_set(PASID_A) * 4);
  expect_retry(PASID_A, 7, code, 5, pasid_set(PASID_A) * 4);

  // Queue checks
  expect_retry(PASID_A, 4, code, 6, pasid_set(PASID_A) * 4);
  // Fill the decoder from two buckets, queues 0 and 5, since one bucket holds at most 8 entries
  $display("[%0d] retry_no_state: fill the decoder from queues 0 and 5 so that queue 1 holds a job",
           cycle);
  long_code = default_code(6144);
  long_code.half_iters = 16;
  long_code.window = 64;
  for (int i = 0; i < BLOCKERS_MAX; i++) begin
    id = submit(PASID_A, i % 2 == 0 ? 0 : 5, long_code, LLR_CODEWORD);
    filler.push_back(id);
    if (i % 2 == 0) filler_first.push_back(id);
    else filler_second.push_back(id);
  end
  foreach (filler[i]) wait_accepted(filler[i]);

  // Let the engine take all it can, so that the next job of queue 1 stays queued
  repeat (300) @(posedge clk);
  count_left(filler_first, 0, left_first);
  count_left(filler_second, 5, left_second);
  $display("[%0d] retry_no_state: %0d and %0d jobs of queues 0 and 5 out of their queues", cycle,
           left_first, left_second);
  if (left_first > BUCKET_HOLD_MAX || left_second > BUCKET_HOLD_MAX)
    fail($sformatf("retry_no_state: %0d and %0d jobs of queues 0 and 5 left their queues, a bucket holds at most %0d",
                   left_first, left_second, BUCKET_HOLD_MAX));
  apb.read(REG_WQ_DEPTH, data);
  apb.read(REG_WQ_DEPTH + 16 * 5, depth_second);
  if (data[9:0] + depth_second[9:0] == 0)
    fail("retry_no_state: the decoder took every job of queues 0 and 5");
  apb.write(REG_WQ_LIMIT + 16 * 1, 32'd1);
  id = submit(PASID_A, 1, default_code(48), LLR_CODEWORD);
  wait_accepted(id);
  polls = 0;
  do begin
    apb.read(REG_WQ_DEPTH + 16 * 1, data);
    polls++;
  end while (data[9:0] != 1 && polls < 50);
  if (data[9:0] == 1) expect_retry(PASID_A, 1, code, 7, pasid_set(PASID_A) * 4);
  else fail("retry_no_state: queue 1 never held its job");

  // Quota of one, with one job outstanding
  id = submit(PASID_C, 0, default_code(40), LLR_CODEWORD);
  wait_accepted(id);
  if (jobs[id].state == JOB_ACCEPTED) expect_retry(PASID_C, 0, code, 9, row_c);
  else fail("retry_no_state: the quota job of pasid C finished before the check");

  // Drain of a row and of a queue
  table_write(row_d, PASID_D, 1, 1, 0, 8'h06, 8'h03, 64, refused);
  if (refused) fail("retry_no_state: opcode change of pasid D refused");
  apb.write(REG_CMD, {16'd0, row_d[7:0], 5'd0, 1'b0, 2'd2});
  wait_command();
  code = default_code(40);
  expect_retry(PASID_D, 0, code, 10, row_d);
  apb.write(REG_CMD, {16'd0, row_d[7:0], 5'd0, 1'b0, 2'd3});
  wait_command();
  apb.write(REG_CMD, {16'd0, 8'd3, 5'd0, 1'b1, 2'd2});
  wait_command();
  expect_retry(PASID_A, 3, code, 10, pasid_set(PASID_A) * 4);
  apb.write(REG_CMD, {16'd0, 8'd3, 5'd0, 1'b1, 2'd3});
  wait_command();

  // Every flow still runs, and each accepted write gets one record
  $display("[%0d] retry_no_state: normal jobs after the retries", cycle);
  void'(submit(PASID_A, 3, default_code(40), LLR_CODEWORD));
  void'(submit(PASID_D, 0, default_code(40), LLR_CODEWORD));
  void'(submit(PASID_B, 0, default_code(40), LLR_CODEWORD, 1, 1));
  void'(submit(PASID_C, 0, default_code(40), LLR_CODEWORD));
  wait_all_done();
  finish_test();
endtask

// Fill the descriptor store, then check a retry for want of a slot
task automatic test_retry_store_full();
  int unsigned ids[$];
  int unsigned row_e;
  logic [31:0] data;
  int unsigned polls;
  int unsigned count;
  code_t code;
  bring_up();
  add_pasid(PASID_A, 8'h01, 64, 0);
  add_pasid(PASID_E, 8'h20, 1023, 1);
  row_e = pasid_set(PASID_E) * 4 + 1;
  portal.issue_percent = 100;
  memory.ready_percent = 100;

  // Long jobs hold the decoder, and short jobs queue behind them until queue 5 holds every slot
  count = 530;
  $display("[%0d] retry_store_full: %0d long and %0d short jobs of pasid %h on queue 5", cycle,
           BLOCKERS_MAX, count, PASID_E);
  for (int i = 0; i < BLOCKERS_MAX; i++) begin
    code = default_code(6144);
    code.half_iters = 16;
    code.window = 64;
    ids.push_back(submit(PASID_E, 5, code, LLR_CODEWORD));
    jobs[ids[$]].allow_aborted = 1;
  end
  for (int i = 0; i < count; i++) begin
    ids.push_back(submit(PASID_E, 5, default_code(40), LLR_CODEWORD));
    jobs[ids[$]].allow_aborted = 1;
  end
  polls = 0;
  do begin
    repeat (20) @(posedge clk);
    apb.read(REG_WQ_DEPTH + 16 * 5, data);
    polls++;
  end while (data[9:0] < 512 && polls < 2000);
  if (data[9:0] < 512) fail($sformatf("retry_store_full: queue 5 holds only %0d jobs", data[9:0]));
  else begin

    // Hold back the retries of pasid E, so that the retry count moves for the checked write alone
    portal.retry_delay_min = 4000;
    portal.retry_delay_max = 4000;
    repeat (100) @(posedge clk);
    expect_retry(PASID_A, 0, default_code(40), 8, pasid_set(PASID_A) * 4);
    portal.retry_delay_min = 1;
    portal.retry_delay_max = 60;
  end

  // Abort the queued jobs, then let the rest run
  $display("[%0d] retry_store_full: abort row %0d", cycle, row_e);
  apb.write(REG_CMD, {16'd0, row_e[7:0], 5'd0, 1'b0, 2'd1});
  wait_command();
  apb.write(REG_CMD, {16'd0, row_e[7:0], 5'd0, 1'b0, 2'd3});
  wait_command();
  void'(submit(PASID_A, 0, default_code(1056), LLR_CODEWORD));
  wait_all_done();
  finish_test();
endtask

// Note the writes to a watched physical range that are outstanding when an invalidation is taken
logic [7:0] held_inv_tag;
bit held_inv_armed;
longint unsigned held_first;
longint unsigned held_last;
int unsigned held_serials[$];

always @(posedge clk) begin
  if (rst_n && held_inv_armed && inv_req_valid && inv_req_ready && inv_req_tag == held_inv_tag) begin
    held_inv_armed = 0;
    held_serials.delete();
    foreach (outstanding[serial]) begin
      if (outstanding[serial].is_write && outstanding[serial].addr >= held_first &&
          outstanding[serial].addr <= held_last)
        held_serials.push_back(serial);
    end
  end
end

// Invalidate a HARQ image while its writes wait for B, and check that the completion waits
task automatic test_invalidate_held_write();
  code_t code;
  int unsigned id;
  int unsigned pasids[4] = '{PASID_A, PASID_B, PASID_C, PASID_D};
  int unsigned rounds_held;
  longint unsigned pa;
  bring_up();
  foreach (pasids[i]) add_pasid(pasids[i], 8'h0F);
  memory.write_at_b = 1;
  memory.order_check = 1;
  memory.write_latency_min = 500;
  memory.write_latency_max = 900;
  for (int round = 0; round < 3; round++) begin

    // Fill the cache with other PASIDs' pages
    for (int i = 1; i < 4; i++) begin
      code = default_code(round == 1 ? 2048 : 6144);
      code.harq_in = 1;
      code.harq_out = 1;
      void'(submit(pasids[i], i, code, LLR_CODEWORD));
    end
    code = default_code(6144);
    code.harq_out = 1;
    code.harq_in = round == 2;
    id = submit(PASID_A, 0, code, LLR_CODEWORD, 1, 0, 0, 0, round == 2);
    void'(va_to_pa(PASID_A, jobs[id].harq_va, pa));
    watch_first = pa & ~64'hFFF;
    void'(va_to_pa(PASID_A, jobs[id].harq_va + jobs[id].harq_len - 1, pa));
    watch_last = pa | 64'hFFF;
    watch_hits = 0;
    watch_job  = id;
    while (watch_hits == 0 && jobs[id].state != JOB_DONE) @(posedge clk);
    watch_job = 0;
    if (watch_hits == 0) begin
      fail($sformatf("invalidate_held_write: job %0d finished without a HARQ write", id));
      continue;
    end

    // Invalidate every page of the image, and see which of its writes were open at the request
    held_first = watch_first;
    held_last = watch_last;
    held_inv_tag = xlate.invalidate(PASID_A, 0, jobs[id].harq_va >> 12,
                                    (jobs[id].harq_va + jobs[id].harq_len - 1) >> 12);
    held_inv_armed = 1;
    xlate.wait_invalidation(held_inv_tag);
    $display("[%0d] invalidate_held_write: round %0d, %0d HARQ writes open at the request", cycle,
             round, held_serials.size());
    foreach (held_serials[i]) begin
      if (outstanding.exists(held_serials[i]))
        fail($sformatf("invalidate_held_write: completion %0d came before the B of write %0d",
                       held_inv_tag, held_serials[i]));
    end
    if (held_serials.size() != 0) begin
      rounds_held++;
      cover_hit("invalidation_waits_for_write");
    end
    wait_all_done();
  end
  if (rounds_held == 0)
    fail("invalidate_held_write: no invalidation met an open HARQ write");
  finish_test();
endtask

// Run encode and decode jobs of one PASID in one stream of submissions
task automatic test_enc_dec_one_pasid();
  code_t code;
  int unsigned count;
  int unsigned encodes;
  int unsigned wq;
  int unsigned id;
  longint unsigned chain_va[2];
  int chain_k[2];
  int chain_f[2];
  enc_bring_up();
  add_pasid(PASID_A, 8'h0F, 64, 0, 0, 8'h06);
  setup_wq(0, 2, 0, 4000);
  setup_wq(1, 1, 0, 4000);
  setup_enc_wq(2, 1, 0, 2000);
  setup_enc_wq(3, 2, 0, 2000);
  memory.ready_percent = $urandom_range(90, 40);
  memory.write_latency_max = 200;
  irq.ready_percent = 50;
  count = 36;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] enc_dec_one_pasid: %0d jobs of pasid %h on two decoder and two encoder queues",
           cycle, count, PASID_A);
  for (int n = 0; n < count; n++) begin
    if ($urandom_range(1, 0)) begin
      code = random_enc_code(8000);
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      void'(submit_encode(PASID_A, 2 + $urandom_range(1, 0), code));
      encodes++;
    end else begin
      wq = $urandom_range(1, 0);

      // Carry a HARQ image along each decoder queue now and then
      if (chain_va[wq] != 0 && $urandom_range(1, 0)) begin
        code = default_code(chain_k[wq], chain_f[wq]);
        code.k0 = k0_of(chain_k[wq], code.ncb, $urandom_range(3, 0));
        code.e = $urandom_range(3 * chain_k[wq], chain_k[wq] / 2);
        code.harq_in = 1;
        code.harq_out = 1;
        code.half_iters = $urandom_range(6, 2);
        void'(submit(PASID_A, wq, code, LLR_CODEWORD, 1, 0, chain_va[wq]));
      end else begin
        code = random_dec_code();
        code.harq_out = 1;
        code.irq = $urandom_range(3, 0) == 0;
        code.vector = $urandom_range(2047, 0);
        id = submit(PASID_A, wq, code, $urandom_range(2, 0));
        chain_va[wq] = jobs[id].harq_va;
        chain_k[wq] = code.k;
        chain_f[wq] = code.f;
      end
    end
    repeat ($urandom_range(150, 0)) @(posedge clk);
  end
  $display("[%0d] enc_dec_one_pasid: %0d encode and %0d decode jobs posted", cycle, encodes,
           count - encodes);
  finish_test();
endtask

// Run K=40 and K=6144 encode jobs with filler back to back on one queue
task automatic test_enc_k40_k6144_filler();
  code_t code;
  int unsigned ids[$];
  int fillers[2][4] = '{'{13, 5, 15, 0}, '{45, 63, 27, 8}};
  enc_bring_up(8'h04);
  add_pasid(PASID_A, 8'h04, 64, 0, 0, 8'h04);
  memory.ready_percent = 100;
  memory.data_percent = 100;
  memory.latency_max = 30;
  memory.write_latency_max = 30;
  portal.issue_percent = 100;
  for (int n = 0; n < 16; n++) begin
    int size;
    int f;
    size = n % 2 ? 6144 : 40;
    f = fillers[n%2][(n/2)%4];
    case ((n / 2) % 4)
      0: code = enc_code(size, f);
      1: code = enc_code(size, f, 1, 1);
      2: code = enc_code(size, f, size == 6144 || f + 24 < 40, 0);
      default: code = enc_code(size, f, 1, size == 40);
    endcase

    // Cover rate 1/3, E below K and repetition past Ncb in the same stream
    case (n / 4)
      0: code.e = 3 * size + 12;
      1: begin
        code.e = size == 40 ? 30 : 4001;
        code.k0 = k0_of(size, code.ncb, 2) % code.ncb;
      end
      2: begin
        code.ncb = size == 40 ? 60 : 12000;
        code.e = size == 40 ? 500 : 30000;
        code.k0 = size == 40 ? 59 : k0_of(size, code.ncb, 3) % code.ncb;
      end
      default: begin
        code.e = $urandom_range(3 * size + 12, 1);
        code.k0 = $urandom_range(code.ncb - 1, 0);
      end
    endcase
    if (non_null_below(size, code.f, code.ncb) == 0) code.ncb = 3 * kpi_of(size);
    $display("[%0d] enc_k40_k6144_filler: K %0d F %0d CRC attach %0d E %0d Ncb %0d k0 %0d", cycle,
             size, code.f, code.crc_attach, code.e, code.ncb, code.k0);
    ids.push_back(submit_encode(PASID_A, 2, code));
  end
  foreach (ids[i]) wait_job(ids[i]);
  foreach (ids[i]) check_enc_record_rules(ids[i]);
  require_cover("enc_k40");
  require_cover("enc_k6144");
  require_cover("enc_filler");
  require_cover("enc_e_below_k");
  require_cover("enc_e_repeats");
  finish_test();
endtask

// Tell whether two lanes of one step fall in one bank
function automatic bit bank_conflict(int k, int f1, int f2);
  bit used[16];
  int lanes;
  int sub;
  longint unsigned x;
  longint unsigned value;
  lanes = lanes_of(k);
  sub   = k / lanes;
  for (int r = 0; r < sub; r++) begin
    foreach (used[i]) used[i] = 0;
    for (int lane = 0; lane < lanes; lane++) begin
      x = lane * sub + r;
      value = (longint'(f1) * x + longint'(f2) * x * x) % k;
      if (used[value/sub]) return 1;
      used[value/sub] = 1;
    end
  end
  return 0;
endfunction

// Wait until a pipeline has started a number of decodes since a reading of its statistic
task automatic wait_pipe_decodes(string test, int pipe, logic [31:0] base, int unsigned count,
                                 int unsigned limit = 20000);
  logic [31:0] jobs_now;
  longint start;
  start = cycle;
  do apb.read(12'(REG_STAT_DEC_JOBS + REG_STAT_DEC_STRIDE * pipe), jobs_now);
  while (jobs_now - base < count && cycle - start < limit);
  if (jobs_now - base < count)
    fail($sformatf("%s: pipeline %0d started %0d decodes within %0d cycles, expected %0d", test,
                   pipe, jobs_now - base, limit, count));
endtask

// Keep pipeline 0 decoding for about 3,900 cycles. A K=6144 job with W=64, 16 half-iterations and
// no stop rule goes there while both pipelines are idle, and its work ahead sends the next jobs to
// pipeline 1 while it decodes.
task automatic hold_pipe_zero(string test, output int unsigned long_id);
  code_t code;
  logic [31:0] base;
  apb.read(REG_STAT_DEC_JOBS, base);
  code = default_code(6144);
  code.window = 64;
  code.half_iters = 16;
  code.stop = STOP_NONE;
  long_id = submit(PASID_C, 0, code, LLR_RANDOM);
  wait_pipe_decodes(test, 0, base, 1);
  if (!fill_pipe.exists(long_id) || fill_pipe[long_id] != 0)
    fail($sformatf("%s: holding job %0d did not fill on pipeline 0", test, long_id));
  $display("[%0d] %s: job %0d decodes on pipeline 0", cycle, test, long_id);
endtask

// Decode with coefficients that put two lanes in one bank.
//
// The good job of another PASID must fill while the bad job decodes. With one pipeline it fills
// the second input buffer. With two, a long decode on pipeline 0 leaves pipeline 1 with less work
// ahead, so both jobs go there, because a free pipeline 0 would take the good job and its input
// would overlap the bad decode only by chance.
task automatic test_dec_bad_qpp();
  code_t code;
  int unsigned id;
  int unsigned good;
  int unsigned long_id;
  int unsigned overlapped;
  longint input_end;
  longint good_beats[$];
  longint output_start;
  int sizes[4] = '{40, 1056, 6144, 512};
  int f1s[4] = '{2, 0, 0, 2};
  int f2s[4] = '{4, 33, 0, 0};
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h01);
  add_pasid(PASID_C, 8'h01);
  foreach (sizes[n]) begin
    if (DEC_NUM > 1) hold_pipe_zero("dec_bad_qpp", long_id);
    code = default_code(sizes[n], n == 1 ? 11 : 0);
    code.f1 = f1s[n];
    code.f2 = f2s[n];
    code.harq_out = 1;
    code.half_iters = n == 2 ? 4 : 12;
    code.out_llr = n % 2;
    code.overlap = n == 2;
    if (!bank_conflict(code.k, code.f1, code.f2))
      fail($sformatf("dec_bad_qpp: f1 %0d f2 %0d puts no two lanes in one bank for K %0d", code.f1,
                     code.f2, code.k));

    $display("[%0d] dec_bad_qpp: K %0d f1 %0d f2 %0d, then a good job of another pasid", cycle,
             code.k, code.f1, code.f2);
    id = submit(PASID_A, 0, code, LLR_CODEWORD);
    follow_job(id);

    // The output is undefined, so only the guard band is compared, and the CRC flags that
    // follow from the output are left free
    jobs[id].out_va += out_bytes_of(code);
    jobs[id].out_alloc = 64;
    record_word0_free[id] = 32'h0003_0000;

    // Let the two bank checkers pass the conflict, which the specification allows here, from
    // the job's first input read until its output, which follows its last half-iteration.
    // Post the good job then, so that it is dispatched right behind and its input arrives
    // while the bad job decodes. Its HARQ image and LLR output show any input value lost.
    wait_started(id);
    allow_bank_conflict(1'b1);
    code = default_code(sizes[n]);
    code.harq_out = 1;
    code.out_llr = 1;
    good = submit(PASID_B, 0, code, LLR_CODEWORD);
    follow_job(good);
    while (!output_aw_first.exists(id) && jobs[id].state != JOB_DONE) @(posedge clk);
    allow_bank_conflict(1'b0);
    $display("[%0d] dec_bad_qpp: job %0d writes its output, bank checks on again", cycle, id);
    wait_job(id);
    wait_job(good);

    // Require good input beats between the bad job's last input beat and its first output write
    input_end = input_beats[id].size() ? input_beats[id][$] : 0;
    output_start = output_aw_first.exists(id) ? output_aw_first[id] : 0;
    overlapped = 0;
    good_beats = input_beats[good];
    foreach (good_beats[i])
      if (good_beats[i] > input_end && good_beats[i] < output_start) overlapped++;
    $display("[%0d] dec_bad_qpp: bad job input ends at %0d, output starts at %0d, %0d of %0d good input beats in between",
             cycle, input_end, output_start, overlapped, input_beats[good].size());
    if (!output_aw_first.exists(id)) fail($sformatf("dec_bad_qpp: job %0d wrote no output", id));
    if (overlapped == 0)
      fail($sformatf("dec_bad_qpp: no input of good job %0d arrived while job %0d decoded", good,
                     id));
    if (DEC_NUM > 1) begin
      $display("[%0d] dec_bad_qpp: bad job %0d filled on pipeline %0d, good job %0d on pipeline %0d",
               cycle, id, fill_pipe[id], good, fill_pipe[good]);
      if (!fill_pipe.exists(id) || !fill_pipe.exists(good) || fill_pipe[good] != fill_pipe[id])
        fail($sformatf("dec_bad_qpp: good job %0d did not fill on the pipeline of bad job %0d",
                       good, id));
    end
    if (!jobs[id].record[0][16+FLAG_QPP_CONFLICT])
      fail($sformatf("dec_bad_qpp: job %0d record has no QPP conflict flag", id));
    else cover_hit("qpp_conflict");
    wait_all_done();
  end
  finish_test();
endtask

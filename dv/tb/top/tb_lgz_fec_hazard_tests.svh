// Command, rebinding, table share, tag and APB hazard tests

// Output commands of the decoder pipelines offered to the memory unit, and the last cycle of one
`ifdef LGZ_GATE
wire output_command_offered = 1'b0;
`else
wire output_command_offered = |dut.dec_owr_cmd_valid;
`endif
longint output_command_cycle = -1000;

always @(posedge clk) if (output_command_offered === 1'b1) output_command_cycle <= cycle;

// Poll CMD_STATUS until done or a cycle limit passes
task automatic wait_command_within(int unsigned limit, output bit done);
  logic [31:0] data;
  longint start;
  start = cycle;
  do apb.read(REG_CMD_STATUS, data); while (!data[1] && cycle - start < limit);
  done = data[1];
endtask

// Reset the block and bring back one decoder work queue and one row
task automatic hazard_restart(int unsigned pasid, logic [7:0] wq_mask);
  logic [31:0] data;
  reset_block(0);
  do apb.read(REG_STATUS, data); while (!data[0]);
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  add_pasid(pasid, wq_mask);
endtask

// Abort work queue 0 at each delay of a sweep after two decode jobs, so that some aborts meet
// the first job's output command
task automatic test_abort_output_command();
  int sizes[2][2] = '{'{256, 88}, '{48, 96}};
  int unsigned first_delay;
  int unsigned last_delay;
  int unsigned step;
  int unsigned ids[2];
  int unsigned points;
  int unsigned stuck;
  int unsigned hits;
  code_t code;
  longint start;
  bit done;
  bit hit;
  logic [31:0] data;
  first_delay = 200;
  last_delay = 470;
  step = 2;
  void'($value$plusargs("FIRST_DELAY=%d", first_delay));
  void'($value$plusargs("LAST_DELAY=%d", last_delay));
  void'($value$plusargs("STEP=%d", step));
  bring_up();
  add_pasid(PASID_A, 8'h01);
  foreach (sizes[pair]) begin
    $display(
        "[%0d] abort_output_command: K %0d then K %0d, abort at %0d to %0d cycles in steps of %0d",
        cycle, sizes[pair][0], sizes[pair][1], first_delay, last_delay, step);
    for (int unsigned delay = first_delay; delay <= last_delay; delay += step) begin
      start = cycle;
      foreach (ids[n]) begin
        code = default_code(sizes[pair][n]);
        code.half_iters = 2;
        code.window = 32;
        ids[n] = submit(PASID_A, 0, code, LLR_CODEWORD);
        jobs[ids[n]].allow_aborted = 1;
      end
      while (cycle - start < delay) @(posedge clk);

      // Abort, and note whether an output command was offered from 4 cycles before the write's
      // effect to 8 cycles after it
      hit = 0;
      fork
        apb.write(REG_CMD, 32'h0000_0005);
        begin
          while (!(psel && penable && pready)) @(posedge clk);
          if (cycle - output_command_cycle <= 4) hit = 1;
          repeat (8) begin
            if (output_command_offered === 1'b1) hit = 1;
            @(posedge clk);
          end
        end
      join
      points++;
      if (hit) hits++;
      wait_command_within(4000, done);
      if (!done) begin
        stuck++;
        fail($sformatf(
             "abort_output_command: K %0d then K %0d, abort %0d cycles after the writes: CMD_STATUS still busy 4000 cycles after the abort",
             sizes[pair][0],
             sizes[pair][1],
             delay
             ));
        hazard_restart(PASID_A, 8'h01);
        continue;
      end

      // Require a record of each job once the command is done, then a release that is taken
      repeat (2) @(posedge clk);
      foreach (ids[n]) begin
        if (jobs[ids[n]].state != JOB_DONE)
          fail($sformatf(
               "abort_output_command: delay %0d: the abort was done before the record of job %0d",
               delay,
               ids[n]
               ));
      end
      apb.write(REG_CMD, 32'h0000_0007);
      wait_command_within(4000, done);
      if (!done) begin
        fail($sformatf(
             "abort_output_command: delay %0d: the release after the abort never reported done",
             delay
             ));
        hazard_restart(PASID_A, 8'h01);
        continue;
      end
      start = cycle;
      while (pending_jobs() != 0 && cycle - start < 20000) @(posedge clk);
      if (pending_jobs() != 0) begin
        fail($sformatf(
             "abort_output_command: delay %0d: %0d jobs without a record", delay, pending_jobs()));
        hazard_restart(PASID_A, 8'h01);
        continue;
      end
      $display("[%0d] abort_output_command: delay %0d: jobs %0d and %0d ended %0d and %0d%s",
               cycle, delay, ids[0], ids[1], jobs[ids[0]].status, jobs[ids[1]].status,
               hit ? ", output command offered at the abort" : "");
    end
  end
  $display(
      "[%0d] abort_output_command: %0d points, %0d met an output command, %0d left the command busy",
      cycle, points, hits, stuck);
  if (FOLLOW_DISPATCH && hits == 0)
    fail("abort_output_command: no abort met an output command, so the sweep missed its window");
  if (hits != 0) cover_hit("abort_output_command_offered");

  // Check that a command still runs after the sweep
  apb.write(REG_CMD, 32'h0000_0005);
  wait_command_within(4000, done);
  if (!done) fail("abort_output_command: the last abort never reported done");
  apb.write(REG_CMD, 32'h0000_0007);
  wait_command_within(4000, done);
  void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  finish_test();
endtask

// Rebind work queue 0 to the other engine while its first job waits for a translation, its
// later jobs hold the job table and one of them waits in the scheduler's output register
task automatic test_rebind_held(bit to_encoder);
  string name;
  int unsigned ids[$];
  int unsigned id;
  int unsigned refused;
  int unsigned other_engine;
  code_t code;
  logic [31:0] depth;
  name = to_encoder ? "rebind_to_encoder" : "rebind_to_decoder";
  bring_up();
  add_pasid(PASID_A, 8'h01, 64, 0, 0, 8'h06);
  if (!to_encoder) setup_enc_wq(0);

  // Hold the first job's input translation
  for (int n = 0; n < 21; n++) begin
    if (to_encoder) begin
      code = default_code(40);
      code.half_iters = 2;
      id = submit(PASID_A, 0, code, LLR_CODEWORD);
    end else id = submit_encode(PASID_A, 0, enc_code(40));
    if (n == 0) begin
      for (
          longint unsigned page = jobs[id].in_va >> 12;
          page <= (jobs[id].in_va + jobs[id].in_len - 1) >> 12;
          page++
      )
      xlate.hold_page(PASID_A, page);
      wait_accepted(id);
    end
    jobs[id].expect_status = -1;
    ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
  repeat (600) @(posedge clk);
  apb.read(REG_WQ_DEPTH, depth);
  $display("[%0d] %s: 21 jobs accepted, %0d still queued, rebinding work queue 0", cycle, name,
           depth[9:0]);
  if (depth[9:0] == 0) fail($sformatf("%s: no job left in the store before the rebinding", name));

  // Rebind, then answer the held translation
  apb.write(REG_WQ_CFG, {16'd0, 8'd1, 6'd0, to_encoder, 1'b1});
  repeat (50) @(posedge clk);
  xlate.release_pages();
  wait_all_done();

  // Check the record order of the flow, and that the other engine refused the rest
  for (int n = 0; n < ids.size(); n++) begin
    if (jobs[ids[n]].dispatched && jobs[ids[n]].dec_engine != to_encoder) other_engine++;
    if (jobs[ids[n]].status == ST_DESC_ERROR && jobs[ids[n]].record[0][15:8] == 1) refused++;
    if (n != 0 && jobs[ids[n]].record_cycle <= jobs[ids[n-1]].record_cycle)
      fail($sformatf(
           "%s: record of job %0d (status %0d) at cycle %0d, not after job %0d's (status %0d) at %0d",
           name,
           ids[n],
           jobs[ids[n]].status,
           jobs[ids[n]].record_cycle,
           ids[n-1],
           jobs[ids[n-1]].status,
           jobs[ids[n-1]].record_cycle
           ));
  end
  $display("[%0d] %s: %0d jobs taken by the other engine, %0d refused with field 1", cycle, name,
           other_engine, refused);
  if (FOLLOW_DISPATCH && other_engine == 0)
    fail($sformatf("%s: the other engine took no job after the rebinding", name));
  if (refused != other_engine)
    fail($sformatf(
         "%s: %0d jobs refused with field 1 for %0d taken by the other engine",
         name,
         refused,
         other_engine
         ));
  finish_test();
endtask

// Let one flow's long job and its short jobs behind it run, then give another flow short jobs.
// The flows are on different work queues and in different buckets, so that only the job
// table can keep them apart. The long flow's bucket holds at most 8 entries, so its eighth
// short job waits in the scheduler until the long job retires, and the other flow's jobs go
// before it. With two pipelines the other flow's records must also come before the long job's.
// With one pipeline the long job holds the pipeline, so only the first order applies.
task automatic test_flow_table_share();
  int unsigned candidates[3] = '{PASID_B, PASID_C, PASID_D};
  int unsigned flow_b;
  int unsigned long_id;
  int unsigned ids_a[$];
  int unsigned ids_b[$];
  int unsigned beyond_id;
  int left_a;
  int left_max;
  int waited;
  longint last_b;
  code_t code;
  flow_b = 0;
  foreach (candidates[i]) begin
    if (flow_b == 0 && bucket_of(candidates[i], 16'hACE1 ^ 16'd1) != bucket_of(PASID_A, 16'hACE1))
      flow_b = candidates[i];
  end
  if (flow_b == 0) fail("flow_table_share: no second PASID in another bucket");
  $display(
      "[%0d] flow_table_share: pasid %h in bucket %0d of work queue 0, pasid %h in bucket %0d of work queue 1",
      cycle, PASID_A, bucket_of(PASID_A, 16'hACE1), flow_b, bucket_of(flow_b, 16'hACE1 ^ 16'd1));
  bring_up();
  add_pasid(PASID_A, 8'h01);
  add_pasid(flow_b, 8'h02);

  code = default_code(6144);
  code.half_iters = 16;
  code.window = 64;
  long_id = submit(PASID_A, 0, code, LLR_RANDOM);
  ids_a.push_back(long_id);
  wait_started(long_id);
  $display("[%0d] flow_table_share: long job %0d reads its input, 20 short jobs behind it", cycle,
           long_id);
  for (int n = 0; n < 20; n++) ids_a.push_back(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  beyond_id = ids_a[BUCKET_HOLD_MAX];
  foreach (ids_a[n]) wait_accepted(ids_a[n]);

  // Wait until the long flow's bucket reaches its limit
  left_max = 0;
  waited   = 0;
  while (left_max < BUCKET_HOLD_MAX && waited < 1000 && jobs[long_id].state != JOB_DONE) begin
    count_left(ids_a, 0, left_a);
    if (left_a > left_max) left_max = left_a;
    waited += 10;
  end
  repeat (100) @(posedge clk);
  count_left(ids_a, 0, left_a);
  if (left_a > left_max) left_max = left_a;
  $display("[%0d] flow_table_share: %0d jobs of pasid %h out of work queue 0", cycle, left_max,
           PASID_A);
  if (jobs[long_id].state == JOB_DONE)
    fail("flow_table_share: the long job ended before its bucket was measured");
  else if (left_max != BUCKET_HOLD_MAX)
    fail($sformatf(
         "flow_table_share: %0d jobs of the long flow left their queue, its bucket holds %0d",
         left_max,
         BUCKET_HOLD_MAX
         ));
  $display("[%0d] flow_table_share: 4 short jobs of the other flow", cycle);
  for (int n = 0; n < 4; n++) ids_b.push_back(submit(flow_b, 1, default_code(40), LLR_CODEWORD));
  wait_all_done();

  last_b = 0;
  foreach (ids_b[n]) if (jobs[ids_b[n]].record_cycle > last_b) last_b = jobs[ids_b[n]].record_cycle;
  $display(
      "[%0d] flow_table_share: last record of pasid %h at %0d, long job's record at %0d, record of job %0d beyond the bucket's share at %0d",
      cycle, flow_b, last_b, jobs[long_id].record_cycle, beyond_id, jobs[beyond_id].record_cycle);
  if (last_b >= jobs[beyond_id].record_cycle)
    fail($sformatf(
         "flow_table_share: the other flow's last record at %0d came after the record at %0d of job %0d, the first beyond the long flow's bucket share",
         last_b,
         jobs[beyond_id].record_cycle,
         beyond_id
         ));
  if (DEC_NUM > 1 && last_b >= jobs[long_id].record_cycle)
    fail($sformatf(
         "flow_table_share: the other flow's last record at %0d came after the long job's at %0d",
         last_b,
         jobs[long_id].record_cycle
         ));
  finish_test();
endtask

// Find a PASID whose table set is free, in the bucket of work queue 2 that same_bucket asks for
function automatic int unsigned bucket_candidate(ref bit set_used[64], input int bucket,
                                                 input bit same_bucket);
  int unsigned candidate;
  candidate = 20'h0_0101;
  for (int n = 0; n < 4096; n++) begin
    candidate = (candidate + 20'h0_3391) & 20'hF_FFFF;
    if (set_used[pasid_set(candidate)]) continue;
    if ((bucket_of(candidate, salt_after(2, 0)) == bucket) != same_bucket) continue;
    set_used[pasid_set(candidate)] = 1;
    return candidate;
  end
  return 0;
endfunction

// Poll the jobs of a list that have left their work queue until they reach a count. Fail when a
// sample passes the places that the list may hold.
task automatic wait_left(string phase, int unsigned ids[$], int unsigned wq, int target, int limit,
                         output int left);
  int waited;
  waited = 0;
  do begin
    count_left(ids, wq, left);
    if (left > limit)
      fail($sformatf(
           "bucket_hold: %s, %0d jobs out of work queue %0d, more than the %0d places they may hold",
           phase,
           left,
           wq,
           limit
           ));
    waited += 10;
  end while (left < target && waited < 1000);
  repeat (200) @(posedge clk);
  count_left(ids, wq, left);
  $display("[%0d] bucket_hold: %s, %0d jobs out of work queue %0d", cycle, phase, left, wq);
endtask

// Hold the first decode job of a flow at its input translation, so that no job of the flow
// retires, and check the places of the job table that the flow's bucket takes.
//
// A flow of 12 jobs on work queue 0 takes exactly 8 places, and 6 jobs of another work queue
// then leave their queue as well. Two PASIDs in one bucket of work queue 2 take 8 places together,
// and a third PASID in another bucket of that work queue then gets its 4 jobs out. An encode
// flow of 18 jobs takes the encoder's 14 entries and its dispatch port, since the encoder has no
// such limit. A flow whose bucket changes at a salt step after its first 8 dispatches carries them
// to its new bucket, so none of its next 8 jobs leaves, and 7 jobs of a PASID in another bucket of
// the work queue then take the decoder's other 6 entries and its dispatch port.
task automatic test_bucket_hold();
  bit set_used[64];
  int unsigned shared_first;
  int unsigned shared_second;
  int unsigned other;
  int shared_bucket;
  int unsigned ids[$];
  int unsigned others[$];
  int unsigned id;
  int unsigned rotating;
  int unsigned beside;
  int left;
  logic [31:0] depth;
  code_t code;
  bring_up();
  set_used[pasid_set(PASID_A)] = 1;
  set_used[pasid_set(PASID_B)] = 1;
  shared_first = bucket_candidate(set_used, -1, 0);
  shared_bucket = bucket_of(shared_first, salt_after(2, 0));
  shared_second = bucket_candidate(set_used, shared_bucket, 1);
  other = bucket_candidate(set_used, shared_bucket, 0);
  if (shared_second == 0 || other == 0) fail("bucket_hold: no PASIDs for the shared bucket");
  $display(
      "[%0d] bucket_hold: pasids %h and %h in bucket %0d of work queue 2, pasid %h in bucket %0d",
      cycle, shared_first, shared_second, shared_bucket, other, bucket_of(other, salt_after(2, 0)));
  add_pasid(PASID_A, 8'h09, 64, 0, 0, 8'h06);
  add_pasid(PASID_B, 8'h02);
  add_pasid(shared_first, 8'h04);
  add_pasid(shared_second, 8'h04);
  add_pasid(other, 8'h04);
  setup_enc_wq(3);
  code = default_code(40);
  code.half_iters = 2;

  // One flow fills its bucket, another work queue takes the other places
  $display("[%0d] bucket_hold: 12 jobs of pasid %h on work queue 0, the first held", cycle,
           PASID_A);
  for (int n = 0; n < 12; n++) begin
    id = submit(PASID_A, 0, code, LLR_CODEWORD);
    if (n == 0) xlate.hold_page(PASID_A, jobs[id].in_va >> 12);
    ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
  wait_left("one flow", ids, 0, BUCKET_HOLD_MAX, BUCKET_HOLD_MAX, left);
  if (left != BUCKET_HOLD_MAX)
    fail($sformatf(
         "bucket_hold: one flow, %0d jobs out of work queue 0, expected %0d", left, BUCKET_HOLD_MAX
         ));
  for (int n = 0; n < 6; n++) others.push_back(submit(PASID_B, 1, code, LLR_CODEWORD));
  foreach (others[n]) wait_accepted(others[n]);
  repeat (300) @(posedge clk);
  apb.read(REG_WQ_DEPTH + 16, depth);
  $display("[%0d] bucket_hold: %0d of 6 jobs of work queue 1 still queued", cycle, depth[9:0]);
  if (depth[9:0] != 0)
    fail($sformatf(
         "bucket_hold: %0d jobs of work queue 1 queued beside a bucket at its limit", depth[9:0]));
  apb.expect_read(REG_WQ_DEPTH, 12 - BUCKET_HOLD_MAX, 32'h3FF);
  xlate.release_pages();
  wait_all_done();

  // Two PASIDs in one bucket share its places
  $display("[%0d] bucket_hold: 6 jobs each of pasids %h and %h, the first of each held", cycle,
           shared_first, shared_second);
  ids.delete();
  for (int n = 0; n < 12; n++) begin
    id = submit(n % 2 == 0 ? shared_first : shared_second, 2, code, LLR_CODEWORD);
    if (n < 2) xlate.hold_page(jobs[id].pasid, jobs[id].in_va >> 12);
    ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
  wait_left("shared bucket", ids, 2, BUCKET_HOLD_MAX, BUCKET_HOLD_MAX, left);
  if (left != BUCKET_HOLD_MAX)
    fail($sformatf(
         "bucket_hold: shared bucket, %0d jobs of its two PASIDs out of work queue 2, expected %0d",
         left,
         BUCKET_HOLD_MAX
         ));
  others.delete();
  for (int n = 0; n < 4; n++) others.push_back(submit(other, 2, code, LLR_CODEWORD));
  foreach (others[n]) wait_accepted(others[n]);
  repeat (300) @(posedge clk);
  apb.read(REG_WQ_DEPTH + 16 * 2, depth);
  $display("[%0d] bucket_hold: %0d jobs queued on work queue 2 with pasid %h's 4 added", cycle,
           depth[9:0], other);
  if (depth[9:0] != 12 - BUCKET_HOLD_MAX)
    fail($sformatf(
         "bucket_hold: %0d jobs queued on work queue 2, expected the shared bucket's %0d",
         depth[9:0],
         12 - BUCKET_HOLD_MAX
         ));
  xlate.release_pages();
  wait_all_done();

  // One encode flow takes the encoder's share
  $display("[%0d] bucket_hold: %0d encode jobs of pasid %h on work queue 3, the first held", cycle,
           BLOCKERS_MAX, PASID_A);
  ids.delete();
  for (int n = 0; n < BLOCKERS_MAX; n++) begin
    code = enc_code(40);
    code.e = 64;
    id = submit_encode(PASID_A, 3, code);
    if (n == 0) xlate.hold_page(PASID_A, jobs[id].in_va >> 12);
    ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
  wait_left("encode flow", ids, 3, JOB_TABLE_SIZE - ENGINE_RESERVE,
            JOB_TABLE_SIZE - ENGINE_RESERVE + 1, left);
  if (left < JOB_TABLE_SIZE - ENGINE_RESERVE)
    fail($sformatf(
         "bucket_hold: encode flow, %0d jobs out of work queue 3, the encoder's share is %0d",
         left,
         JOB_TABLE_SIZE - ENGINE_RESERVE
         ));
  xlate.release_pages();
  wait_all_done();

  // Rotate the salt of work queue 4 after the flow's first 8 dispatches
  rotating = 0;
  for (int n = 0; n < 4096 && rotating == 0; n++) begin
    id = (20'h0_0101 + 20'h0_3391 * (n + 1)) & 20'hF_FFFF;
    if (set_used[pasid_set(id)]) continue;
    if (bucket_of(id, salt_after(4, 0)) == bucket_of(id, salt_after(4, 1))) continue;
    set_used[pasid_set(id)] = 1;
    rotating = id;
  end
  if (rotating == 0) fail("bucket_hold: no PASID that a salt step moves");
  beside = 0;
  for (int n = 0; n < 4096 && beside == 0; n++) begin
    id = (20'h0_0101 + 20'h0_3391 * (n + 1)) & 20'hF_FFFF;
    if (set_used[pasid_set(id)]) continue;
    if (bucket_of(id, salt_after(4, 1)) == bucket_of(rotating, salt_after(4, 1))) continue;
    set_used[pasid_set(id)] = 1;
    beside = id;
  end
  if (beside == 0) fail("bucket_hold: no PASID outside the moved flow's new bucket");
  add_pasid(rotating, 8'h10);
  add_pasid(beside, 8'h10);
  apb.write(REG_SALT_PERIOD, BUCKET_HOLD_MAX);
  $display("[%0d] bucket_hold: pasid %h in bucket %0d of work queue 4, %0d after a salt step",
           cycle, rotating, bucket_of(rotating, salt_after(4, 0)), bucket_of(rotating, salt_after(
                                                                             4, 1)));
  code = default_code(40);
  code.half_iters = 2;
  ids.delete();
  for (int n = 0; n < BUCKET_HOLD_MAX; n++) begin
    id = submit(rotating, 4, code, LLR_CODEWORD);
    if (n == 0) xlate.hold_page(rotating, jobs[id].in_va >> 12);
    ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
  wait_left("before the salt step", ids, 4, BUCKET_HOLD_MAX, BUCKET_HOLD_MAX, left);
  if (left != BUCKET_HOLD_MAX)
    fail($sformatf(
         "bucket_hold: before the salt step, %0d jobs out of work queue 4, expected %0d",
         left,
         BUCKET_HOLD_MAX
         ));

  // The flow's next jobs hash to its new bucket, which its 8 held jobs have joined
  for (int n = 0; n < BUCKET_HOLD_MAX; n++) ids.push_back(submit(rotating, 4, code, LLR_CODEWORD));
  foreach (ids[n]) wait_accepted(ids[n]);
  wait_left("after the salt step", ids, 4, BUCKET_HOLD_MAX, BUCKET_HOLD_MAX, left);
  if (left != BUCKET_HOLD_MAX)
    fail($sformatf(
         "bucket_hold: after the salt step, %0d jobs of pasid %h out of work queue 4, expected its %0d held places",
         left,
         rotating,
         BUCKET_HOLD_MAX
         ));
  apb.expect_read(REG_WQ_DEPTH + 16 * 4, BUCKET_HOLD_MAX, 32'h3FF);

  // Another bucket of the work queue takes the decoder's other places and port
  $display("[%0d] bucket_hold: 7 jobs of pasid %h in bucket %0d of work queue 4, the first held",
           cycle, beside, bucket_of(beside, salt_after(4, 1)));
  others.delete();
  for (int n = 0; n < JOB_TABLE_SIZE - ENGINE_RESERVE + 1 - BUCKET_HOLD_MAX; n++) begin
    id = submit(beside, 4, code, LLR_CODEWORD);
    if (n == 0) xlate.hold_page(beside, jobs[id].in_va >> 12);
    others.push_back(id);
  end
  foreach (others[n]) wait_accepted(others[n]);
  others = {ids, others};
  wait_left("beside the moved flow", others, 4, JOB_TABLE_SIZE - ENGINE_RESERVE + 1,
            JOB_TABLE_SIZE - ENGINE_RESERVE + 1, left);
  if (left != JOB_TABLE_SIZE - ENGINE_RESERVE + 1)
    fail($sformatf(
         "bucket_hold: %0d jobs out of work queue 4 with pasid %h beside the moved flow, expected %0d",
         left,
         beside,
         JOB_TABLE_SIZE - ENGINE_RESERVE + 1
         ));
  left = 0;
  foreach (others[n]) if (jobs[others[n]].pasid == rotating && jobs[others[n]].dispatched) left++;
  if (left != BUCKET_HOLD_MAX)
    fail($sformatf("bucket_hold: %0d jobs of pasid %h dispatched from work queue 4, expected %0d",
                   left, rotating, BUCKET_HOLD_MAX));
  apb.expect_read(REG_WQ_DEPTH + 16 * 4, BUCKET_HOLD_MAX, 32'h3FF);
  xlate.release_pages();
  wait_all_done();
  finish_test();
endtask

// Give four jobs on three work queues and both engines the same tag
task automatic test_tag_repeat();
  int unsigned ids[4];
  int unsigned queues[4] = '{0, 1, 0, 2};
  code_t code;
  bring_up();
  setup_enc_wq(2);
  add_pasid(PASID_A, 8'h07, 64, 0, 0, 8'h06);
  foreach (ids[n]) begin
    if (queues[n] == 2)
      ids[n] = submit_encode(PASID_A, 2, enc_code(1056, 0, 1, 1), 1, 0, -1, -1, 0, 0);
    else begin
      code = default_code(n == 0 ? 1056 : 40);
      code.half_iters = 4;
      ids[n] = submit(PASID_A, queues[n], code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
    end
    jobs[ids[n]].words[6] = 0;
    portal.post(ids[n], PASID_A, 0, 1, queues[n], pack_words(jobs[ids[n]].words));
  end
  $display("[%0d] tag_repeat: jobs %0d to %0d with tag 0 on work queues 0, 1, 0 and 2", cycle,
           ids[0], ids[3]);
  wait_all_done();
  foreach (ids[n]) begin
    if (jobs[ids[n]].state == JOB_DONE && jobs[ids[n]].record[5] !== 32'd0)
      fail($sformatf("tag_repeat: job %0d returned tag %h", ids[n], jobs[ids[n]].record[5]));
  end
  finish_test();
endtask

// Read ID and VERSION with PWDATA changing between the setup and access phases
task automatic test_apb_read_wdata();
  bring_up();
  apb.read_wdata_change = 1;
  $display("[%0d] apb_read_wdata: reads with a new PWDATA in each phase", cycle);
  for (int n = 0; n < 4; n++) begin
    apb.expect_read(REG_ID, 32'h4C47_5A01);
    apb.expect_read(REG_VERSION, 32'h0001_0002);
  end
  apb.read_wdata_change = 0;
  finish_test();
endtask

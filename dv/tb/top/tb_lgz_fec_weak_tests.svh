// Retry, salt, invalidation and abort anchor tests

localparam int unsigned PASID_HOLD = 20'h3_A5C3;

// Fill an engine with short jobs of one queue whose first input translation is held, so that
// nothing more leaves the descriptor store for that engine until xlate.release_pages(). The
// other jobs may run on another decoder pipeline, but their records wait behind the held job
// of their own flow, so they keep their entries. An engine holds at most its share of the 16
// table entries and one descriptor in its dispatch register, so BLOCKERS_MAX jobs leave at
// least one queued. The decode jobs of one bucket hold at most 8 entries, so a decoder hold
// with a second queue alternates its jobs between the two queues and holds the first job of
// each.
task automatic hold_engine(string name, int unsigned pasid, int unsigned wq, bit encode,
                           int unsigned settle = 300, int second_wq = -1);
  int unsigned ids[$];
  int unsigned target_wq;
  logic [31:0] depth;
  logic [31:0] depth_second;
  code_t code;
  for (int i = 0; i < BLOCKERS_MAX; i++) begin
    target_wq = second_wq >= 0 && i % 2 == 1 ? second_wq : wq;
    if (encode) begin
      code   = enc_code(40);
      code.e = 64;
      ids.push_back(submit_encode(pasid, target_wq, code));
    end else begin
      code = default_code(40);
      code.half_iters = 2;
      ids.push_back(submit(pasid, target_wq, code, LLR_CODEWORD));
    end
    if (i == 0 || (second_wq >= 0 && i == 1)) xlate.hold_page(pasid, jobs[ids[i]].in_va >> 12);
  end
  foreach (ids[i]) wait_accepted(ids[i]);
  repeat (settle) @(posedge clk);
  apb.read(REG_WQ_DEPTH + 16 * wq, depth);
  depth_second = 0;
  if (second_wq >= 0) apb.read(REG_WQ_DEPTH + 16 * second_wq, depth_second);
  if (depth[9:0] + depth_second[9:0] == 0)
    fail($sformatf(
         "%s: the %s took every holding job of queue %0d%s",
         name,
         encode ? "encoder" : "decoder",
         wq,
         second_wq >= 0 ? $sformatf(
             " and %0d", second_wq
         ) : ""
         ));
endtask

// Check random multi-PASID traffic against the portal rules while the engine is held

// Portal state predicted from the interface rules, for the writes of one phase
bit full_check_on;
int unsigned full_phase_ids[int unsigned];
int unsigned full_limit[4];
int unsigned full_depth[4];
int unsigned full_quota[int unsigned];
int unsigned full_outstanding[int unsigned];
int unsigned full_row[int unsigned];
int unsigned full_accepts;
int unsigned full_retry_queue;
int unsigned full_retry_quota;
int unsigned full_drops;
bit full_answered[int unsigned];

always @(posedge clk) begin
  int unsigned id;
  int unsigned wq;
  int unsigned row;
  int unsigned limit;
  bit expect_accept;
  string why;
  while (portal.answers.size() != 0) begin
    id = portal.answers[0].id;
    if (full_check_on && full_phase_ids.exists(id)) begin
      wq = jobs[id].wq;
      row = full_row[jobs[id].pasid];
      limit = full_limit[wq] == 0 ? 512 : full_limit[wq];

      // Decide by checks 6 and 8 of the portal; the others pass by construction
      expect_accept = 0;
      if (full_depth[wq] >= limit) why = "work queue full";
      else if (full_outstanding[row] >= full_quota[row]) why = "quota reached";
      else begin
        expect_accept = 1;
        why = "accept";
      end
      if (portal.answers[0].bresp != 2'b00 || portal.answers[0].buser != expect_accept) begin
        fail($sformatf(
             "multi_pasid_full: write of job %0d (pasid %h wq %0d) got BRESP %0d BUSER %0d, expected %s with depth %0d of %0d and %0d of %0d outstanding",
             id,
             jobs[id].pasid,
             wq,
             portal.answers[0].bresp,
             portal.answers[0].buser,
             why,
             full_depth[wq],
             limit,
             full_outstanding[row],
             full_quota[row]
             ));
      end
      full_answered[id] = 1;
      if (expect_accept) begin
        full_depth[wq]++;
        full_outstanding[row]++;
        full_accepts++;
      end else if (!jobs[id].deferrable) full_drops++;
      else if (why == "work queue full") full_retry_queue++;
      else full_retry_quota++;
    end
    void'(portal.answers.pop_front());
  end
end

// Tell whether every thread of the phase has had its current write answered
function automatic bit full_phase_settled(int unsigned threads[string][$]);
  int unsigned ids[$];
  foreach (threads[name]) begin
    ids = threads[name];
    foreach (ids[i]) begin
      int unsigned id;
      id = ids[i];
      if (jobs[id].state == JOB_ACCEPTED || jobs[id].state == JOB_DONE ||
          jobs[id].state == JOB_DROPPED)
        continue;
      if (!full_answered.exists(id)) return 0;
      break;
    end
  end
  return 1;
endfunction

task automatic test_multi_pasid_full();
  int unsigned pasids[5] = '{PASID_A, PASID_B, PASID_C, PASID_D, PASID_E};
  logic [7:0] masks[5] = '{8'h03, 8'h06, 8'h0C, 8'h09, 8'h0F};
  int unsigned ways[5] = '{0, 1, 2, 3, 1};
  int unsigned threads[string][$];
  int unsigned phases;
  int unsigned count;
  int unsigned accepted_base;
  int unsigned waited;
  code_t code;
  int unsigned id;
  int unsigned p;
  int unsigned wq;
  int unsigned row;
  bring_up();

  // Give three queues limits of 1, 2 and 3 and every row a small quota
  foreach (pasids[i]) begin
    row = pasid_set(pasids[i]) * 4 + ways[i];
    full_row[pasids[i]] = row;
    full_quota[row] = $urandom_range(3, 1);
    add_pasid(pasids[i], masks[i], full_quota[row], ways[i]);
  end
  add_pasid(PASID_HOLD, 8'hC0, 64, 0);
  for (int q = 0; q < 4; q++) begin
    full_limit[q] = q == 3 ? 0 : q + 1;
    setup_wq(q, q + 1, full_limit[q], 4000);
  end
  portal.retry_delay_max = 40;
  phases = 3;
  count = 12;
  void'($value$plusargs("PHASES=%d", phases));
  void'($value$plusargs("JOBS=%d", count));
  $display(
      "[%0d] multi_pasid_full: %0d phases of %0d writes, limits %0d %0d %0d %0d, quotas %0d %0d %0d %0d %0d",
      cycle, phases, count, full_limit[0], full_limit[1], full_limit[2], full_limit[3],
      full_quota[full_row[pasids[0]]], full_quota[full_row[pasids[1]]],
      full_quota[full_row[pasids[2]]], full_quota[full_row[pasids[3]]],
      full_quota[full_row[pasids[4]]]);

  for (int phase = 0; phase < phases; phase++) begin

    // Hold the decoder. Every earlier job has its record, so the queues and counts start at 0.
    hold_engine("multi_pasid_full", PASID_HOLD, 7, 0, 300, 6);
    for (int q = 0; q < 4; q++) begin
      full_depth[q] = 0;
      apb.expect_read(REG_WQ_DEPTH + 16 * q, 0, 32'h3FF);
    end
    foreach (pasids[i]) begin
      int unsigned outstanding_count;
      row = full_row[pasids[i]];
      full_outstanding[row] = 0;
      read_outstanding(row, outstanding_count);
      if (outstanding_count != 0)
        fail($sformatf(
             "multi_pasid_full: row %0d reports %0d outstanding with no job left",
             row,
             outstanding_count
             ));
    end
    accepted_base = count_accepted;
    apb.expect_read(REG_STAT_ACCEPTED, accepted_base);
    full_accepts = 0;
    full_phase_ids.delete();
    full_answered.delete();
    threads.delete();
    portal.answers.delete();
    portal.log_answers = 1;
    full_check_on = 1;

    // Post random writes of every PASID, some of them not deferrable
    $display("[%0d] multi_pasid_full: phase %0d, decoder held, %0d writes", cycle, phase, count);
    for (int n = 0; n < count; n++) begin
      p = $urandom_range(4, 0);
      do wq = $urandom_range(3, 0); while (!masks[p][wq]);
      code = default_code(k_size($urandom_range(30, 0)), $urandom_range(9, 0));
      code.half_iters = $urandom_range(4, 2);
      code.out_llr = $urandom_range(1, 0);
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      id = submit(pasids[p], wq, code, LLR_CODEWORD, $urandom_range(7, 0) != 0);
      full_phase_ids[id] = 1;
      threads[thread_name(pasids[p], wq)].push_back(id);
      repeat ($urandom_range(30, 0)) @(posedge clk);
    end

    // Wait until every thread's current write has had an answer, so that no write can be
    // accepted any more while the decoder is held
    waited = 0;
    while (!full_phase_settled(
        threads
    ) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (!full_phase_settled(threads)) fail("multi_pasid_full: writes still unanswered");
    repeat (20) @(posedge clk);

    // Check that retried writes left no state
    apb.expect_read(REG_STAT_ACCEPTED, accepted_base + full_accepts);
    for (int q = 0; q < 4; q++) apb.expect_read(REG_WQ_DEPTH + 16 * q, full_depth[q], 32'h3FF);
    foreach (pasids[i]) begin
      int unsigned outstanding_count;
      row = full_row[pasids[i]];
      read_outstanding(row, outstanding_count);
      if (outstanding_count != full_outstanding[row])
        fail($sformatf(
             "multi_pasid_full: row %0d reports %0d outstanding, the portal rules give %0d",
             row,
             outstanding_count,
             full_outstanding[row]
             ));
    end
    $display(
        "[%0d] multi_pasid_full: phase %0d, %0d accepted, %0d retries for a full queue, %0d for the quota, %0d dropped",
        cycle, phase, full_accepts, full_retry_queue, full_retry_quota, full_drops);

    // Release the decoder and let every write finish
    full_check_on = 0;
    portal.log_answers = 0;
    xlate.release_pages();
    wait_all_done();
  end
  if (full_retry_queue == 0) fail("multi_pasid_full: no write was retried for a full queue");
  else cover_hit("retry_queue_full_random");
  if (full_retry_quota == 0) fail("multi_pasid_full: no write was retried for its quota");
  finish_test();
endtask

// Confirm the bucket hash at consecutive salt steps

// Salt steps of work queue 0 that salt_hash_steps confirms, from step 0
function automatic int unsigned salt_steps_confirmed();
  return 48;
endfunction

task automatic test_salt_hash_steps();
  int unsigned pool[$];
  bit set_used[64];
  int unsigned candidate;
  int unsigned rounds;
  int unsigned per_round;
  int unsigned flows[$];
  int flow_bucket[$];
  int unsigned ids[$];
  int unsigned expected[$];
  int unsigned seen[$];
  int last_bucket;
  int bucket;
  int offset;
  bit encode;
  bit bucket_taken[64];
  logic [15:0] salt;
  logic [31:0] depth;
  code_t code;
  int unsigned confirmed;
  bit matched;
  bit chosen;
  int unsigned enqueued[$];
  bring_up();
  add_pasid(PASID_A, 8'h06, 64, 0, 0, 8'h06);
  set_used[pasid_set(PASID_A)] = 1;

  // Pick flows in distinct table sets
  candidate = 20'h0_0101;
  while (pool.size() < 16) begin
    candidate = (candidate + 20'h0_3391) & 20'hF_FFFF;
    if (set_used[pasid_set(candidate)]) continue;
    set_used[pasid_set(candidate)] = 1;
    pool.push_back(candidate);
    add_pasid(candidate, 8'h01, 64, 0, 0, 8'h06);
  end

  // Answer at once, so that a round costs little more than its jobs
  memory.latency_min = 2;
  memory.latency_max = 6;
  memory.write_latency_min = 2;
  memory.write_latency_max = 6;
  memory.ready_percent = 100;
  memory.data_percent = 100;
  xlate.latency_min = 2;
  xlate.latency_max = 4;
  xlate.ready_percent = 100;
  xlate.answer_percent = 100;
  portal.issue_percent = 100;
  portal.bready_percent = 100;

  // With the salt period equal to the jobs of a round, round r enqueues at salt step r
  rounds = salt_steps_confirmed();
  per_round = 7;
  void'($value$plusargs("ROUNDS=%d", rounds));
  apb.write(REG_SALT_PERIOD, per_round);
  last_bucket = 0;
  confirmed   = 0;
  for (int round = 0; round < rounds; round++) begin
    salt   = salt_after(0, round);
    encode = round % 8 != 0;
    if (encode) begin
      setup_enc_wq(0);
      setup_enc_wq(1);
    end else begin
      setup_wq(0);
      setup_wq(1);
    end

    // Choose flows whose bucket differs from the last one served, distinct buckets first.
    // After reset the round stands at bucket 0 as if its turn had just ended, so bucket 0 is
    // allowed in the first round.
    flows.delete();
    flow_bucket.delete();
    foreach (bucket_taken[b]) bucket_taken[b] = 0;
    offset = (5 * round) % pool.size();
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < pool.size() && flows.size() < per_round; i++) begin
        candidate = pool[(offset+i)%pool.size()];
        bucket = bucket_of(candidate, salt);
        if (round > 0 && bucket == last_bucket) continue;
        chosen = 0;
        foreach (flows[f]) if (flows[f] == candidate) chosen = 1;
        if (chosen) continue;
        if (pass == 0 && bucket_taken[bucket]) continue;
        bucket_taken[bucket] = 1;
        flows.push_back(candidate);
        flow_bucket.push_back(bucket);
      end
    end
    if (flows.size() < per_round) begin
      fail($sformatf("salt_hash_steps: only %0d flows for step %0d", flows.size(), round));
      break;
    end

    // Queue one job per flow while the engine is held by jobs of queue 1, and of queue 2 for the
    // decoder, whose buckets hold at most 8 entries each
    if (encode) hold_engine("salt_hash_steps", PASID_A, 1, encode, 100);
    else hold_engine("salt_hash_steps", PASID_A, 1, encode, 100, 2);
    ids.delete();
    foreach (flows[f]) begin
      if (encode) begin
        code   = enc_code(40);
        code.e = 64;
        ids.push_back(submit_encode(flows[f], 0, code));
      end else begin
        code = default_code(40);
        code.half_iters = 2;
        ids.push_back(submit(flows[f], 0, code, LLR_CODEWORD));
      end
    end
    foreach (ids[f]) wait_accepted(ids[f]);
    repeat (20) @(posedge clk);
    apb.read(REG_WQ_DEPTH, depth);
    if (depth[9:0] != per_round)
      fail($sformatf(
           "salt_hash_steps: step %0d, queue 0 holds %0d jobs before release, expected %0d",
           round,
           depth[9:0],
           per_round
           ));
    xlate.release_pages();
    wait_all_done();

    // Predict increasing bucket order after the last bucket served, shared buckets in enqueue
    // order, which is the order of the accepting B responses
    expected.delete();
    seen.delete();
    enqueued.delete();
    foreach (ids[f]) enqueued.push_back(f);
    enqueued.sort() with (portal.results[ids[item]].time_done);
    for (int distance = 1; distance <= 64; distance++) begin
      foreach (enqueued[n]) begin
        if ((flow_bucket[enqueued[n]] - last_bucket + 64) % 64 == distance % 64)
          expected.push_back(ids[enqueued[n]]);
      end
    end
    foreach (ids[f]) seen.push_back(ids[f]);
    seen.sort() with (jobs[item].dispatch_seq);
    $display("[%0d] salt_hash_steps: step %0d salt %h on the %s, buckets %p after bucket %0d",
             cycle, round, salt, encode ? "encoder" : "decoder", flow_bucket, last_bucket);
    matched = expected.size() == seen.size();
    foreach (expected[i]) begin
      if (matched && seen[i] != expected[i]) begin
        matched = 0;
        fail($sformatf(
             "salt_hash_steps: step %0d dispatch %0d was job %0d of pasid %h, the hash gives job %0d of pasid %h",
             round,
             i,
             seen[i],
             jobs[seen[i]].pasid,
             expected[i],
             jobs[expected[i]].pasid
             ));
      end
    end
    if (matched) confirmed++;
    foreach (ids[f]) if (ids[f] == expected[expected.size()-1]) last_bucket = flow_bucket[f];
  end
  $display("[%0d] salt_hash_steps: hash confirmed at %0d of %0d salt steps", cycle, confirmed,
           rounds);
  if (confirmed == rounds && rounds >= 16) cover_hit("salt_hash_steps");
  finish_test();
endtask

// Invalidate under an open HARQ write

// Writes to a watched image that are open as the block takes an invalidation request
logic [7:0] open_inv_tag;
bit open_inv_armed;
bit open_inv_confirm;
bit open_image_page[longint unsigned];
int unsigned open_serials[$];

always @(posedge clk) begin
  int unsigned kept[$];

  // Keep the writes still open one edge after the request, so that a B response taken at the
  // request edge never counts
  if (open_inv_confirm) begin
    kept.delete();
    foreach (open_serials[i])
    if (outstanding.exists(open_serials[i])) kept.push_back(open_serials[i]);
    open_serials = kept;
    open_inv_confirm = 0;
  end
  if (rst_n && open_inv_armed && inv_req_valid && inv_req_ready && inv_req_tag == open_inv_tag) begin
    open_inv_armed = 0;
    open_serials.delete();
    foreach (outstanding[serial]) begin
      if (outstanding[serial].is_write && open_image_page.exists(outstanding[serial].addr >> 12))
        open_serials.push_back(serial);
    end
    open_inv_confirm = 1;
  end
end

// Invalidate every page of a job's HARQ image and count the round only when one of its writes
// was open as the block took the request. The translation agent checks at the completion that
// no access to the invalidated pages is still outstanding.
task automatic invalidate_open_image(string name, int round, int unsigned id,
                                     inout int unsigned open_rounds);
  longint unsigned pa;
  logic [7:0] tag;
  open_image_page.delete();
  for (
      longint unsigned va = jobs[id].harq_va & ~64'hFFF;
      va < jobs[id].harq_va + jobs[id].harq_len;
      va += 4096
  ) begin
    if (va_to_pa(jobs[id].pasid, va, pa)) open_image_page[pa>>12] = 1;
  end
  tag = xlate.invalidate(jobs[id].pasid, 0, jobs[id].harq_va >> 12,
                         (jobs[id].harq_va + jobs[id].harq_len - 1) >> 12);
  open_inv_tag = tag;
  open_inv_armed = 1;
  xlate.wait_invalidation(tag);
  while (open_inv_confirm) @(posedge clk);
  $display(
      "[%0d] %s: round %0d, completion %0d received, %0d HARQ writes of job %0d open at the request",
      cycle, name, round, tag, open_serials.size(), id);
  if (open_serials.size() != 0) begin
    open_rounds++;
    cover_hit("invalidation_under_harq_write");
  end
endtask

// Anchor an abort in the decode

// Engine cycles of a decode job by the cost function, without the job gap
function automatic int decode_cycles(code_t code);
  int sub;
  int latency;
  int border;
  sub = code.k / lanes_of(code.k);
  latency = code.window / 2 + 8 + 12;
  border = (2 * (code.window / 4) < sub) ? 2 * (code.window / 4) : sub;
  return code.overlap ? code.half_iters * (sub / 2 + border / 2) + latency :
      border / 2 + code.half_iters * (sub / 2 + latency);
endfunction

// Wait for the middle of a HARQ-writing job's decode. The decode starts once every HARQ write of
// the job has its B response, which the memory port shows, and lasts the job's engine cycles.
task automatic wait_decode_middle(int unsigned id, output bit reached);
  int unsigned lines;
  longint anchor;
  lines = line_count(jobs[id].harq_va, jobs[id].harq_len);
  while ((track_write_beats[track_slot(
      id, AREA_HARQ
  )] < lines || writes_open(
      id, AREA_HARQ
  ) != 0) && jobs[id].state != JOB_DONE)
    @(posedge clk);
  anchor = cycle;
  repeat (decode_cycles(jobs[id].code) / 2) @(posedge clk);
  reached = jobs[id].state != JOB_DONE && track_write_beats[track_slot(id, AREA_OUTPUT)] == 0;
  $display(
      "[%0d] abort_points: decode: last HARQ write response of job %0d at %0d, %0d engine cycles",
      cycle, id, anchor, decode_cycles(jobs[id].code));
endtask

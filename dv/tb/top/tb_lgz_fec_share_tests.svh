// Work-queue share and deficit carry tests

// Hold the decoder with short jobs of one queue whose input is never translated. Six go at once,
// then one at a time until one stays queued, which takes the decoder's share of the 16 entries of
// the job table and at most two more. The decode jobs of one bucket hold at most 8 entries, so
// with a second queue the jobs alternate between the two queues.
task automatic hold_decoder(string test, int unsigned pasid, int unsigned wq,
                            ref int unsigned blockers[$], input int second_wq = -1);
  int unsigned id;
  logic [31:0] depth;
  logic [31:0] depth_second;
  code_t code;
  code = default_code(40);
  code.window = 16;
  code.half_iters = 2;
  blockers.delete();
  depth = 0;
  depth_second = 0;
  do begin
    id = submit(pasid, second_wq >= 0 && blockers.size() % 2 == 1 ? second_wq : wq, code,
                LLR_CODEWORD);
    for (
        longint unsigned page = jobs[id].in_va >> 12;
        page <= (jobs[id].in_va + jobs[id].in_len - 1) >> 12;
        page++
    )
    xlate.hold_page(pasid, page);
    blockers.push_back(id);
    if (blockers.size() < 6) continue;
    foreach (blockers[i]) wait_accepted(blockers[i]);
    repeat (150) @(posedge clk);
    apb.read(REG_WQ_DEPTH + 16 * wq, depth);
    if (second_wq >= 0) apb.read(REG_WQ_DEPTH + 16 * second_wq, depth_second);
  end while (depth[9:0] + depth_second[9:0] == 0 && blockers.size() < BLOCKERS_MAX);
  if (depth[9:0] + depth_second[9:0] == 0)
    fail($sformatf("%s: the decoder still takes jobs with %0d blocked", test, BLOCKERS_MAX));
  $display("[%0d] %s: decoder held by %0d jobs of queue %0d%s, %0d still queued", cycle, test,
           blockers.size(), wq, second_wq >= 0 ? $sformatf(" and %0d", second_wq) : "",
           depth[9:0] + depth_second[9:0]);
endtask


// Check that every job of a list is queued before the release
task automatic expect_depth(string test, int unsigned wq, int unsigned count);
  logic [31:0] depth;
  apb.read(REG_WQ_DEPTH + 16 * wq, depth);
  if (depth[9:0] != count)
    fail($sformatf(
         "%s: %0d jobs queued on work queue %0d before the release, expected %0d",
         test,
         depth[9:0],
         wq,
         count
         ));
endtask

// Share of the decoder between work queues of different weights.
//
// Queues 2, 3 and 4 are bound to the decoder with WRR weights 3, 1 and 0, and a weight of 0
// acts as 1. They queue 12, 5 and 5 jobs of two PASIDs each, with salt period 1, so that the
// buckets of every queue rotate at each of its dispatches while the queues compete. The jobs cost
// 94, 226 and 160 cycles, so that turns counted in cycles instead of dispatches would break the
// sequence. Everything waits while the decoder is held by jobs of queues 1 and 0, since one flow
// holds at most 8 places, and after the release queue 2 is the next non-empty queue whichever of
// the two was served last. The two PASIDs fall in different buckets of each queue, so that no
// bucket reaches its limit of 8 places and leaves its queue out of a turn. A queue keeps its turn for its weight
// in dispatches while it has jobs, and the next non-empty queue in index order then takes over.
// The testbench predicts from these rules the sequence of queues 2 to 4 (queue 1's queued jobs
// left out) and compares it with the order of the record writes. It also checks the share that
// follows from the rules: while all three are backlogged the turns run 3, 1, 1 in full, so after
// n dispatches each queue q has served n_q with |n_q - n w_q / W| <= w_q, W = 5. With the weights
// ignored the sequence breaks at the second dispatch and the share at the eighth, when queue 3
// has 3 instead of at most 2.6.
task automatic test_wrr_share();
  localparam int FIRST_WQ = 2;
  localparam int QUEUES = 3;
  int unsigned weights[QUEUES] = '{3, 1, 0};
  int unsigned counts[QUEUES] = '{12, 5, 5};
  int unsigned half_iters[QUEUES] = '{2, 6, 4};
  int unsigned effective[8];
  int unsigned flows[2] = '{PASID_A, PASID_B};
  int unsigned blockers[$];
  int unsigned ids[$];
  int unsigned order[$];
  int unsigned predicted[$];
  int left[8];
  int served[QUEUES];
  longint cycles[QUEUES];
  int total_weight;
  int current;
  int used;
  int dispatches;
  int worst;
  int unsigned id;
  code_t code;
  bit backlogged;
  bit matched;
  bit share_failed;

  bring_up();
  add_pasid(PASID_A, 8'h1C, 64);
  add_pasid(PASID_B, 8'h1C, 64);
  add_pasid(PASID_C, 8'h03, 64);
  total_weight = 0;
  foreach (effective[q]) effective[q] = 1;
  for (int q = 0; q < QUEUES; q++) begin
    setup_wq(FIRST_WQ + q, weights[q]);
    effective[FIRST_WQ+q] = weights[q] == 0 ? 1 : weights[q];
    total_weight += effective[FIRST_WQ+q];
  end
  apb.write(REG_SALT_PERIOD, 32'd1);
  portal.issue_percent = 100;
  $display("[%0d] wrr_share: weights %0d, %0d and %0d on queues %0d to %0d, salt period 1", cycle,
           weights[0], weights[1], weights[2], FIRST_WQ, FIRST_WQ + QUEUES - 1);

  // Check that the two PASIDs have buckets of their own in each queue
  for (int q = FIRST_WQ; q < FIRST_WQ + QUEUES; q++) begin
    if (bucket_of(flows[0], salt_after(q, 0)) == bucket_of(flows[1], salt_after(q, 0)))
      fail($sformatf("wrr_share: pasids %h and %h share bucket %0d of queue %0d", flows[0],
                     flows[1], bucket_of(flows[0], salt_after(q, 0)), q));
  end

  // Queue every job behind a held decoder
  hold_decoder("wrr_share", PASID_C, 1, blockers, 0);
  for (int q = 0; q < QUEUES; q++) begin
    for (int n = 0; n < counts[q]; n++) begin
      code = default_code(40);
      code.window = 16;
      code.half_iters = half_iters[q];
      ids.push_back(submit(flows[n%2], FIRST_WQ + q, code, LLR_CODEWORD));
    end
  end
  foreach (ids[i]) wait_accepted(ids[i]);
  for (int q = 0; q < QUEUES; q++) expect_depth("wrr_share", FIRST_WQ + q, counts[q]);
  $display("[%0d] wrr_share: %0d jobs queued, releasing the decoder", cycle, ids.size());
  xlate.release_pages();
  foreach (ids[i]) wait_job(ids[i]);
  foreach (blockers[i]) wait_job(blockers[i]);
  rank_by_dispatch("wrr_share", ids, order);

  // Predict the queue of each dispatch by the weighted round robin rules
  foreach (left[q]) left[q] = 0;
  for (int q = 0; q < QUEUES; q++) left[FIRST_WQ+q] = counts[q];
  current = 1;
  used = 0;
  for (int n = 0; n < ids.size(); n++) begin
    if (left[current] == 0 || used >= effective[current]) begin
      do current = (current + 1) % 8; while (left[current] == 0);
      used = 0;
    end
    predicted.push_back(current);
    left[current]--;
    used++;
  end

  // Compare the sequence of queues
  matched = order.size() == predicted.size();
  foreach (order[i]) begin
    if (i >= predicted.size()) break;
    if (jobs[order[i]].wq != predicted[i]) begin
      string seen_text;
      string expected_text;
      for (int j = 0; j < order.size() && j < i + 6; j++) begin
        seen_text = {seen_text, $sformatf(" %0d", jobs[order[j]].wq)};
        expected_text = {expected_text, $sformatf(" %0d", predicted[j])};
      end
      fail($sformatf(
           "wrr_share: dispatch %0d came from queue %0d, the weights give queue %0d (queues seen%s, expected%s)",
           i,
           jobs[order[i]].wq,
           predicted[i],
           seen_text,
           expected_text
           ));
      matched = 0;
      break;
    end
  end

  // Check each queue's share while all of them are backlogged
  for (int q = 0; q < QUEUES; q++) begin
    left[FIRST_WQ+q] = counts[q];
    served[q] = 0;
    cycles[q] = 0;
  end
  dispatches = 0;
  worst = 0;
  backlogged = 1;
  share_failed = 0;
  foreach (order[i]) begin
    int q;
    if (!backlogged) break;
    id = order[i];
    q  = jobs[id].wq - FIRST_WQ;
    served[q]++;
    cycles[q] += job_cost(id);
    left[jobs[id].wq]--;
    dispatches++;
    for (int r = 0; r < QUEUES; r++) begin
      int gap;
      gap = served[r] * total_weight - dispatches * effective[FIRST_WQ+r];
      if (gap < 0) gap = -gap;
      if (gap > worst) worst = gap;
      if (gap > effective[FIRST_WQ+r] * total_weight && !share_failed) begin
        share_failed = 1;
        fail($sformatf(
             "wrr_share: after %0d dispatches queue %0d has %0d, outside %0d * %0d / %0d +- %0d",
             dispatches,
             FIRST_WQ + r,
             served[r],
             dispatches,
             effective[FIRST_WQ+r],
             total_weight,
             effective[FIRST_WQ+r]
             ));
      end
      if (left[FIRST_WQ+r] == 0) backlogged = 0;
    end
  end
  $display("wrr_share: %0d dispatches with every queue backlogged, largest gap %0.2f dispatches",
           dispatches, real'(worst) / real'(total_weight));
  for (int q = 0; q < QUEUES; q++)
    $display(
        "wrr_share: queue %0d weight %0d had %0d dispatches, %0d cycles",
        FIRST_WQ + q,
        weights[q],
        served[q],
        cycles[q]
    );
  if (dispatches < 15) fail("wrr_share: fewer than 15 dispatches with every queue backlogged");
  if (matched) cover_hit("wrr_weighted_turns");
  finish_test();
endtask

// Dispatch order of one work queue by the deficit round robin rules, from a round that starts
// after bucket 0 and with each bucket's jobs in submission order
function automatic void predict_drr(int unsigned ids[$], int unsigned pasids[2], int buckets[2],
                                    int quantum, ref int unsigned predicted[$]);
  int unsigned waiting[64][$];
  longint deficit[64];
  int current;
  int pending;
  bit in_turn;
  int unsigned head;
  int cost;
  foreach (deficit[b]) deficit[b] = 0;
  foreach (ids[i]) begin
    for (int f = 0; f < 2; f++) begin
      if (jobs[ids[i]].pasid == pasids[f]) waiting[buckets[f]].push_back(ids[i]);
    end
  end
  pending = ids.size();
  predicted.delete();
  current = 0;
  in_turn = 0;
  while (pending > 0) begin
    // Start a turn at the next busy bucket above the current one, wrapping to the lowest
    if (!in_turn) begin
      for (int step = 1; step <= 64; step++) begin
        if (waiting[(current+step)%64].size() != 0) begin
          current = (current + step) % 64;
          break;
        end
      end
      deficit[current] += quantum;
      in_turn = 1;
    end

    // Serve the head job while the deficit covers it
    head = waiting[current][0];
    cost = job_cost(head);
    if (cost <= deficit[current]) begin
      predicted.push_back(head);
      void'(waiting[current].pop_front());
      deficit[current] -= cost;
      pending--;
      if (waiting[current].size() == 0) begin
        deficit[current] = 0;
        in_turn = 0;
      end
    end else in_turn = 0;
  end
endfunction

// Queue two flows behind a held decoder and compare their order with the rules
task automatic run_deficit_case(int unsigned wq, int quantum, int x_jobs, int x_half_iters,
                                int y_jobs, int y_half_iters);
  int unsigned pasids[2] = '{PASID_A, PASID_B};
  int buckets[2];
  int unsigned blockers[$];
  int unsigned ids[$];
  int unsigned order[$];
  int unsigned predicted[$];
  string seen_text;
  string expected_text;
  code_t code;
  int mismatch;
  int cost_x;
  int cost_y;

  foreach (pasids[f]) buckets[f] = bucket_of(pasids[f], salt_after(wq, 0));
  if (buckets[0] == buckets[1])
    fail($sformatf("deficit_carry: flows share bucket %0d", buckets[0]));
  setup_wq(wq, 1, 0, quantum);
  $display("[%0d] deficit_carry: queue %0d, quantum %0d", cycle, wq, quantum);
  $display("deficit_carry: X pasid %h bucket %0d, %0d jobs of H %0d", pasids[0], buckets[0],
           x_jobs, x_half_iters);
  $display("deficit_carry: Y pasid %h bucket %0d, %0d jobs of H %0d", pasids[1], buckets[1],
           y_jobs, y_half_iters);

  // Queue both flows behind a held decoder
  hold_decoder("deficit_carry", PASID_C, 1, blockers, 3);
  for (int n = 0; n < x_jobs + y_jobs; n++) begin
    code = default_code(40);
    code.window = 16;
    code.half_iters = n < x_jobs ? x_half_iters : y_half_iters;
    ids.push_back(submit(pasids[n>=x_jobs], wq, code, LLR_CODEWORD));
  end
  foreach (ids[i]) wait_accepted(ids[i]);
  expect_depth("deficit_carry", wq, x_jobs + y_jobs);
  cost_x = job_cost(ids[0]);
  cost_y = job_cost(ids[x_jobs]);
  $display("[%0d] deficit_carry: job cost X %0d Y %0d, releasing the decoder", cycle, cost_x,
           cost_y);
  xlate.release_pages();
  foreach (ids[i]) wait_job(ids[i]);
  foreach (blockers[i]) wait_job(blockers[i]);

  // Compare the flows' order with the prediction
  rank_by_dispatch("deficit_carry", ids, order);
  predict_drr(ids, pasids, buckets, quantum, predicted);
  mismatch = -1;
  foreach (predicted[i]) begin
    expected_text = {expected_text, jobs[predicted[i]].pasid == pasids[0] ? "X" : "Y"};
    if (i < order.size()) begin
      seen_text = {seen_text, jobs[order[i]].pasid == pasids[0] ? "X" : "Y"};
      if (mismatch < 0 && order[i] != predicted[i]) mismatch = i;
    end
  end
  $display("deficit_carry: queue %0d order seen     %s", wq, seen_text);
  $display("deficit_carry: queue %0d order expected %s", wq, expected_text);
  if (mismatch >= 0 || order.size() != predicted.size())
    fail($sformatf(
         "deficit_carry: queue %0d dispatch %0d was job %0d, the deficit rules give job %0d",
         wq,
         mismatch,
         mismatch >= 0 ? order[mismatch] : 0,
         mismatch >= 0 ? predicted[mismatch] : 0
         ));
  else cover_hit($sformatf("deficit_carry_quantum_%0d", quantum));
endtask

// Order decided by the deficit carried between turns.
//
// Two flows X and Y of one work queue, in different buckets, queue all their jobs behind a held
// decoder, and the testbench predicts their dispatch order by the deficit round robin rules of the
// scheduler specification, with each job's cost from the reference model's cost function. On
// queue 0 with a quantum of 300, X queues 5 jobs of cost 160 (K=40, W=16, H=4) and Y 9 of cost 94
// (H=2). X's first turn serves one job and carries 140, so its later turns hold 440 and 420 and
// serve two jobs each, while Y serves three a turn: X Y Y Y X X Y Y Y X X Y Y Y. A scheduler that
// drops the carried deficit serves X one job a turn and differs at X's second turn. On queue 2
// with a quantum of 100, X queues 3 jobs of cost 226 (H=6), more than the quantum, and Y 6 of cost
// 94. X must carry its deficit through three turns for each job while Y serves one job a turn,
// and without the carry X never runs, so the test ends on the watchdog.
task automatic test_deficit_carry();
  bring_up();
  add_pasid(PASID_A, 8'h05, 64);
  add_pasid(PASID_B, 8'h05, 64);
  add_pasid(PASID_C, 8'h0A, 64);
  portal.issue_percent = 100;
  run_deficit_case(0, 300, 5, 4, 9, 2);
  run_deficit_case(2, 100, 3, 6, 6, 2);
  finish_test();
endtask

// Share of encoder time between small-matrix copy jobs and K=6144 jobs.
//
// Eight PASIDs in eight buckets of encoder work queue 4 are backlogged with a quantum of 1,100
// cycles. Two send 80 K=40 jobs with E=5,000 and two send 130 with E=640, all with Ncb=192, which
// the rate matcher serves with a linear copy (cost function 152 and 83 cycles), and four send 14
// K=6144 rate-1/3 jobs (1,058 cycles). While the encoder is never idle, the time from one encode
// record to the next is the encoder time of the later job. Over the records that land after
// every PASID's first dispatch and before the first PASID's last dispatch, each PASID's share of
// encoder time must lie within 25% of 1/8, and Jain's index of the eight shares must be at least
// 0.95. An E=640 copy job costs 16 cycles by the release 1.0 function, several times less than
// its encoder time, so its PASIDs would take more than their share.
task automatic test_enc_cost_share();
  localparam int QUANTUM = 1100;
  localparam int WQ = 4;
  int counts[8] = '{80, 80, 130, 130, 14, 14, 14, 14};
  int sizes[8] = '{5000, 5000, 640, 640, 0, 0, 0, 0};
  int unsigned pasids[8];
  int unsigned rows_used[int unsigned];
  int unsigned buckets_used[int];
  int unsigned ids[$];
  int unsigned order[$];
  int unsigned first_of[8];
  int unsigned last_of[8];
  int unsigned pasid_index[int unsigned];
  longint time_of[8];
  int unsigned jobs_of[8];
  longint start;
  longint stop;
  longint total;
  int unsigned candidate;
  int unsigned way;
  int unsigned posted;
  real share;
  real sum;
  real sum_sq;
  real jain;
  code_t code;

  bring_up();
  setup_enc_wq(WQ, 1, 0, QUANTUM);

  // Pick eight PASIDs in distinct buckets of the queue's first salt, each in a free table row
  candidate = 20'h0_5000;
  for (int p = 0; p < 8; p++) begin
    while (buckets_used.exists(bucket_of(candidate, salt_after(WQ, 0)))) candidate++;
    buckets_used[bucket_of(candidate, salt_after(WQ, 0))] = 1;
    way = 0;
    while (rows_used.exists(pasid_set(candidate) * 4 + way)) way++;
    rows_used[pasid_set(candidate)*4+way] = 1;
    pasids[p] = candidate;
    pasid_index[candidate] = p;
    add_pasid(candidate, 8'h10, 200, way, 0, 8'h04);
    candidate++;
  end
  portal.issue_percent = 100;

  // Interleave the submissions, so that every PASID is backlogged early
  $display(
      "[%0d] enc_cost_share: copy jobs E=5000 on pasids %h %h, E=640 on %h %h, K=6144 on %h %h %h %h",
      cycle, pasids[0], pasids[1], pasids[2], pasids[3], pasids[4], pasids[5], pasids[6],
      pasids[7]);
  posted = 0;
  for (int round = 0; posted < 476; round++) begin
    for (int p = 0; p < 8; p++) begin
      if (round >= counts[p]) continue;
      if (sizes[p] != 0) begin
        code = enc_code(40);
        code.ncb = 192;
        code.e = sizes[p];
      end else code = enc_code(6144);
      ids.push_back(submit_encode(pasids[p], WQ, code));
      if (round == 0) first_of[p] = ids[$];
      last_of[p] = ids[$];
      posted++;
    end
  end
  wait_all_done();

  // Take the encoder time of each record while every PASID still had queued jobs
  start = 0;
  stop  = 0;
  for (int p = 0; p < 8; p++) begin
    if (jobs[first_of[p]].dispatch_cycle > start) start = jobs[first_of[p]].dispatch_cycle;
    if (stop == 0 || jobs[last_of[p]].dispatch_cycle < stop) stop = jobs[last_of[p]].dispatch_cycle;
  end
  foreach (ids[i]) order.push_back(ids[i]);
  order.sort() with (jobs[item].record_cycle);
  total = 0;
  for (int i = 1; i < order.size(); i++) begin
    int p;
    if (jobs[order[i-1]].record_cycle < start || jobs[order[i]].record_cycle > stop) continue;
    p = pasid_index[jobs[order[i]].pasid];
    time_of[p] += jobs[order[i]].record_cycle - jobs[order[i-1]].record_cycle;
    jobs_of[p]++;
    total += jobs[order[i]].record_cycle - jobs[order[i-1]].record_cycle;
  end
  if (total == 0) begin
    fail($sformatf("enc_cost_share: no record between cycle %0d and %0d", start, stop));
    finish_test();
    return;
  end

  sum = 0;
  sum_sq = 0;
  for (int p = 0; p < 8; p++) begin
    share = real'(time_of[p]) / real'(total);
    sum += share;
    sum_sq += share * share;
    $display(
        "[%0d] enc_cost_share: pasid %h (%s): %0d jobs, %0d encoder cycles, share %0.4f, %0.1f cycles per job",
        cycle, pasids[p], sizes[p] != 0 ? $sformatf("copy E=%0d", sizes[p]) : "K=6144", jobs_of[p],
        time_of[p], share, jobs_of[p] ? real'(time_of[p]) / jobs_of[p] : 0.0);
    if (share < 0.75 / 8.0 || share > 1.25 / 8.0)
      fail($sformatf(
           "enc_cost_share: pasid %h has %0.4f of the encoder time, outside 1/8 +- 25%%",
           pasids[p],
           share
           ));
  end
  jain = sum * sum / (8.0 * sum_sq);
  $display(
      "[%0d] enc_cost_share: cycles %0d to %0d, Jain's index of encoder time %0.4f (target 0.95)",
      cycle, start, stop, jain);
  if (jain < 0.95) fail($sformatf("enc_cost_share: Jain's index %0.4f is below 0.95", jain));
  finish_test();
endtask

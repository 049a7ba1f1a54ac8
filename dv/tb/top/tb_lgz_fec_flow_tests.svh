// Per-flow place limit tests

// A sample counts the watched flow's jobs that were accepted at least PLACE_ACCEPT_LAG cycles
// before WQ_DEPTH was read and have no record yet, less the depth. A job in the store, or one whose
// record has landed, is not counted, so the figure never exceeds the places that the flow holds,
// and a sample above the limit is a real violation.
localparam int PLACE_SAMPLE_CYCLES = 20;
localparam int PLACE_ACCEPT_LAG = 8;

// Cycles after the last of four writes by which the other flow's jobs must have left their work
// queue. A dispatch takes at most nine cycles, so only a decoder closed to that flow misses it.
localparam int OTHER_FLOW_WAIT = 600;

string place_test;
int unsigned place_pasid;
int unsigned place_wq;
int unsigned place_ids[$];
bit place_watch[8];
bit place_sampling;
bit place_running;
int unsigned place_depth[8];
longint place_read_cycle[8];
int place_last;
int place_worst;
longint place_worst_cycle;
int place_phase_max;
int unsigned place_samples;
int unsigned place_over;

// Count the watched flow's places at one sample
task automatic sample_flow_places();
  logic [31:0] depth;
  longint read_from;
  int open;
  int held;
  read_from = cycle;
  apb.read(REG_WQ_DEPTH + 16 * place_wq, depth);
  place_depth[place_wq] = depth[9:0];
  place_read_cycle[place_wq] = read_from;
  open = 0;
  foreach (place_ids[i]) begin
    if (jobs[place_ids[i]].state == JOB_ACCEPTED &&
          jobs[place_ids[i]].accept_cycle + PLACE_ACCEPT_LAG <= read_from)
      open++;
  end
  held = open > int'(depth[9:0]) ? open - int'(depth[9:0]) : 0;
  place_samples++;
  if (held > place_phase_max) place_phase_max = held;
  if (held > place_worst) begin
    place_worst = held;
    place_worst_cycle = read_from;
  end
  if (held > BUCKET_HOLD_MAX) begin
    if (place_over == 0)
      fail($sformatf(
           "%s: cycle %0d, pasid %h holds at least %0d places (%0d jobs out of work queue %0d without a record), above the limit of %0d",
           place_test,
           read_from,
           place_pasid,
           held,
           open,
           place_wq,
           BUCKET_HOLD_MAX
           ));
    place_over++;
  end
  if (held != place_last)
    $display("[%0d] %s: pasid %h holds at least %0d places, %0d jobs queued on work queue %0d",
             read_from, place_test, place_pasid, held, depth[9:0], place_wq);
  place_last = held;
endtask

// Sample the watched flow and the depth of every other watched work queue
task automatic sample_places();
  logic [31:0] depth;
  longint start;
  longint read_from;
  place_running = 1;
  while (place_sampling) begin
    start = cycle;
    sample_flow_places();
    for (int q = 0; q < 8; q++) begin
      if (!place_watch[q] || q == place_wq) continue;
      read_from = cycle;
      apb.read(REG_WQ_DEPTH + 16 * q, depth);
      place_depth[q] = depth[9:0];
      place_read_cycle[q] = read_from;
    end
    while (cycle - start < PLACE_SAMPLE_CYCLES) @(posedge clk);
  end
  place_running = 0;
endtask

// Start sampling one flow's places
task automatic start_places(string test, int unsigned pasid, int unsigned wq,
                            logic [7:0] watched);
  place_test = test;
  place_pasid = pasid;
  place_wq = wq;
  place_ids.delete();
  foreach (place_watch[q]) begin
    place_watch[q] = watched[q] || q == wq;
    place_depth[q] = 0;
    place_read_cycle[q] = -1;
  end
  place_last = 0;
  place_worst = 0;
  place_worst_cycle = 0;
  place_phase_max = 0;
  place_samples = 0;
  place_over = 0;
  place_sampling = 1;
  fork
    sample_places();
  join_none
  $display("[%0d] %s: sampling the places of pasid %h on work queue %0d every %0d cycles", cycle,
           test, pasid, wq, PLACE_SAMPLE_CYCLES);
endtask

// Stop sampling and report the worst sample
task automatic stop_places();
  place_sampling = 0;
  while (place_running) @(posedge clk);
  $display(
      "[%0d] %s: %0d samples, at most %0d places held by pasid %h (cycle %0d), %0d samples above %0d",
      cycle, place_test, place_samples, place_worst, place_pasid, place_worst_cycle, place_over,
      BUCKET_HOLD_MAX);
endtask

// Wait for a sample that shows a work queue's depth, read late enough to count every job
// accepted before the call
task automatic wait_queued(int unsigned wq, int unsigned count, int unsigned limit,
                           output bit reached);
  longint start;
  start = cycle;
  reached = 0;
  while (!reached && cycle - start < limit) begin
    @(posedge clk);
    reached = place_read_cycle[wq] >= start + PLACE_ACCEPT_LAG && place_depth[wq] == count;
  end
endtask

// Wait until a sample taken now or later is known
task automatic next_sample(int unsigned wq);
  longint start;
  start = cycle;
  while (place_read_cycle[wq] < start) @(posedge clk);
endtask

function automatic code_t long_flow_code();
  code_t code;
  code = default_code(6144);
  code.half_iters = 16;
  code.window = 64;
  return code;
endfunction

function automatic code_t short_flow_code();
  code_t code;
  code = default_code(40);
  code.half_iters = 2;
  code.window = 16;
  return code;
endfunction

// Submit short jobs and wait until each is accepted
task automatic submit_flow(int unsigned count, int unsigned pasid, int unsigned wq,
                           ref int unsigned ids[$], input bit watched = 1);
  int unsigned id;
  for (int n = 0; n < count; n++) begin
    id = submit(pasid, wq, short_flow_code(), LLR_CODEWORD);
    ids.push_back(id);
    if (watched) place_ids.push_back(id);
  end
  foreach (ids[n]) wait_accepted(ids[n]);
endtask

// Submit the other flow's four jobs and require them out of their work queue in time
task automatic other_flow_progress(int unsigned pasid, int unsigned wq, ref int unsigned ids[$]);
  bit reached;
  $display("[%0d] %s: 4 jobs of pasid %h on work queue %0d", cycle, place_test, pasid, wq);
  submit_flow(4, pasid, wq, ids, 0);
  wait_queued(wq, 0, OTHER_FLOW_WAIT, reached);
  if (!reached)
    fail($sformatf(
         "%s: cycle %0d, work queue %0d still holds %0d of pasid %h's 4 jobs %0d cycles after their writes were accepted",
         place_test,
         cycle,
         wq,
         place_depth[wq],
         pasid,
         OTHER_FLOW_WAIT
         ));
  else $display("[%0d] %s: the 4 jobs of pasid %h left work queue %0d", cycle, place_test, pasid, wq);
endtask

// Require that the watched flow reached its limit while its long job ran, so that the bound was
// put to the test
task automatic expect_limit_reached(string phase);
  if (place_phase_max < BUCKET_HOLD_MAX)
    fail($sformatf(
         "%s: %s, pasid %h held at most %0d places, so the limit of %0d was never reached",
         place_test,
         phase,
         place_pasid,
         place_phase_max,
         BUCKET_HOLD_MAX
         ));
  else
    $display("[%0d] %s: %s, pasid %h reached %0d places", cycle, place_test, phase, place_pasid,
             place_phase_max);
endtask

// With two pipelines, require every record of the other flow before the long job's
task automatic expect_other_first(int unsigned ids[$], int unsigned long_id);
  longint last;
  last = 0;
  foreach (ids[n]) if (jobs[ids[n]].record_cycle > last) last = jobs[ids[n]].record_cycle;
  $display("[%0d] %s: last record of the other flow at %0d, long job %0d's record at %0d", cycle,
           place_test, last, long_id, jobs[long_id].record_cycle);
  if (DEC_NUM > 1 && last >= jobs[long_id].record_cycle)
    fail($sformatf(
         "%s: the other flow's last record at %0d came after long job %0d's at %0d with two pipelines",
         place_test,
         last,
         long_id,
         jobs[long_id].record_cycle
         ));
endtask

// Start the long job of the watched flow and wait for its input
task automatic start_long_job(output int unsigned long_id);
  long_id = submit(place_pasid, place_wq, long_flow_code(), LLR_RANDOM);
  place_ids.push_back(long_id);
  wait_started(long_id);
  $display("[%0d] %s: long job %0d (K 6144, H 16, W 64) reads its input", cycle, place_test,
           long_id);
endtask

// One flow, a salt step at every dispatch.
//
// Pasid a on work queue 0 runs a long decode, then submits 7 short jobs, and 13 more once they
// have all left the store. Every dispatch moves a's hash, but a may hold at most 8 places, so the
// 13 stay queued until the long job retires. Pasid b's 4 jobs on work queue 1 then take places
// that a leaves open.
task automatic test_flow_share_salt();
  int unsigned long_id;
  int unsigned ids_a[$];
  int unsigned ids_b[$];
  bit reached;
  bring_up();
  add_pasid(PASID_A, 8'h01, 200);
  add_pasid(PASID_B, 8'h02, 200);
  apb.write(REG_SALT_PERIOD, 32'd1);
  portal.issue_percent = 100;
  start_places("flow_share_salt", PASID_A, 0, 8'h02);

  // Fill the flow's places behind its long job
  start_long_job(long_id);
  $display("[%0d] flow_share_salt: 7 short jobs of pasid %h", cycle, PASID_A);
  submit_flow(7, PASID_A, 0, ids_a);
  wait_queued(0, 0, 3000, reached);
  if (!reached)
    fail($sformatf(
         "flow_share_salt: cycle %0d, work queue 0 still holds %0d of the first 8 jobs",
         cycle,
         place_depth[0]
         ));
  repeat (200) @(posedge clk);
  $display("[%0d] flow_share_salt: 13 more short jobs of pasid %h, expecting all 13 queued",
           cycle, PASID_A);
  submit_flow(13, PASID_A, 0, ids_a);
  repeat (300) @(posedge clk);

  // Let the other flow in
  other_flow_progress(PASID_B, 1, ids_b);
  next_sample(0);
  $display("[%0d] flow_share_salt: %0d jobs of pasid %h still queued on work queue 0", cycle,
           place_depth[0], PASID_A);
  wait_job(long_id);
  expect_limit_reached("before the long job's record");
  wait_all_done();
  stop_places();
  expect_other_first(ids_b, long_id);
  finish_test();
endtask

// Rotations while the flow has jobs queued in its old bucket.
//
// Pasid a on work queue 0 holds 8 places behind its long job, with salt period 1. It queues a
// second long job and 3 short jobs, which wait in its bucket. Another pasid c of work queue 0 in
// another bucket then gets one or two jobs dispatched, each a salt step, until a's hash has moved.
// a's next 6 jobs are parked on its flow list and spliced onto the new bucket when the last job of
// the old one leaves after the first long job retires. The places that a held move with it at
// every step, so it never holds more than 8, and 2 of the parked jobs wait while the second long
// job runs. Pasid b's 4 jobs on work queue 1 leave their queue meanwhile.
task automatic test_flow_share_splice();
  int unsigned long_id;
  int unsigned second_id;
  int unsigned ids_a[$];
  int unsigned ids_b[$];
  int unsigned ids_c[$];
  bit set_used[64];
  int unsigned flow_c;
  int unsigned candidate;
  int unsigned steps;
  int unsigned accepted_wq0;
  int unsigned queued;
  int old_bucket;
  int rotations;
  bit reached;
  bit clear;
  bring_up();
  add_pasid(PASID_A, 8'h01, 200);
  add_pasid(PASID_B, 8'h02, 200);
  set_used[pasid_set(PASID_A)] = 1;
  set_used[pasid_set(PASID_B)] = 1;
  apb.write(REG_SALT_PERIOD, 32'd1);
  portal.issue_percent = 100;
  start_places("flow_share_splice", PASID_A, 0, 8'h02);

  // Fill the flow's places behind its long job
  start_long_job(long_id);
  $display("[%0d] flow_share_splice: 7 short jobs of pasid %h", cycle, PASID_A);
  submit_flow(7, PASID_A, 0, ids_a);
  wait_queued(0, 0, 3000, reached);
  if (!reached)
    fail($sformatf(
         "flow_share_splice: cycle %0d, work queue 0 still holds %0d of the first 8 jobs",
         cycle,
         place_depth[0]
         ));
  repeat (100) @(posedge clk);

  // Queue a second long job and 3 short jobs in the flow's bucket
  next_sample(0);
  steps = place_ids.size() - place_depth[0];
  old_bucket = bucket_of(PASID_A, salt_after(0, steps));
  $display(
      "[%0d] flow_share_splice: %0d dispatches from work queue 0, second long job and 3 short jobs of pasid %h for bucket %0d",
      cycle, steps, PASID_A, old_bucket);
  second_id = submit(PASID_A, 0, long_flow_code(), LLR_RANDOM);
  place_ids.push_back(second_id);
  ids_a.push_back(second_id);
  submit_flow(3, PASID_A, 0, ids_a);
  repeat (100) @(posedge clk);
  next_sample(0);
  $display("[%0d] flow_share_splice: %0d jobs queued on work queue 0, expecting 4", cycle,
           place_depth[0]);

  // Step the salt with another flow of the work queue until the flow's hash moves
  next_sample(0);
  accepted_wq0 = place_ids.size();
  steps = accepted_wq0 - place_depth[0];
  rotations = 0;
  for (int n = 1; n <= 3 && rotations == 0; n++)
    if (bucket_of(PASID_A, salt_after(0, steps + n)) != old_bucket) rotations = n;
  flow_c = 0;
  candidate = 20'h0_0101;
  for (int n = 0; n < 4096 && flow_c == 0 && rotations != 0; n++) begin
    candidate = (candidate + 20'h0_3391) & 20'hF_FFFF;
    if (set_used[pasid_set(candidate)]) continue;
    clear = 1;
    for (int r = 0; r < rotations; r++)
      if (bucket_of(candidate, salt_after(0, steps + r)) == old_bucket) clear = 0;
    if (clear) flow_c = candidate;
  end
  if (flow_c == 0) begin
    fail("flow_share_splice: no salt step within 3 that moves pasid a, or no pasid c to make it");
    stop_places();
    finish_test();
    return;
  end
  add_pasid(flow_c, 8'h01, 200);
  $display(
      "[%0d] flow_share_splice: %0d job(s) of pasid %h step the salt of work queue 0 from step %0d, moving pasid %h from bucket %0d to %0d",
      cycle, rotations, flow_c, steps, PASID_A, old_bucket, bucket_of(PASID_A, salt_after(
                                                                      0, steps + rotations)));
  for (int r = 0; r < rotations; r++) begin
    next_sample(0);
    queued = place_depth[0];
    submit_flow(1, flow_c, 0, ids_c, 0);
    wait_queued(0, queued, 1000, reached);
    if (!reached)
      fail($sformatf(
           "flow_share_splice: cycle %0d, pasid %h's job %0d not dispatched, %0d jobs queued on work queue 0",
           cycle,
           flow_c,
           ids_c[$],
           place_depth[0]
           ));
    repeat (40) @(posedge clk);
  end

  // Park the flow's next jobs behind its queued ones
  $display("[%0d] flow_share_splice: 6 short jobs of pasid %h, parked for bucket %0d", cycle,
           PASID_A, bucket_of(PASID_A, salt_after(0, steps + rotations)));
  submit_flow(6, PASID_A, 0, ids_a);
  repeat (100) @(posedge clk);
  next_sample(0);
  $display("[%0d] flow_share_splice: %0d jobs queued on work queue 0, expecting 10", cycle,
           place_depth[0]);
  other_flow_progress(PASID_B, 1, ids_b);
  wait_job(long_id);
  expect_limit_reached("before the first long job's record");

  // Follow the splice while the second long job runs
  place_phase_max = 0;
  $display("[%0d] flow_share_splice: first long job retired, second long job %0d next", cycle,
           second_id);
  wait_started(second_id);
  for (int n = 0; n < BUCKET_HOLD_MAX - 1; n++) wait_job(ids_a[n]);
  repeat (300) @(posedge clk);
  next_sample(0);
  $display(
      "[%0d] flow_share_splice: %0d jobs queued on work queue 0 while job %0d runs, expecting 2",
      cycle, place_depth[0], second_id);
  wait_job(second_id);
  expect_limit_reached("after the splice, before the second long job's record");
  wait_all_done();
  stop_places();
  expect_other_first(ids_b, long_id);
  finish_test();
endtask

// Salt period 3 and three bursts.
//
// Pasid a on work queue 0 runs a long decode and submits 4 short jobs, then 6 as soon as those
// have left the store, so that a reaches its limit with jobs queued across a salt step, then 8
// more 100 cycles later, which are parked or queued behind them. Pasid b's 4 jobs on work queue 1
// follow. a may hold at most 8 places throughout.
task automatic test_flow_share_period();
  int unsigned long_id;
  int unsigned ids_a[$];
  int unsigned ids_b[$];
  bit reached;
  bring_up();
  add_pasid(PASID_A, 8'h01, 200);
  add_pasid(PASID_B, 8'h02, 200);
  apb.write(REG_SALT_PERIOD, 32'd3);
  portal.issue_percent = 100;
  start_places("flow_share_period", PASID_A, 0, 8'h02);

  // Submit the flow's three bursts
  start_long_job(long_id);
  $display("[%0d] flow_share_period: first burst, 4 short jobs of pasid %h", cycle, PASID_A);
  submit_flow(4, PASID_A, 0, ids_a);
  wait_queued(0, 0, 3000, reached);
  if (!reached)
    fail($sformatf(
         "flow_share_period: cycle %0d, work queue 0 still holds %0d of the first 5 jobs",
         cycle,
         place_depth[0]
         ));
  $display("[%0d] flow_share_period: second burst, 6 short jobs of pasid %h", cycle, PASID_A);
  submit_flow(6, PASID_A, 0, ids_a);
  repeat (100) @(posedge clk);
  $display("[%0d] flow_share_period: third burst, 8 short jobs of pasid %h", cycle, PASID_A);
  submit_flow(8, PASID_A, 0, ids_a);
  repeat (300) @(posedge clk);
  next_sample(0);
  $display("[%0d] flow_share_period: %0d jobs queued on work queue 0, expecting 11", cycle,
           place_depth[0]);

  // Let the other flow in
  other_flow_progress(PASID_B, 1, ids_b);
  wait_job(long_id);
  expect_limit_reached("before the long job's record");
  wait_all_done();
  stop_places();
  expect_other_first(ids_b, long_id);
  finish_test();
endtask

// Find a PASID in a free table set whose bucket of work queue 0 at each of the given salt steps
// is, or is not, the one asked for
function automatic int unsigned flow_candidate(ref bit set_used[64], input int bucket,
                                               input bit same_bucket, input int unsigned first_step,
                                               input int unsigned steps);
  int unsigned candidate;
  bit fits;
  candidate = 20'h0_0101;
  for (int n = 0; n < 4096; n++) begin
    candidate = (candidate + 20'h0_3391) & 20'hF_FFFF;
    if (set_used[pasid_set(candidate)]) continue;
    fits = 1;
    for (int s = 0; s < steps; s++)
      if ((bucket_of(candidate, salt_after(0, first_step + s)) == bucket) != same_bucket) fits = 0;
    if (!fits) continue;
    set_used[pasid_set(candidate)] = 1;
    return candidate;
  end
  return 0;
endfunction

// Two PASIDs of one work queue in one bucket, after the first has moved at every job.
//
// With salt period 1, pasid a on work queue 0 submits a long job and 7 short jobs one at a time,
// each after the last has left the store, so each goes straight to the bucket of the salt of its
// enqueue and a's places move with it. a's 8 places are then counted in the bucket of its eighth
// job, and the salt is frozen with a period of 0. Pasid d, whose hash falls in that bucket, submits
// 3 jobs, which must wait until a's long job retires, because the bucket is at its limit. Pasid e
// in another bucket submits 2 jobs one at a time, and pasid f, in a bucket that a has left, 3 jobs
// at once. Both leave at once, since the work queue serves its other buckets and a bucket that a
// left keeps none of a's places.
task automatic test_flow_share_collide();
  int unsigned long_id;
  int unsigned ids_a[$];
  int unsigned ids_d[$];
  int unsigned ids_e[$];
  int unsigned ids_f[$];
  bit set_used[64];
  int unsigned flow_d;
  int unsigned flow_e;
  int unsigned flow_f;
  int unsigned steps;
  int unsigned early;
  int shared_bucket;
  int left_bucket;
  longint last_other;
  bit reached;
  bring_up();
  add_pasid(PASID_A, 8'h01, 200);
  set_used[pasid_set(PASID_A)] = 1;
  apb.write(REG_SALT_PERIOD, 32'd1);
  portal.issue_percent = 100;
  start_places("flow_share_collide", PASID_A, 0, 8'h00);

  // Move the flow to a new bucket at each of its jobs
  start_long_job(long_id);
  for (int n = 0; n < BUCKET_HOLD_MAX - 1; n++) begin
    submit_flow(1, PASID_A, 0, ids_a);
    wait_queued(0, 0, 1000, reached);
    if (!reached)
      fail($sformatf(
           "flow_share_collide: cycle %0d, short job %0d of pasid %h not dispatched, %0d queued",
           cycle,
           ids_a[$],
           PASID_A,
           place_depth[0]
           ));
  end
  repeat (100) @(posedge clk);
  next_sample(0);
  steps = place_ids.size() - place_depth[0];
  apb.write(REG_SALT_PERIOD, 32'd0);
  shared_bucket = bucket_of(PASID_A, salt_after(0, BUCKET_HOLD_MAX - 1));
  left_bucket = shared_bucket;
  for (int k = BUCKET_HOLD_MAX - 2; k >= 0 && left_bucket == shared_bucket; k--)
    left_bucket = bucket_of(PASID_A, salt_after(0, k));
  $display(
      "[%0d] flow_share_collide: %0d dispatches from work queue 0, salt frozen, pasid %h's places in bucket %0d, bucket %0d left",
      cycle, steps, PASID_A, shared_bucket, left_bucket);
  if (steps != BUCKET_HOLD_MAX)
    fail($sformatf(
         "flow_share_collide: %0d dispatches from work queue 0 before the shared bucket, expected %0d",
         steps,
         BUCKET_HOLD_MAX
         ));

  // Queue the colliding flow behind the full bucket
  flow_d = flow_candidate(set_used, shared_bucket, 1, steps, 1);
  flow_f = flow_candidate(set_used, left_bucket, 1, steps, 1);
  flow_e = 0;
  while (flow_e == 0 || bucket_of(flow_e, salt_after(0, steps)) == left_bucket) begin
    flow_e = flow_candidate(set_used, shared_bucket, 0, steps, 1);
    if (flow_e == 0) break;
  end
  if (flow_d == 0 || flow_e == 0 || flow_f == 0 || left_bucket == shared_bucket) begin
    fail("flow_share_collide: no pasid for the shared bucket, the left bucket or another bucket");
    stop_places();
    finish_test();
    return;
  end
  add_pasid(flow_d, 8'h01, 200);
  add_pasid(flow_e, 8'h01, 200);
  add_pasid(flow_f, 8'h01, 200);
  $display("[%0d] flow_share_collide: 3 jobs of pasid %h in bucket %0d", cycle, flow_d,
           shared_bucket);
  submit_flow(3, flow_d, 0, ids_d, 0);

  // Serve the work queue's other buckets meanwhile
  $display("[%0d] flow_share_collide: 2 jobs of pasid %h in bucket %0d", cycle, flow_e, bucket_of(
           flow_e, salt_after(0, steps)));
  for (int n = 0; n < 2; n++) begin
    submit_flow(1, flow_e, 0, ids_e, 0);
    wait_queued(0, 3, OTHER_FLOW_WAIT, reached);
    if (!reached)
      fail($sformatf(
           "flow_share_collide: cycle %0d, %0d jobs queued on work queue 0, expected pasid %h's 3 alone, %0d cycles after pasid %h's job %0d",
           cycle,
           place_depth[0],
           flow_d,
           OTHER_FLOW_WAIT,
           flow_e,
           ids_e[$]
           ));
  end
  $display("[%0d] flow_share_collide: 3 jobs of pasid %h in bucket %0d, which pasid %h left", cycle,
           flow_f, left_bucket, PASID_A);
  submit_flow(3, flow_f, 0, ids_f, 0);
  wait_queued(0, 3, OTHER_FLOW_WAIT, reached);
  if (!reached)
    fail($sformatf(
         "flow_share_collide: cycle %0d, %0d jobs queued on work queue 0, expected pasid %h's 3 alone, %0d cycles after pasid %h's 3 jobs in the bucket that pasid %h left",
         cycle,
         place_depth[0],
         flow_d,
         OTHER_FLOW_WAIT,
         flow_f,
         PASID_A
         ));

  // Require the shared bucket closed until the long job retires
  early = 0;
  while (jobs[long_id].state != JOB_DONE) begin
    next_sample(0);
    if (jobs[long_id].state != JOB_DONE && place_depth[0] != 3) begin
      if (early == 0)
        fail($sformatf(
             "flow_share_collide: cycle %0d, %0d jobs queued on work queue 0 while long job %0d runs, expected pasid %h's 3 held by the shared bucket's limit",
             place_read_cycle[0],
             place_depth[0],
             long_id,
             flow_d
             ));
      early++;
    end
  end
  $display(
      "[%0d] flow_share_collide: long job %0d retired, %0d samples with the shared bucket open early",
      cycle, long_id, early);
  expect_limit_reached("before the long job's record");
  wait_all_done();
  stop_places();

  // With two pipelines, the other buckets' jobs end before the long job
  last_other = 0;
  foreach (ids_e[n])
    if (jobs[ids_e[n]].record_cycle > last_other) last_other = jobs[ids_e[n]].record_cycle;
  foreach (ids_f[n])
    if (jobs[ids_f[n]].record_cycle > last_other) last_other = jobs[ids_f[n]].record_cycle;
  if (DEC_NUM > 1 && last_other >= jobs[long_id].record_cycle)
    fail($sformatf(
         "flow_share_collide: the last record of pasids %h and %h at %0d came after long job %0d's at %0d with two pipelines",
         flow_e,
         flow_f,
         last_other,
         long_id,
         jobs[long_id].record_cycle
         ));
  foreach (ids_d[n]) begin
    if (jobs[ids_d[n]].record_cycle <= jobs[long_id].record_cycle)
      fail($sformatf(
           "flow_share_collide: pasid %h's job %0d has its record at %0d, before long job %0d's at %0d",
           flow_d,
           ids_d[n],
           jobs[ids_d[n]].record_cycle,
           long_id,
           jobs[long_id].record_cycle
           ));
  end
  finish_test();
endtask

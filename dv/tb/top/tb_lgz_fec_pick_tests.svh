// Decoder pipeline choice tests

// Host latencies of these tests, which the latency bound below counts
localparam int PICK_MEM_LATENCY = 20;
localparam int PICK_XLATE_LATENCY = 30;

// Bound from the portal write of a short job to its record, when it has a pipeline to itself.
// A K=40 job (H=2, W=16) costs 94 decoder cycles by the cost function (4 + 2 x (5 + 28) + 24).
// Its input, output and record take at most six translations and three memory round trips, each
// within the latencies above, so the host and the decode account for under 400 cycles. The
// remaining 600 cycles are left to the block's fixed latencies. A job started behind the long
// decode of these tests would wait 2,000 cycles or more.
localparam int PICK_SHORT_BOUND = 1000;

// Bound from the portal write of a job that a pipeline can take at once to its first input read.
// The write passes the portal, the scheduler, validation and the rate dematcher's set-up, which
// are fixed latencies of the block, and one translation of the input page, at most 30 cycles at
// the agent. The short job of pipe_pick_no_hold, if it were held until the long decode's cost left
// fell to the other pipeline's 94 cycles, would read about 700 cycles after its write.
localparam int PICK_FILL_BOUND = 400;

// Cycles that the cost function adds to a job's engine cycles
localparam int PICK_JOB_GAP = 24;

// Page wait of the page request phase, longer than a long decode and the short job behind it
localparam int PICK_PAGE_WAIT = 10000;

// Keep the host quick and steady
task automatic pick_quiet_host();
  memory.ready_percent = 100;
  memory.data_percent = 100;
  memory.latency_min = 4;
  memory.latency_max = PICK_MEM_LATENCY;
  memory.write_latency_min = 4;
  memory.write_latency_max = PICK_MEM_LATENCY;
  xlate.ready_percent = 100;
  xlate.answer_percent = 100;
  xlate.latency_min = 2;
  xlate.latency_max = PICK_XLATE_LATENCY;
  portal.issue_percent = 100;
  portal.bready_percent = 100;
endtask

// Require two decoder pipelines
task automatic pick_check_caps(string test);
  logic [31:0] caps;
  apb.read(REG_CAPS, caps);
  if (caps[11:8] != PIPE_COUNT)
    fail($sformatf("%s: CAPS gives %0d decoder pipelines, the test needs %0d", test, caps[11:8],
                   PIPE_COUNT));
endtask

function automatic code_t pick_long_code();
  code_t code;
  code = default_code(6144);
  code.window = 64;
  code.half_iters = 16;
  code.stop = STOP_NONE;
  return code;
endfunction

function automatic code_t pick_short_code(int f = 0);
  code_t code;
  code = default_code(40, f);
  code.window = 16;
  code.half_iters = 2;
  return code;
endfunction

// Post a long job and wait for its decode start, then tell its pipeline
task automatic pick_start_long(string test, int unsigned pasid, int unsigned wq, code_t code,
                               output int unsigned id, output int pipe, output pipe_stats_t started);
  pipe_stats_t earlier;
  read_pipe_stats(earlier);
  id = submit(pasid, wq, code, LLR_RANDOM);
  wait_decodes(test, earlier, 1, started);
  if (started_since(earlier, started, 0) + started_since(earlier, started, 1) != 1)
    fail($sformatf("%s: %0d decodes started for one long job", test,
                   started_since(earlier, started, 0) + started_since(earlier, started, 1)));
  pipe = started_since(earlier, started, 0) != 0 ? 0 : 1;
  $display("[%0d] %s: long job %0d of pasid %h decodes on pipeline %0d", cycle, test, id, pasid,
           pipe);
endtask

function automatic longint record_latency(int unsigned id);
  return jobs[id].record_cycle - jobs[id].post_cycle;
endfunction

// A short job while the other pipeline is idle.
//
// Job a (K=6144, W=64, H=16, no stop rule) is the only job of the block. 300 cycles into its
// decode, job b (K=40, H=2) of another PASID on another work queue finds one pipeline with about
// 3,600 cycles of work ahead and one with none, so it must start on the idle one, have its record
// within the bound and before a's.
task automatic test_pipe_pick_idle();
  code_t code;
  int unsigned long_id;
  int unsigned short_id;
  int long_pipe;
  pipe_stats_t started;
  pipe_stats_t after;
  longint latency;
  pipe_bring_up("pipe_pick_idle");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  pick_quiet_host();

  // Start the long job
  pick_start_long("pipe_pick_idle", PASID_A, 0, pick_long_code(), long_id, long_pipe, started);
  repeat (300) @(posedge clk);
  read_pipe_stats(started);
  if (jobs[long_id].state == JOB_DONE)
    fail($sformatf("pipe_pick_idle: long job %0d ended within 300 cycles of its decode start",
                   long_id));

  // Post the short job
  code = pick_short_code();
  short_id = submit(PASID_B, 1, code, LLR_CODEWORD);
  $display("[%0d] pipe_pick_idle: short job %0d of pasid %h posted, cost %0d", cycle, short_id,
           PASID_B, job_cost(short_id));
  wait_job(short_id);
  read_pipe_stats(after);
  latency = record_latency(short_id);
  $display("[%0d] pipe_pick_idle: short record %0d cycles after its write (bound %0d), decodes started since: pipeline 0 %0d, pipeline 1 %0d",
           cycle, latency, PICK_SHORT_BOUND, started_since(started, after, 0),
           started_since(started, after, 1));

  if (latency > PICK_SHORT_BOUND)
    fail($sformatf("pipe_pick_idle: short job %0d took %0d cycles to its record, bound %0d",
                   short_id, latency, PICK_SHORT_BOUND));
  if (jobs[long_id].state == JOB_DONE && jobs[long_id].record_cycle <= jobs[short_id].record_cycle)
    fail($sformatf("pipe_pick_idle: short record at %0d did not come before the long record at %0d",
                   jobs[short_id].record_cycle, jobs[long_id].record_cycle));
  if (started_since(started, after, 1 - long_pipe) != 1 || started_since(started, after, long_pipe) != 0)
    fail($sformatf("pipe_pick_idle: the short job did not start on idle pipeline %0d", 1 - long_pipe));
  else cover_hit("pipe_pick_idle");

  wait_job(long_id);
  $display("[%0d] pipe_pick_idle: long record %0d cycles after its write", cycle,
           record_latency(long_id));
  finish_test();
endtask

// A stream of short jobs beside a long decode.
//
// The long job of pipe_pick_idle decodes for 3,920 cycles. From 300 cycles into its decode, four
// other flows post 12 short jobs in six pairs 250 cycles apart, the second of each pair right
// behind the first, so that it arrives while the first is still filling. The last pair comes
// about 2,000 cycles before the long decode ends, and the short pipeline never has more than
// two short jobs ahead, so by the rule every short job goes to the other pipeline. Each short
// record must land before the long record and within the bound plus the cost of the short jobs
// still open when it was posted.
task automatic test_pipe_pick_stream();
  localparam int PAIRS = 6;
  localparam int SPACING = 250;
  int unsigned pasids[4] = '{PASID_B, PASID_C, PASID_D, PASID_E};
  int unsigned queues[4] = '{1, 2, 3, 1};
  code_t code;
  int unsigned long_id;
  int unsigned shorts[$];
  longint bound[int unsigned];
  longint ahead;
  longint latency;
  longint worst;
  int long_pipe;
  int overlapped;
  int late;
  int slow;
  int n;
  pipe_stats_t started;
  pipe_stats_t after;
  pipe_bring_up("pipe_pick_stream");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h03);
  add_pasid(PASID_C, 8'h04);
  add_pasid(PASID_D, 8'h08);
  add_pasid(PASID_E, 8'h06, 64, 1);
  pick_quiet_host();

  pick_start_long("pipe_pick_stream", PASID_A, 0, pick_long_code(), long_id, long_pipe, started);
  repeat (300) @(posedge clk);

  // Post the pairs
  for (int pair = 0; pair < PAIRS; pair++) begin
    for (int i = 0; i < 2; i++) begin
      n = 2 * pair + i;
      code = pick_short_code(n % 3 == 0 ? 13 : 0);
      code.out_llr = n % 2;
      ahead = 0;
      foreach (shorts[s]) if (jobs[shorts[s]].state != JOB_DONE) ahead += job_cost(shorts[s]);
      shorts.push_back(submit(pasids[n%4], queues[n%4], code, LLR_CODEWORD));
      follow_job(shorts[$]);
      bound[shorts[$]] = PICK_SHORT_BOUND + ahead;
    end
    $display("[%0d] pipe_pick_stream: pair %0d posted (jobs %0d and %0d)", cycle, pair,
             shorts[$-1], shorts[$]);
    if (pair < PAIRS - 1) repeat (SPACING) @(posedge clk);
  end
  if (jobs[long_id].state == JOB_DONE)
    fail("pipe_pick_stream: the long job ended before the last short job was posted");

  // Check every short job once its record lands
  foreach (shorts[s]) wait_job(shorts[s]);
  read_pipe_stats(after);
  worst = 0;
  late = 0;
  slow = 0;
  foreach (shorts[s]) begin
    latency = record_latency(shorts[s]);
    if (latency > worst) worst = latency;
    $display("pipe_pick_stream: short job %0d of pasid %h, record %0d cycles after its write, bound %0d",
             shorts[s], jobs[shorts[s]].pasid, latency, bound[shorts[s]]);
    if (latency > bound[shorts[s]]) begin
      slow++;
      fail($sformatf("pipe_pick_stream: short job %0d took %0d cycles to its record, bound %0d",
                     shorts[s], latency, bound[shorts[s]]));
    end
    if (jobs[long_id].state == JOB_DONE && jobs[long_id].record_cycle <= jobs[shorts[s]].record_cycle)
    begin
      late++;
      fail($sformatf("pipe_pick_stream: short job %0d recorded at %0d, after the long record at %0d",
                     shorts[s], jobs[shorts[s]].record_cycle, jobs[long_id].record_cycle));
    end
  end

  // Count the pairs whose second job was dispatched before the first had all its input
  overlapped = 0;
  for (int pair = 0; pair < PAIRS; pair++) begin
    int unsigned first;
    int unsigned second;
    first  = shorts[2*pair];
    second = shorts[2*pair+1];
    if (jobs[second].dispatched && input_beats.exists(first) && input_beats[first].size() != 0 &&
        jobs[second].dispatch_cycle < input_beats[first][$])
      overlapped++;
  end
  $display("[%0d] pipe_pick_stream: %0d of %0d second jobs dispatched while the first filled, worst latency %0d, %0d over the bound, %0d after the long record",
           cycle, overlapped, PAIRS, worst, slow, late);
  if (overlapped == 0)
    fail("pipe_pick_stream: no short job was dispatched while another one filled, the stimulus missed its case");
  show_pipe_stats("pipe_pick_stream", started, after);
  if (started_since(started, after, 1 - long_pipe) != shorts.size() ||
      started_since(started, after, long_pipe) != 0)
    fail($sformatf("pipe_pick_stream: pipelines %0d and %0d started %0d and %0d short jobs, expected all %0d on pipeline %0d",
                   long_pipe, 1 - long_pipe, started_since(started, after, long_pipe),
                   started_since(started, after, 1 - long_pipe), shorts.size(), 1 - long_pipe));
  else if (slow == 0 && late == 0) cover_hit("pipe_pick_stream");

  wait_job(long_id);
  finish_test();
endtask

// Long jobs with short jobs between them.
//
// Four long jobs of one flow and eight short jobs of four other flows are posted back to back.
// The long jobs take E = 8,000, which shortens their input reads. One pipeline alone would need
// at least the sum of the costs. The two must end the set in at
// most three quarters of that, and each must hold a job for at least one long decode (3,920
// engine cycles), so that the choice keeps both pipelines fed.
task automatic test_pipe_pick_two_long();
  localparam int LONG_JOBS = 4;
  localparam int SHORTS_BETWEEN = 2;
  int unsigned pasids[4] = '{PASID_B, PASID_C, PASID_D, PASID_E};
  int unsigned queues[4] = '{1, 2, 3, 1};
  code_t code;
  int unsigned ids[$];
  int unsigned longs[$];
  longint one_pipe;
  longint long_engine;
  longint first;
  longint last;
  longint elapsed;
  bit held;
  int n;
  pipe_stats_t earlier;
  pipe_stats_t later;
  pipe_bring_up("pipe_pick_two_long");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h03);
  add_pasid(PASID_C, 8'h04);
  add_pasid(PASID_D, 8'h08);
  add_pasid(PASID_E, 8'h06, 64, 1);
  pick_quiet_host();
  read_pipe_stats(earlier);

  // Post the set
  n = 0;
  one_pipe = 0;
  for (int l = 0; l < LONG_JOBS; l++) begin
    code = pick_long_code();
    code.e = 8000;
    longs.push_back(submit(PASID_A, 0, code, LLR_RANDOM));
    ids.push_back(longs[$]);
    for (int s = 0; s < SHORTS_BETWEEN; s++) begin
      code = pick_short_code(n % 3 == 0 ? 13 : 0);
      code.out_llr = n % 2;
      ids.push_back(submit(pasids[n%4], queues[n%4], code, LLR_CODEWORD));
      n++;
    end
  end
  foreach (ids[i]) one_pipe += job_cost(ids[i]);
  long_engine = job_cost(longs[0]) - PICK_JOB_GAP;
  $display("[%0d] pipe_pick_two_long: %0d long and %0d short jobs posted, %0d cycles of decoder cost, bound %0d",
           cycle, LONG_JOBS, n, one_pipe, 3 * one_pipe / 4);

  wait_all_done();
  read_pipe_stats(later);
  first = jobs[ids[0]].post_cycle;
  last  = 0;
  foreach (ids[i]) begin
    if (jobs[ids[i]].post_cycle < first) first = jobs[ids[i]].post_cycle;
    if (jobs[ids[i]].record_cycle > last) last = jobs[ids[i]].record_cycle;
  end
  elapsed = last - first;
  show_pipe_stats("pipe_pick_two_long", earlier, later);
  $display("[%0d] pipe_pick_two_long: set ended in %0d cycles, one pipeline needs %0d, half of that is %0d",
           cycle, elapsed, one_pipe, one_pipe / 2);
  held = 1;
  if (4 * elapsed > 3 * one_pipe) begin
    held = 0;
    fail($sformatf("pipe_pick_two_long: %0d cycles for the set, above three quarters of the %0d that one pipeline needs",
                   elapsed, one_pipe));
  end
  for (int p = 0; p < PIPE_COUNT; p++) begin
    if (busy_since(earlier, later, p) < long_engine) begin
      held = 0;
      fail($sformatf("pipe_pick_two_long: pipeline %0d held a job for %0d cycles, less than one long decode of %0d",
                     p, busy_since(earlier, later, p), long_engine));
    end
  end
  if (started_since(earlier, later, 0) + started_since(earlier, later, 1) != ids.size())
    fail($sformatf("pipe_pick_two_long: %0d decodes started, expected %0d",
                   started_since(earlier, later, 0) + started_since(earlier, later, 1), ids.size()));
  else if (held) cover_hit("pipe_pick_two_long");
  finish_test();
endtask

// Pipelines that take no job.
//
// In the first phase a long job decodes and a short job with block_on_fault arrives. By the rule
// it goes to the idle pipeline, where its input page is missing and the host answers its page
// request only after 10,000 cycles. A short job of a third flow then has less work ahead on the
// waiting pipeline than behind the long decode, but that pipeline takes no job, so it must run
// behind the long decode and land before the page answer. In the second phase a long job with
// block_on_fault decodes first and a plain long job follows on the other pipeline. A short job
// then has less work ahead on the first pipeline, whose job may still fault on its output, so it
// must start on the second.
task automatic test_pipe_pick_page_wait();
  code_t code;
  int unsigned long_id;
  int unsigned waiting;
  int unsigned short_id;
  int unsigned bof_id;
  int long_pipe;
  int bof_pipe;
  int wait_pipe;
  int index;
  longint unsigned vpn;
  longint answer_due;
  pipe_stats_t started;
  pipe_stats_t base;
  pipe_stats_t after;
  pr_bring_up("pipe_pick_page_wait", 1);
  pick_check_caps("pipe_pick_page_wait");
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  add_pasid(PASID_C, PR_WQ_MASK);
  pick_quiet_host();

  // Phase 1: a page wait on the idle pipeline
  pick_start_long("pipe_pick_page_wait", PASID_B, PLAIN_WQ, pick_long_code(), long_id, long_pipe,
                  started);
  code = pr_code(40);
  code.window = 16;
  waiting = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  vpn = jobs[waiting].in_va >> 12;
  pr_page(PASID_A, vpn, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, PICK_PAGE_WAIT);
  wait_pr_request("pipe_pick_page_wait", PASID_A, vpn, 0, 4000, index);
  if (index < 0) begin
    finish_test();
    return;
  end
  wait_pipe  = xlate.pr_events[index].tag >= 8 ? 1 : 0;
  answer_due = xlate.pr_events[index].sent_cycle + PICK_PAGE_WAIT;
  $display("[%0d] pipe_pick_page_wait: job %0d with block_on_fault waits for its input page on pipeline %0d (tag %0d)",
           cycle, waiting, wait_pipe, xlate.pr_events[index].tag);
  if (wait_pipe == long_pipe)
    fail($sformatf("pipe_pick_page_wait: job %0d went behind the long decode on pipeline %0d, not to the idle pipeline",
                   waiting, long_pipe));

  read_pipe_stats(base);
  short_id = submit(PASID_C, PLAIN_WQ_2, pick_short_code(), LLR_CODEWORD);
  $display("[%0d] pipe_pick_page_wait: short job %0d posted while job %0d waits", cycle, short_id,
           waiting);
  wait_job(short_id);
  read_pipe_stats(after);
  $display("[%0d] pipe_pick_page_wait: short record %0d cycles after its write, page answer due at %0d",
           cycle, record_latency(short_id), answer_due);
  if (jobs[short_id].record_cycle >= answer_due || jobs[waiting].state == JOB_DONE)
    fail($sformatf("pipe_pick_page_wait: short job %0d waited for the page answer of job %0d",
                   short_id, waiting));
  if (started_since(base, after, wait_pipe) != 0)
    fail($sformatf("pipe_pick_page_wait: waiting pipeline %0d started %0d decodes", wait_pipe,
                   started_since(base, after, wait_pipe)));
  else cover_hit("pipe_pick_page_wait");
  wait_all_done();

  // Phase 2: a block_on_fault job that may still fault
  code = pick_long_code();
  code.block_on_fault = 1;
  pick_start_long("pipe_pick_page_wait", PASID_A, PR_WQ, code, bof_id, bof_pipe, started);
  follow_job(bof_id);
  pick_start_long("pipe_pick_page_wait", PASID_B, PLAIN_WQ, pick_long_code(), long_id, long_pipe,
                  base);
  if (long_pipe == bof_pipe)
    fail($sformatf("pipe_pick_page_wait: plain long job %0d went behind block_on_fault job %0d on pipeline %0d",
                   long_id, bof_id, bof_pipe));
  repeat (300) @(posedge clk);
  if (jobs[bof_id].state == JOB_DONE || output_aw_first.exists(bof_id))
    fail($sformatf("pipe_pick_page_wait: block_on_fault job %0d ended its decode before the short job",
                   bof_id));
  short_id = submit(PASID_C, PLAIN_WQ_2, pick_short_code(), LLR_CODEWORD);
  $display("[%0d] pipe_pick_page_wait: short job %0d posted while block_on_fault job %0d decodes on pipeline %0d",
           cycle, short_id, bof_id, bof_pipe);
  wait_job(short_id);
  read_pipe_stats(after);
  $display("[%0d] pipe_pick_page_wait: short record %0d cycles after its write, decodes started since: pipeline 0 %0d, pipeline 1 %0d",
           cycle, record_latency(short_id), started_since(base, after, 0),
           started_since(base, after, 1));
  if (started_since(base, after, bof_pipe) != 0 || started_since(base, after, 1 - bof_pipe) != 1)
    fail($sformatf("pipe_pick_page_wait: the short job did not start on pipeline %0d, away from the block_on_fault job",
                   1 - bof_pipe));
  else cover_hit("pipe_pick_bof");
  finish_test();
endtask

// Wait until the decode on a pipeline has a given cost left, by the pipeline's busy cycles since
// a reading taken before that decode started. The decode start is told back as well.
task automatic pick_wait_left(string test, int pipe, pipe_stats_t base, int cost, int left,
                              output int measured, output longint start);
  logic [31:0] busy;
  longint limit;
  limit = cycle + cost + 1000;
  do begin
    apb.read(12'(PIPE_STAT_BUSY + PIPE_STAT_STRIDE * pipe), busy);
    measured = cost - int'(busy - base.busy[pipe]);
  end while (measured > left && cycle < limit);
  start = cycle - longint'(busy - base.busy[pipe]);
  if (measured > left)
    fail($sformatf("%s: pipeline %0d still had %0d cycles of cost left at cycle %0d, waited for %0d",
                   test, pipe, measured, cycle, left));
endtask

function automatic longint pick_fill_latency(int unsigned id);
  return pipe_first_read.exists(id) ? pipe_first_read[id] - jobs[id].post_cycle : -1;
endfunction

// A short job is not held for a busy pipeline when the other takes it at once.
//
// Job a (K=6144, W=64, H=16, no stop rule, cost 3,944) decodes alone on pipeline x. 1,000 cycles
// into its decode, job b (K=40, H=2, W=16, cost 94) of a second flow with E = 12,000 starts on the
// other pipeline y, whose rate dematcher it keeps for several thousand cycles. When a has about
// 800 cycles of cost left, job c (K=40, H=2, W=16) of a third flow finds y with b's 94 cycles of
// work ahead but unable to take a job, and x with about 800 that can take it at once. The two
// differ by less than 1,024 cycles, so c must start its fill on x at once, start its decode there
// and land before b and within the record bound below.
//
// In the second phase b has E = 4,000 and c is posted when a has about 2,500 cycles left. Until
// b's front end ends, about 2,000 cycles into a's decode, x has more than 1,024 cycles more work
// ahead than y, so c must wait for y and start there, and x must start nothing before a's record.
task automatic test_pipe_pick_no_hold();
  localparam int LONG_LEFT_NEAR = 800;
  localparam int LONG_LEFT_FAR = 2500;
  localparam int FRONT_END_NEAR = 12000;
  localparam int FRONT_END_FAR = 4000;
  localparam int HOLD_MARGIN = 1024;
  code_t code;
  int unsigned long_id;
  int unsigned front_id;
  int unsigned short_id;
  int long_pipe;
  int other_pipe;
  int long_cost;
  int front_cost;
  int short_cost;
  int left;
  int front_left;
  longint long_start;
  longint bound;
  longint fill;
  longint latency;
  bit missed;
  bit held;
  pipe_stats_t base;
  pipe_stats_t started;
  pipe_stats_t posted;
  pipe_stats_t after;
  pipe_bring_up("pipe_pick_no_hold");
  add_pasid(PASID_A, 8'h01);
  add_pasid(PASID_B, 8'h02);
  add_pasid(PASID_C, 8'h04);
  pick_quiet_host();

  // Phase 1: start the long job
  read_pipe_stats(base);
  pick_start_long("pipe_pick_no_hold", PASID_A, 0, pick_long_code(), long_id, long_pipe, started);
  other_pipe = 1 - long_pipe;
  long_cost  = job_cost(long_id);

  // Post the job with the long front end
  pick_wait_left("pipe_pick_no_hold", long_pipe, base, long_cost, long_cost - 1000, left,
                 long_start);
  code = pick_short_code();
  code.e = FRONT_END_NEAR;
  front_id = submit(PASID_B, 1, code, LLR_CODEWORD);
  follow_job(front_id);
  front_cost = job_cost(front_id);
  $display("[%0d] pipe_pick_no_hold: job %0d (E %0d, cost %0d) posted, long job cost %0d with %0d left",
           cycle, front_id, code.e, front_cost, long_cost, left);

  // Post the short job once the long decode is nearly done
  pick_wait_left("pipe_pick_no_hold", long_pipe, base, long_cost, LONG_LEFT_NEAR, left,
                 long_start);
  read_pipe_stats(posted);
  left = long_cost - int'(busy_since(base, posted, long_pipe));
  if (started_since(base, posted, other_pipe) != 0)
    fail($sformatf("pipe_pick_no_hold: job %0d started its decode before the short job was posted, the stimulus missed its case",
                   front_id));
  short_id = submit(PASID_C, 2, pick_short_code(), LLR_CODEWORD);
  short_cost = job_cost(short_id);
  $display("[%0d] pipe_pick_no_hold: short job %0d (cost %0d) posted, work ahead %0d on pipeline %0d, which can take it, and %0d on pipeline %0d, which cannot while job %0d fills",
           cycle, short_id, short_cost, left, long_pipe, front_cost, other_pipe, front_id);

  // Job c fills on x during a's decode and starts its own decode when a's ends, which is at most
  // a's cost left after c's write because that cost counts the gap between jobs. Its decode,
  // output and record then take less than PICK_SHORT_BOUND, which covers a short job from write
  // to record at the host latencies of this file.
  bound = left + PICK_SHORT_BOUND;
  wait_job(short_id);
  read_pipe_stats(after);
  fill = pick_fill_latency(short_id);
  latency = record_latency(short_id);
  $display("[%0d] pipe_pick_no_hold: short job's first input read %0d cycles after its write (bound %0d, %0d for job %0d on the idle pipeline), record %0d cycles after it (bound %0d)",
           cycle, fill, PICK_FILL_BOUND, pick_fill_latency(front_id), front_id, latency, bound);
  $display("[%0d] pipe_pick_no_hold: decodes started since the short write: pipeline %0d %0d, pipeline %0d %0d, job %0d %s",
           cycle, long_pipe, started_since(posted, after, long_pipe), other_pipe,
           started_since(posted, after, other_pipe), front_id,
           jobs[front_id].state == JOB_DONE ? "has its record" : "has no record yet");
  missed = 0;
  if (fill < 0 || fill > PICK_FILL_BOUND) begin
    missed = 1;
    fail($sformatf("pipe_pick_no_hold: short job %0d read its input %0d cycles after its write, bound %0d, so its fill was held although pipeline %0d could take it at once",
                   short_id, fill, PICK_FILL_BOUND, long_pipe));
  end
  if (latency > bound) begin
    missed = 1;
    fail($sformatf("pipe_pick_no_hold: short job %0d took %0d cycles to its record, bound %0d",
                   short_id, latency, bound));
  end
  if (jobs[front_id].state == JOB_DONE && jobs[front_id].record_cycle <= jobs[short_id].record_cycle)
  begin
    missed = 1;
    fail($sformatf("pipe_pick_no_hold: short record at %0d did not come before the record of job %0d at %0d",
                   jobs[short_id].record_cycle, front_id, jobs[front_id].record_cycle));
  end
  if (started_since(posted, after, long_pipe) != 1 || started_since(posted, after, other_pipe) != 0)
  begin
    missed = 1;
    fail($sformatf("pipe_pick_no_hold: the short job did not start on pipeline %0d, which could take it at once",
                   long_pipe));
  end
  if (!missed) cover_hit("pipe_pick_no_hold");

  // Check the starts of the whole phase
  wait_job(front_id);
  wait_job(long_id);
  read_pipe_stats(after);
  $display("[%0d] pipe_pick_no_hold: record of job %0d %0d cycles after its write, long record %0d cycles after its write",
           cycle, front_id, record_latency(front_id), record_latency(long_id));
  show_pipe_stats("pipe_pick_no_hold", base, after);
  if (started_since(base, after, long_pipe) != 2 || started_since(base, after, other_pipe) != 1)
    fail($sformatf("pipe_pick_no_hold: pipelines %0d and %0d started %0d and %0d decodes, expected 2 and 1",
                   long_pipe, other_pipe, started_since(base, after, long_pipe),
                   started_since(base, after, other_pipe)));
  wait_all_done();

  // Phase 2: start the long job and the shorter front end
  read_pipe_stats(base);
  pick_start_long("pipe_pick_no_hold", PASID_A, 0, pick_long_code(), long_id, long_pipe, started);
  other_pipe = 1 - long_pipe;
  long_cost  = job_cost(long_id);
  code = pick_short_code();
  code.e = FRONT_END_FAR;
  front_id = submit(PASID_B, 1, code, LLR_CODEWORD);
  follow_job(front_id);
  front_cost = job_cost(front_id);
  $display("[%0d] pipe_pick_no_hold: job %0d (E %0d, cost %0d) posted", cycle, front_id, code.e,
           front_cost);

  // Post the short job while the difference is far above the margin
  pick_wait_left("pipe_pick_no_hold", long_pipe, base, long_cost, LONG_LEFT_FAR, left, long_start);
  read_pipe_stats(posted);
  left = long_cost - int'(busy_since(base, posted, long_pipe));
  if (started_since(base, posted, other_pipe) != 0)
    fail($sformatf("pipe_pick_no_hold: job %0d started its decode before the short job was posted, the stimulus missed its case",
                   front_id));
  short_id = submit(PASID_C, 2, pick_short_code(), LLR_CODEWORD);
  $display("[%0d] pipe_pick_no_hold: short job %0d posted, work ahead %0d on pipeline %0d, which can take it, and %0d on pipeline %0d, which cannot",
           cycle, short_id, left, long_pipe, front_cost, other_pipe);
  wait_job(short_id);
  read_pipe_stats(after);

  // Require the fill to have ended while the difference was above the margin. It ended before the
  // job's first output write, so the long cost left at that write is a lower bound.
  if (!output_aw_first.exists(front_id)) begin
    front_left = 0;
    fail($sformatf("pipe_pick_no_hold: job %0d had written no output by the short record, the stimulus missed its case",
                   front_id));
  end else begin
    front_left = long_cost - int'(output_aw_first[front_id] - long_start);
    if (front_left - front_cost <= HOLD_MARGIN)
      fail($sformatf("pipe_pick_no_hold: job %0d wrote its output with %0d cycles of long cost left, within %0d of pipeline %0d's %0d, the stimulus missed its case",
                     front_id, front_left, HOLD_MARGIN, other_pipe, front_cost));
  end
  $display("[%0d] pipe_pick_no_hold: job %0d wrote its output with %0d cycles of the long cost left, short job's first input read %0d cycles after its write, record %0d cycles after it",
           cycle, front_id, front_left, pick_fill_latency(short_id), record_latency(short_id));
  $display("[%0d] pipe_pick_no_hold: decodes started since the short write: pipeline %0d %0d, pipeline %0d %0d",
           cycle, long_pipe, started_since(posted, after, long_pipe), other_pipe,
           started_since(posted, after, other_pipe));
  held = 1;
  if (jobs[long_id].state == JOB_DONE && jobs[long_id].record_cycle <= jobs[short_id].record_cycle)
  begin
    held = 0;
    fail($sformatf("pipe_pick_no_hold: short record at %0d came after the long record at %0d",
                   jobs[short_id].record_cycle, jobs[long_id].record_cycle));
  end
  if (started_since(posted, after, other_pipe) != 2 || started_since(posted, after, long_pipe) != 0)
  begin
    held = 0;
    fail($sformatf("pipe_pick_no_hold: pipelines %0d and %0d started %0d and %0d decodes after the short write, expected 0 and 2 (job %0d, then the short job)",
                   long_pipe, other_pipe, started_since(posted, after, long_pipe),
                   started_since(posted, after, other_pipe), front_id));
  end
  if (held) cover_hit("pipe_pick_held");

  // Check that the long pipeline starts nothing more before the long record
  wait_job(long_id);
  read_pipe_stats(after);
  show_pipe_stats("pipe_pick_no_hold", base, after);
  if (started_since(base, after, long_pipe) != 1)
    fail($sformatf("pipe_pick_no_hold: pipeline %0d started %0d decodes by the long record, expected the long job alone",
                   long_pipe, started_since(base, after, long_pipe)));
  finish_test();
endtask

// Select a pipeline choice test
task automatic run_pick_test(string name);
  case (name)
    "pipe_pick_idle": test_pipe_pick_idle();
    "pipe_pick_stream": test_pipe_pick_stream();
    "pipe_pick_two_long": test_pipe_pick_two_long();
    "pipe_pick_page_wait": test_pipe_pick_page_wait();
    "pipe_pick_no_hold": test_pipe_pick_no_hold();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask

// Page request tests

// Work queues: a decoder and an encoder queue with page requests, and one of each without
localparam int unsigned PR_WQ = 0;
localparam int unsigned PLAIN_WQ = 1;
localparam int unsigned PLAIN_WQ_2 = 2;
localparam int unsigned PR_ENC_WQ = 4;
localparam int unsigned PLAIN_ENC_WQ = 5;
localparam logic [7:0] PR_WQ_MASK = 8'h37;
localparam logic [7:0] BOTH_OPCODES = 8'h06;

// Commands
localparam logic [1:0] CMD_OP_ABORT = 2'd1;
localparam logic [1:0] CMD_OP_RELEASE = 2'd3;

// Release 1.1 cycles per back-to-back K=6144 job of one pipeline, from the specification's
// throughput case: 11 x (192 + 36) + 24
localparam int PR_PIPE_JOB_CYCLES = 2532;

// Configure a work queue with or without page requests
task automatic setup_pr_wq(int unsigned wq, bit encoder, bit pr_enable, int unsigned weight = 1);
  apb.write(REG_WQ_CFG + 16 * wq, {16'd0, weight[7:0], 5'd0, pr_enable, encoder, 1'b1});
  apb.write(REG_WQ_LIMIT + 16 * wq, 0);
  apb.write(REG_WQ_QUANTUM + 16 * wq, 200000);
endtask

// Bring the block up with the page request queues and PR_ALLOC
task automatic pr_bring_up(string test, int unsigned alloc = 1);
  bring_up();
  setup_pr_wq(PR_WQ, 0, 1);
  setup_pr_wq(PLAIN_WQ, 0, 0);
  setup_pr_wq(PLAIN_WQ_2, 0, 0);
  setup_pr_wq(PR_ENC_WQ, 1, 1);
  setup_pr_wq(PLAIN_ENC_WQ, 1, 0);
  apb.write(REG_PR_ALLOC, alloc);
  check_pr_stats = 1;
  $display("[%0d] %s: queues %0d and %0d with page requests, PR_ALLOC %0d", cycle, test, PR_WQ,
           PR_ENC_WQ, alloc);
endtask

// Build a short decode job that asks for page requests: two half-iterations keep the
// simulation short, and the tests check records and data, not decoding gain
function automatic code_t pr_code(int k, int f = 0);
  code_t code;
  code = default_code(k, f);
  code.half_iters = 2;
  code.block_on_fault = 1;
  return code;
endfunction

// Set a page's access and the host's answer to a page request for it, in the agent and the model
function automatic void pr_page(int unsigned pasid, longint unsigned vpn, bit read, bit write,
                                bit [1:0] code = PR_SUCCESS, bit [1:0] grant = GRANT_ALL,
                                bit invalidate = 0, bit invalidate_all = 0,
                                int unsigned latency = 0, bit hold = 0);
  page_answer_t answer;
  answer.code = code;
  answer.grant = grant;
  answer.invalidate = invalidate;
  answer.invalidate_all = invalidate_all;
  answer.latency = latency;
  answer.hold = hold;
  set_page_access(pasid, vpn, read, write);
  lgz_model_page_access(pasid, vpn, read, write);
  set_page_answer(pasid, vpn, answer);
  lgz_model_page_response(pasid, vpn, code, grant);
endfunction

// Set every page of a buffer alike
function automatic void pr_buffer(int unsigned pasid, longint unsigned va, longint unsigned length,
                                  bit read, bit write, bit [1:0] code = PR_SUCCESS,
                                  bit [1:0] grant = GRANT_ALL, bit invalidate = 0,
                                  int unsigned latency = 0);
  for (longint unsigned vpn = va >> 12; vpn <= (va + length - 1) >> 12; vpn++)
    pr_page(pasid, vpn, read, write, code, grant, invalidate, 0, latency);
endfunction

function automatic longint unsigned last_vpn(longint unsigned va, longint unsigned length);
  return (va + length - 1) >> 12;
endfunction

// Find the agent's page request for a page, -1 when there is none
function automatic int pr_event_of(int unsigned pasid, longint unsigned vpn, bit write,
                                   longint after = 0);
  foreach (xlate.pr_events[e]) begin
    if (xlate.pr_events[e].pasid == pasid && xlate.pr_events[e].vpn == vpn &&
        xlate.pr_events[e].write == write && xlate.pr_events[e].sent_cycle >= after)
      return e;
  end
  return -1;
endfunction

task automatic wait_pr_request(string test, int unsigned pasid, longint unsigned vpn, bit write,
                               int unsigned limit, output int index);
  longint start;
  start = cycle;
  index = pr_event_of(pasid, vpn, write);
  while (index < 0 && cycle - start < limit) begin
    @(posedge clk);
    index = pr_event_of(pasid, vpn, write);
  end
  if (index < 0)
    fail($sformatf("%s: no %s page request for vpn %h of pasid %h within %0d cycles", test,
                   write ? "write" : "read", vpn, pasid, limit));
  else
    $display("[%0d] %s: page request tag %0d for vpn %h at cycle %0d", cycle, test,
             xlate.pr_events[index].tag, vpn, xlate.pr_events[index].sent_cycle);
endtask

// Wait until a job's input page shows the fault, that is a completion without read
task automatic wait_lacking_read(string test, int unsigned pasid, longint unsigned vpn,
                                 int unsigned limit);
  longint start;
  start = cycle;
  while (!xlate.lacked_read.exists(key(pasid, vpn)) && cycle - start < limit) @(posedge clk);
  if (!xlate.lacked_read.exists(key(pasid, vpn)))
    fail($sformatf("%s: vpn %h of pasid %h was never answered without read", test, vpn, pasid));
endtask

task automatic run_command(logic [1:0] op, bit target_wq, int unsigned index);
  apb.write(REG_CMD, {16'd0, index[7:0], 5'd0, target_wq, op});
endtask

// Check the fault and resume budgets on the page requests of a test: from the answer that
// showed a read fault to the request's valid, and from a SUCCESS to the next translation request
// for the page, both at most 16 cycles while allocation and a request slot are free
function automatic void check_pr_budgets(string test);
  longint worst_fault;
  longint worst_resume;
  longint delay;
  page_key_t page;
  int unsigned measured;
  worst_fault = 0;
  worst_resume = 0;
  foreach (xlate.pr_events[e]) begin
    page = key(xlate.pr_events[e].pasid, xlate.pr_events[e].vpn);
    if (!xlate.pr_events[e].write && xlate.lacked_read.exists(page)) begin
      delay = xlate.pr_events[e].valid_cycle - xlate.lacked_read[page];
      if (delay > worst_fault) worst_fault = delay;
      if (delay > 16)
        fail($sformatf("%s: page request for vpn %h valid %0d cycles after the fault", test,
                       xlate.pr_events[e].vpn, delay));
    end
    if (xlate.pr_events[e].code == PR_SUCCESS && xlate.pr_events[e].answer_cycle != 0) begin
      delay = -1;
      if (xlate.xreq_cycles.exists(page)) begin
        for (int r = 0; r < xlate.xreq_cycles[page].size(); r++) begin
          if (xlate.xreq_cycles[page][r] >= xlate.pr_events[e].answer_cycle) begin
            delay = xlate.xreq_cycles[page][r] - xlate.pr_events[e].answer_cycle;
            break;
          end
        end
      end
      if (delay < 0 || delay > 16)
        fail($sformatf("%s: SUCCESS for vpn %h at cycle %0d, translation request %0d cycles later",
                       test, xlate.pr_events[e].vpn, xlate.pr_events[e].answer_cycle, delay));
      if (delay > worst_resume) worst_resume = delay;
      measured++;
    end
  end
  $display("%s: budgets over %0d page requests: fault to request at most %0d cycles, SUCCESS to translation request at most %0d cycles (limit 16 each)",
           test, xlate.pr_events.size(), worst_fault, worst_resume);
  if (measured == 0) fail($sformatf("%s: no SUCCESS response to measure", test));
endfunction

// A decode job whose input, HARQ read, HARQ write and output pages are all absent at first,
// and a second job that only writes its absent HARQ image
task automatic test_pr_decode_absent();
  code_t code;
  int unsigned first;
  int unsigned second;
  pr_bring_up("pr_decode_absent", PR_CAPACITY);
  xlate.pr_latency_max = 2500;
  add_pasid(PASID_A, PR_WQ_MASK);
  xlate.ready_percent = 100;
  xlate.pr_ready_percent = 100;

  code = pr_code(2048);
  code.harq_in = 1;
  code.harq_out = 1;
  first = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
  pr_buffer(PASID_A, jobs[first].in_va, jobs[first].in_len, 0, 0);
  pr_buffer(PASID_A, jobs[first].harq_va, jobs[first].harq_len, 0, 0, PR_SUCCESS, GRANT_ASKED, 1);
  pr_buffer(PASID_A, jobs[first].out_va, out_bytes_of(code), 0, 0);
  $display("[%0d] pr_decode_absent: K 2048 with HARQ in and out, every page absent", cycle);

  code = pr_code(1056, 11);
  code.harq_out = 1;
  code.out_llr = 1;
  second = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_buffer(PASID_A, jobs[second].harq_va, jobs[second].harq_len, 0, 0, PR_SUCCESS, GRANT_ASKED);
  pr_buffer(PASID_A, jobs[second].out_va, out_bytes_of(code), 1, 0, PR_SUCCESS, GRANT_ASKED, 1);
  $display("[%0d] pr_decode_absent: K 1056 writing an absent HARQ image and a read-only output",
           cycle);
  wait_all_done();
  check_pr_budgets("pr_decode_absent");
  finish_test();
endtask

// An encode job whose input and output pages are absent at first, one output page read-only
task automatic test_pr_encode_absent();
  code_t code;
  int unsigned id;
  pr_bring_up("pr_encode_absent", 2);
  xlate.pr_latency_max = 1500;
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  code = enc_code(6144, 0, 1, 1);
  code.e = 30000;
  code.ncb = 12000;
  code.block_on_fault = 1;
  id = submit_encode(PASID_A, PR_ENC_WQ, code);
  pr_buffer(PASID_A, jobs[id].in_va, jobs[id].in_len, 0, 0);
  pr_buffer(PASID_A, jobs[id].out_va, (code.e + 7) / 8, 0, 0);
  pr_page(PASID_A, jobs[id].out_va >> 12, 1, 0, PR_SUCCESS, GRANT_ASKED, 1);
  $display("[%0d] pr_encode_absent: K 6144 E 30000 with every page absent", cycle);

  code = enc_code(40, 13, 0, 0);
  code.block_on_fault = 1;
  id = submit_encode(PASID_A, PR_ENC_WQ, code);
  pr_buffer(PASID_A, jobs[id].in_va, jobs[id].in_len, 0, 0, PR_SUCCESS, GRANT_ASKED);
  pr_buffer(PASID_A, jobs[id].out_va, (code.e + 7) / 8, 0, 0, PR_SUCCESS, GRANT_ASKED);
  $display("[%0d] pr_encode_absent: K 40 F 13 with absent pages granted as asked", cycle);
  finish_test();
endtask

// Copy-on-write of a HARQ page: the host invalidates the page, or the whole PASID, and waits for
// the completion before it answers, while later bursts of the stream hold translations
task automatic test_pr_cow_harq();
  code_t code;
  int unsigned ids[3];
  int unsigned other;
  pr_bring_up("pr_cow_harq", 2);
  xlate.pr_latency_max = 1500;
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  memory.write_latency_min = 200;
  memory.write_latency_max = 400;
  foreach (ids[i]) begin
    code = pr_code(4096);
    code.harq_out = 1;
    ids[i] = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
    case (i)
      0: pr_page(PASID_A, (jobs[ids[i]].harq_va >> 12) + 2, 1, 0, PR_SUCCESS, GRANT_ASKED, 1, 0);
      1: pr_page(PASID_A, (jobs[ids[i]].harq_va >> 12) + 2, 1, 0, PR_SUCCESS, GRANT_ASKED, 1, 1);
      default: begin
        pr_page(PASID_A, jobs[ids[i]].harq_va >> 12, 1, 0, PR_SUCCESS, GRANT_ASKED, 1, 1);
        pr_page(PASID_A, last_vpn(jobs[ids[i]].out_va, out_bytes_of(code)), 1, 0, PR_SUCCESS,
                GRANT_ASKED, 1, 0);
      end
    endcase
    $display("[%0d] pr_cow_harq: job %0d, read-only HARQ page, the host invalidates %s", cycle,
             ids[i], i == 0 ? "the page" : "the PASID");
    code = pr_code(2048);
    code.harq_out = 1;
    code.block_on_fault = 0;
    other = submit(PASID_B, PLAIN_WQ, code, LLR_CODEWORD);
  end
  wait_all_done();
  if (xlate.invalidations_done < 4)
    fail($sformatf("pr_cow_harq: %0d invalidations, expected 4", xlate.invalidations_done));
  finish_test();
endtask

// An older translation request for the page, answered read-only after SUCCESS arrives: the
// forced request passes it, and the older answer is not installed. In a second round the older
// answer is installed before SUCCESS, and the forced request must still be sent.
task automatic pr_older_round(int round);
  code_t code;
  int unsigned writer;
  int unsigned reader;
  int index;
  int unsigned asked_before;
  longint unsigned page_va;
  longint unsigned vpn;
  longint start;
  logic [7:0] tag;

  // Put the writer's output and the reader's payload in one read-only page
  page_va = alloc_buffer(PASID_A, 4096, 0, 1);
  vpn = page_va >> 12;
  code = pr_code(40);
  writer = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 0, 0, 0);
  place_output(writer, page_va + 64);
  code = enc_code(1024, 0, 1, 0);
  reader = submit_encode(PASID_A, PLAIN_ENC_WQ, code, 1, 0, -1, -1, 0, 0);
  place_input(reader, page_va + 1024);
  pr_page(PASID_A, vpn, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0, 50, 1);

  // Let the writer fault and wait with its request outstanding
  post_job(writer);
  wait_pr_request("pr_older_answer", PASID_A, vpn, 1, 40000, index);

  // Remove the read-only entry so that the reader misses, and hold its request
  tag = xlate.invalidate(PASID_A, 0, vpn, vpn);
  xlate.wait_invalidation(tag);
  xlate.snapshot_page(PASID_A, vpn);
  xlate.hold_page(PASID_A, vpn);
  post_job(reader);
  start = cycle;
  while (xlate.pending_for(PASID_A, vpn) == 0 && cycle - start < 20000) @(posedge clk);
  if (xlate.pending_for(PASID_A, vpn) == 0) fail("pr_older_answer: the reader never asked");

  // In the second round, answer the reader read-only before the host's answer
  if (round == 1) begin
    xlate.release_oldest(PASID_A, vpn);
    while (xlate.pending_for(PASID_A, vpn) != 0) @(posedge clk);
    repeat (100) @(posedge clk);
    $display("[%0d] pr_older_answer: round 1, read-only answer delivered before SUCCESS", cycle);
  end else begin
    $display("[%0d] pr_older_answer: round 0, reader's request held, the host makes the page writable",
             cycle);
  end

  // Answer SUCCESS and wait for the forced request
  asked_before = xlate.request_count(PASID_A, vpn);
  xlate.release_page_answers();
  start = cycle;
  while (xlate.request_count(PASID_A, vpn) == asked_before && cycle - start < 2000) @(posedge clk);
  if (xlate.request_count(PASID_A, vpn) == asked_before)
    fail($sformatf("pr_older_answer: round %0d, no translation request within 2000 cycles of SUCCESS at cycle %0d",
                   round, xlate.pr_events[index].answer_cycle));
  else if (round == 0 && xlate.pending_for(PASID_A, vpn) < 2)
    fail("pr_older_answer: round 0, the forced request did not pass the older one");
  else
    $display("[%0d] pr_older_answer: round %0d, forced request sent after SUCCESS", cycle, round);

  // Answer the older request read-only, then the rest as the page is now
  xlate.release_oldest(PASID_A, vpn);
  repeat (200) @(posedge clk);
  xlate.release_pages();
  xlate.snapshot_pages.delete();
  wait_job(writer);
  wait_job(reader);
  if (page_access(PASID_A, vpn) != 2'b11) fail("pr_older_answer: page not made writable");
endtask

task automatic test_pr_older_answer();
  pr_bring_up("pr_older_answer", 1);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  pr_older_round(0);
  pr_older_round(1);
  finish_test();
endtask

// Move a job's output or input into a chosen place before it is posted
function automatic void place_output(int unsigned id, longint unsigned va);
  job_t job;
  job = jobs[id];
  job.out_va = va;
  for (int unsigned i = 0; i < job.out_alloc; i++) host_write8(job.pasid, va + i, 8'hA5);
  own_pages(id, job.pasid, va, job.out_alloc);
  build_words(job.code, job.words[6], job.in_va, job.harq_va, job.out_va, job.rec_va, job.words);
  jobs[id] = job;
endfunction

function automatic void place_input(int unsigned id, longint unsigned va);
  job_t job;
  job = jobs[id];
  for (int unsigned i = 0; i < job.in_len; i++)
    host_write8(job.pasid, va + i, byte'(lgz_model_mem_read8(job.pasid, job.in_va + i)));
  job.in_va = va;
  own_pages(id, job.pasid, va, job.in_len);
  build_words(job.code, job.words[6], job.in_va, job.harq_va, job.out_va, job.rec_va, job.words);
  jobs[id] = job;
endfunction

function automatic void post_job(int unsigned id);
  portal.post(id, jobs[id].pasid, jobs[id].priv, jobs[id].deferrable, jobs[id].wq,
              pack_words(jobs[id].words), 64 * $urandom_range(63, 0));
endfunction

// INVALID, FAILURE, code 3 and a SUCCESS that leaves the page without the access, on each stream
typedef struct {
  int stream;
  bit encoder;
  bit [1:0] code;
  bit [1:0] grant;
  bit read_only;
} pr_outcome_t;

task automatic test_pr_invalid_failure();
  pr_outcome_t cases[$];
  code_t code;
  int unsigned id;
  longint unsigned va;
  longint unsigned length;
  cases = '{
      '{1, 0, PR_INVALID, GRANT_ALL, 0},
      '{2, 0, PR_FAILURE, GRANT_ALL, 0},
      '{3, 0, PR_CODE_3, GRANT_ALL, 0},
      '{4, 0, PR_SUCCESS, GRANT_NONE, 0},
      '{1, 0, PR_SUCCESS, GRANT_NONE, 0},
      '{2, 0, PR_INVALID, GRANT_ALL, 0},
      '{3, 0, PR_SUCCESS, GRANT_READ, 1},
      '{4, 0, PR_FAILURE, GRANT_ALL, 1},
      '{3, 0, PR_INVALID, GRANT_ALL, 1},
      '{4, 0, PR_INVALID, GRANT_ALL, 0},
      '{1, 1, PR_FAILURE, GRANT_ALL, 0},
      '{4, 1, PR_INVALID, GRANT_ALL, 0},
      '{1, 1, PR_SUCCESS, GRANT_NONE, 0},
      '{4, 1, PR_SUCCESS, GRANT_READ, 1},
      '{4, 1, PR_CODE_3, GRANT_ALL, 1}
  };
  pr_bring_up("pr_invalid_failure", 3);
  xlate.pr_latency_max = 1500;
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  add_pasid(PASID_B, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  foreach (cases[n]) begin
    if (cases[n].encoder) begin
      code = enc_code(2048, 0, 1, 0);
      code.e = 20000;
      code.ncb = 3 * kpi_of(2048);
      code.block_on_fault = 1;
      id = submit_encode(PASID_A, PR_ENC_WQ, code);
    end else begin
      code = pr_code(cases[n].stream == 1 ? 1056 : 2048);
      code.harq_in = cases[n].stream == 2;
      code.harq_out = cases[n].stream == 2 || cases[n].stream == 3;
      code.out_llr = cases[n].stream == 4;
      id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
    end
    case (cases[n].stream)
      1: begin
        va = jobs[id].in_va;
        length = jobs[id].in_len;
      end
      2, 3: begin
        va = jobs[id].harq_va;
        length = jobs[id].harq_len;
      end
      default: begin
        va = jobs[id].out_va;
        length = cases[n].encoder ? (code.e + 7) / 8 : out_bytes_of(code);
      end
    endcase
    pr_page(PASID_A, last_vpn(va, length), cases[n].read_only, 0, cases[n].code, cases[n].grant);
    jobs[id].expect_status = ST_FAULT;
    $display("[%0d] pr_invalid_failure: job %0d, %s stream %0d, last page %s, code %0d grant %0d",
             cycle, id, cases[n].encoder ? "encoder" : "decoder", cases[n].stream,
             cases[n].read_only ? "read-only" : "absent", cases[n].code, cases[n].grant);

    // Run a job of another PASID beside it
    if (n % 3 == 0) begin
      code = pr_code(1056);
      code.block_on_fault = 0;
      void'(submit(PASID_B, PLAIN_WQ, code, LLR_CODEWORD));
    end
  end
  finish_test();
endtask

// Jobs without block_on_fault on absent and read-only pages end with FAULT and pr 0
task automatic test_pr_no_block();
  code_t code;
  int unsigned id;
  pr_bring_up("pr_no_block", PR_CAPACITY);
  xlate.pr_latency_max = 1500;
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  for (int n = 0; n < 6; n++) begin
    if (n >= 4) begin
      code = enc_code(2048);
      id = submit_encode(PASID_A, n == 4 ? PR_ENC_WQ : PLAIN_ENC_WQ, code);
      pr_page(PASID_A, last_vpn(jobs[id].out_va, (code.e + 7) / 8), n == 5, 0);
    end else begin
      code = pr_code(2048);
      code.block_on_fault = 0;
      code.harq_in = n == 1;
      code.harq_out = n >= 1;
      id = submit(PASID_A, n % 2 ? PLAIN_WQ : PR_WQ, code, LLR_CODEWORD);
      case (n)
        0: pr_page(PASID_A, (jobs[id].in_va >> 12) + 1, 0, 0);
        1: pr_page(PASID_A, last_vpn(jobs[id].harq_va, jobs[id].harq_len), 0, 0);
        2: pr_page(PASID_A, jobs[id].harq_va >> 12, 1, 0);
        default: pr_page(PASID_A, last_vpn(jobs[id].out_va, out_bytes_of(code)), 1, 0);
      endcase
    end
    jobs[id].expect_status = ST_FAULT;
    $display("[%0d] pr_no_block: job %0d without block_on_fault meets a missing page", cycle, id);
  end
  wait_all_done();
  if (xlate.pr_sent != 0) fail($sformatf("pr_no_block: %0d page requests sent", xlate.pr_sent));
  finish_test();
endtask

// block_on_fault on a work queue without pr_enable: code 14 after every other check
task automatic test_pr_not_enabled();
  code_t code;
  int unsigned id;
  pr_bring_up("pr_not_enabled", 2);
  xlate.pr_latency_max = 1000;
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  for (int n = 0; n < 6; n++) begin
    code = n >= 3 ? enc_code(1024) : pr_code(1024);
    code.block_on_fault = 1;
    if (n == 1) code.f1 = 1024;
    if (n == 4) code.k = 1030;
    id = n >= 3 ? submit_encode(PASID_A, PLAIN_ENC_WQ, code) :
        submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD);
    pr_buffer(PASID_A, jobs[id].in_va, jobs[id].in_len, 0, 0);
    jobs[id].expect_status = ST_DESC_ERROR;
    $display("[%0d] pr_not_enabled: job %0d with block_on_fault on queue %0d%s", cycle, id,
             jobs[id].wq, n == 1 ? ", f1 = K" : n == 4 ? ", K 1030" : "");
  end
  wait_all_done();

  // Allow page requests on the plain decoder queue and run the same job there
  setup_pr_wq(PLAIN_WQ, 0, 1);
  code = pr_code(1024);
  id = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD);
  pr_buffer(PASID_A, jobs[id].in_va, jobs[id].in_len, 0, 0);
  $display("[%0d] pr_not_enabled: the same job once queue %0d has pr_enable", cycle, PLAIN_WQ);
  wait_all_done();
  setup_pr_wq(PLAIN_WQ, 0, 0);
  code = pr_code(1024);
  id = submit(PASID_A, PLAIN_WQ, code, LLR_CODEWORD);
  jobs[id].expect_status = ST_DESC_ERROR;
  $display("[%0d] pr_not_enabled: again once pr_enable is cleared", cycle);
  finish_test();
endtask

// PR_ALLOC of 1 with faults on several streams at once
task automatic test_pr_alloc_one();
  code_t code;
  int unsigned ids[$];
  int unsigned id;
  bit tags[16];
  int unsigned tag_count;
  pr_bring_up("pr_alloc_one", 1);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  add_pasid(PASID_B, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  for (int round = 0; round < 2; round++) begin
    code = pr_code(2048);
    code.harq_in = 1;
    code.harq_out = 1;
    id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 1);
    pr_buffer(PASID_A, jobs[id].in_va, jobs[id].in_len, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    pr_buffer(PASID_A, jobs[id].harq_va, jobs[id].harq_len, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    ids.push_back(id);
    code = pr_code(1056);
    id = submit(PASID_B, PR_WQ, code, LLR_CODEWORD);
    pr_buffer(PASID_B, jobs[id].in_va, jobs[id].in_len, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    pr_buffer(PASID_B, jobs[id].out_va, out_bytes_of(code), 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    ids.push_back(id);
    code = enc_code(2048);
    code.block_on_fault = 1;
    id = submit_encode(PASID_B, PR_ENC_WQ, code);
    pr_buffer(PASID_B, jobs[id].in_va, jobs[id].in_len, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    pr_buffer(PASID_B, jobs[id].out_va, (code.e + 7) / 8, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 300);
    ids.push_back(id);
    $display("[%0d] pr_alloc_one: round %0d, three jobs with every data page absent", cycle, round);
  end
  wait_all_done();
  foreach (xlate.pr_events[e]) tags[xlate.pr_events[e].tag] = 1;
  foreach (tags[t]) tag_count += tags[t];
  $display("pr_alloc_one: %0d page requests on %0d tags, at most %0d outstanding",
           xlate.pr_events.size(), tag_count, xlate.pr_max_outstanding);
  if (tag_count < 4) fail($sformatf("pr_alloc_one: page requests on %0d tags only", tag_count));
  if (xlate.pr_max_outstanding != 1)
    fail($sformatf("pr_alloc_one: %0d page requests outstanding at once",
                   xlate.pr_max_outstanding));
  finish_test();
endtask

// Note the last output burst of each watched job, by its physical output pages
int unsigned output_page_job[longint unsigned];
longint last_output_aw[int unsigned];

always @(posedge clk) begin
  if (rst_n && m_awvalid && m_awready && output_page_job.exists(m_awaddr >> 12))
    last_output_aw[output_page_job[m_awaddr>>12]] = cycle;
end

function automatic void watch_output(int unsigned id);
  longint unsigned pa;
  longint unsigned length;
  length = out_bytes_of(jobs[id].code);
  for (longint unsigned vpn = jobs[id].out_va >> 12; vpn <= last_vpn(jobs[id].out_va, length); vpn++)
    if (va_to_pa(jobs[id].pasid, vpn << 12, pa)) output_page_job[pa>>12] = id;
endfunction

// The other pipeline keeps its rate while one pipeline's job waits 20,000 cycles for a page,
// first on its output write, then on its HARQ write, each with a later CB of its TB and a
// retransmission on its HARQ image queued behind it
task automatic test_pr_other_rate();
  localparam int WAIT = 20000;
  localparam int WAIT_HARQ = 10000;
  localparam int OTHER_JOBS = 10;
  code_t code;
  int unsigned waiting;
  int unsigned later_cb;
  int unsigned retransmission;
  int unsigned others[$];
  int index;
  longint window_start;
  longint window_end;
  longint starts[2][$];
  longint ends[$];
  logic [31:0] counts[2];
  logic [31:0] data;
  int other;
  real per_job;
  real limit;
  limit = real'(PR_PIPE_JOB_CYCLES) / 0.9;
  pr_bring_up("pr_other_rate", 1);
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  memory.ready_percent = 100;
  memory.data_percent = 100;
  memory.latency_min = 20;
  memory.latency_max = 40;
  memory.write_latency_min = 20;
  memory.write_latency_max = 40;
  xlate.ready_percent = 100;
  xlate.answer_percent = 100;
  portal.issue_percent = 100;
  portal.bready_percent = 100;
  if (DEC_NUM < 2) fail("pr_other_rate: the build has one decoder pipeline");

  for (int phase = 0; phase < 2; phase++) begin
    // The waiting job opens a TB on a context and writes a HARQ image
    code = pr_code(6144);
    code.harq_out = 1;
    code.tb = 1;
    code.tb_first = 1;
    code.tb_ctx = 5 + phase;
    code.block_on_fault = 1;
    waiting = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
    if (phase == 0)
      pr_page(PASID_A, jobs[waiting].out_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, WAIT);
    else
      pr_page(PASID_A, (jobs[waiting].harq_va >> 12) + 2, 1, 0, PR_SUCCESS, GRANT_ASKED, 0, 0,
              WAIT_HARQ);
    code = pr_code(1056);
    code.tb = 1;
    code.tb_last = 1;
    code.tb_ctx = 5 + phase;
    code.block_on_fault = 0;
    later_cb = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
    code = pr_code(6144);
    code.harq_in = 1;
    code.harq_out = 1;
    code.block_on_fault = 0;
    retransmission = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, jobs[waiting].harq_va);
    $display("[%0d] pr_other_rate: phase %0d, job %0d waits %0d cycles on its %s, jobs %0d and %0d behind it",
             cycle, phase, waiting, phase == 0 ? WAIT : WAIT_HARQ, phase == 0 ? "output" : "HARQ write", later_cb,
             retransmission);
    wait_started(waiting);

    // Keep the other pipeline busy with back-to-back jobs of another PASID and queue
    others.delete();
    for (int i = 0; i < (phase == 0 ? OTHER_JOBS : OTHER_JOBS / 2); i++) begin
      code = default_code(6144);
      code.harq_in = 1;
      code.harq_out = 1;
      code.half_iters = 11;
      code.window = 32;
      others.push_back(submit(PASID_B, PLAIN_WQ, code, LLR_CODEWORD, 1, 0, 0, 0, 1));
      watch_output(others[$]);
    end
    wait_pr_request("pr_other_rate", PASID_A,
                    phase == 0 ? jobs[waiting].out_va >> 12 : (jobs[waiting].harq_va >> 12) + 2,
                    1, 40000, index);
    window_start = index >= 0 ? xlate.pr_events[index].sent_cycle : cycle;
    window_end = window_start + (phase == 0 ? WAIT : WAIT_HARQ);

    // Note each decode start of each pipeline during the wait, from its statistics. Records
    // are no measure here, because a job of the other PASID may wait in the blocked pipeline
    // and hold its flow's later records.
    foreach (starts[p]) starts[p].delete();
    for (int p = 0; p < DEC_NUM; p++) apb.read(REG_STAT_DEC_JOBS + REG_STAT_DEC_STRIDE * p, counts[p]);
    while (cycle < window_end - 200) begin
      for (int p = 0; p < DEC_NUM; p++) begin
        apb.read(REG_STAT_DEC_JOBS + REG_STAT_DEC_STRIDE * p, data);
        if (data != counts[p]) starts[p].push_back(cycle);
        counts[p] = data;
      end
    end
    wait_all_done();
    other = starts[0].size() > starts[1].size() ? 0 : 1;
    $display("pr_other_rate: phase %0d, %0d and %0d decode starts on pipelines 0 and 1 in the wait",
             phase, starts[0].size(), starts[1].size());
    if (starts[1 - other].size() > 1)
      fail($sformatf("pr_other_rate: phase %0d, the waiting pipeline took %0d decode starts",
                     phase, starts[1 - other].size()));
    if (starts[other].size() < 4) begin
      fail($sformatf("pr_other_rate: phase %0d, only %0d decode starts on the other pipeline",
                     phase, starts[other].size()));
      continue;
    end
    per_job = real'(starts[other][$] - starts[other][0]) / real'(starts[other].size() - 1);
    $display("pr_other_rate: phase %0d, pipeline %0d: %0.1f cycles between decode starts over %0d starts",
             phase, other, per_job, starts[other].size());

    // Take the rate from the ends of the other jobs' outputs inside the wait
    ends.delete();
    foreach (others[i])
      if (last_output_aw.exists(others[i]) && last_output_aw[others[i]] > window_start &&
          last_output_aw[others[i]] < window_end)
        ends.push_back(last_output_aw[others[i]]);
    ends.sort();
    if (ends.size() < 3) begin
      fail($sformatf("pr_other_rate: phase %0d, only %0d other jobs wrote their output in the wait",
                     phase, ends.size()));
      continue;
    end
    per_job = real'(ends[$] - ends[0]) / real'(ends.size() - 1);
    $display("pr_other_rate: phase %0d, %0.1f cycles per job between output ends over %0d jobs, limit %0.1f (90%% of the rate of the %0d cycles per job of the specification's throughput case)",
             phase, per_job, ends.size(), limit, PR_PIPE_JOB_CYCLES);
    if (per_job > limit)
      fail($sformatf("pr_other_rate: phase %0d, %0.1f cycles per job, above %0.1f", phase, per_job,
                     limit));
  end
  finish_test();
endtask

// A flow on a page request queue keeps submitting short jobs behind its waiting head, while
// other queues run: at most PR_POOL decoder entries belong to page request queues, and the other
// queues' jobs keep ending
localparam int PR_POOL_DEC = 4;
bit pool_watch;
int unsigned pool_max;
int unsigned pool_violations;

always @(negedge clk) begin
  int unsigned held;
  if (pool_watch && rst_n) begin
    held = 0;
    foreach (jobs[id])
      if (jobs[id].wq == PR_WQ && jobs[id].dispatched && jobs[id].dec_engine &&
          jobs[id].state == JOB_ACCEPTED)
        held++;
    if (held > pool_max) pool_max = held;
    if (held > PR_POOL_DEC) begin
      if (pool_violations == 0)
        fail($sformatf("pr_pool_flow: %0d decoder entries held by page request queue jobs, PR_POOL %0d",
                       held, PR_POOL_DEC));
      pool_violations++;
    end
  end
end

task automatic test_pr_pool_flow();
  localparam int WAIT = 10000;
  code_t code;
  int unsigned head;
  int unsigned flow[$];
  int unsigned others[$];
  int index;
  longint window_start;
  int unsigned ended;
  pr_bring_up("pr_pool_flow", 1);
  apb.write(REG_PR_POOL, {20'd0, 4'd7, 4'd0, 4'(PR_POOL_DEC)});
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  add_pasid(PASID_C, PR_WQ_MASK);
  if (DEC_NUM < 2) fail("pr_pool_flow: the build has one decoder pipeline");
  pool_watch = 1;

  code = pr_code(1056);
  head = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_A, jobs[head].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, WAIT);
  for (int i = 0; i < 16; i++) flow.push_back(submit(PASID_A, PR_WQ, default_code(40)));
  $display("[%0d] pr_pool_flow: job %0d waits %0d cycles for its input, 16 short jobs behind it",
           cycle, head, WAIT);
  for (int i = 0; i < 16; i++) begin
    code = default_code(512);
    code.half_iters = 6;
    others.push_back(submit(i % 2 ? PASID_C : PASID_B, i % 2 ? PLAIN_WQ_2 : PLAIN_WQ, code));
  end
  wait_pr_request("pr_pool_flow", PASID_A, jobs[head].in_va >> 12, 0, 20000, index);
  window_start = index >= 0 ? xlate.pr_events[index].sent_cycle : cycle;
  wait_all_done();
  pool_watch = 0;
  foreach (others[i])
    if (jobs[others[i]].record_cycle > window_start &&
        jobs[others[i]].record_cycle < window_start + WAIT)
      ended++;
  $display("pr_pool_flow: %0d jobs of other queues ended during the wait, at most %0d entries held by the page request queue (PR_POOL %0d)",
           ended, pool_max, PR_POOL_DEC);
  if (ended < 12)
    fail($sformatf("pr_pool_flow: only %0d jobs of other queues ended during the wait", ended));
  if (pool_max < 2)
    fail($sformatf("pr_pool_flow: the flow held at most %0d entries, the pool was never tried",
                   pool_max));
  finish_test();
endtask

// Aborts of a PASID row and of a work queue, while a page request is outstanding and while a
// stream waits for allocation
task automatic wait_abort_done(string test, int unsigned id, int event_index, bit after_answer);
  logic [31:0] data;
  longint start;
  start = cycle;
  do begin
    apb.read(REG_CMD_STATUS, data);
  end while (!data[1] && cycle - start < 40000);
  if (!data[1]) fail($sformatf("%s: abort never reported done", test));
  if (after_answer && event_index >= 0 && xlate.pr_events[event_index].answer_cycle == 0)
    fail($sformatf("%s: abort done at cycle %0d before the page response", test, cycle));
  wait_job(id);
  if (jobs[id].record[0][7:0] != ST_ABORTED)
    fail($sformatf("%s: job %0d ended with status %0d, not ABORTED", test, id,
                   jobs[id].record[0][7:0]));
  $display("[%0d] %s: job %0d aborted, command done", cycle, test, id);
endtask

task automatic test_pr_abort();
  code_t code;
  int unsigned id;
  int unsigned holder;
  int index;
  pr_bring_up("pr_abort", 1);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  add_pasid(PASID_B, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  add_pasid(PASID_C, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);

  // Row abort while the request is outstanding
  code = pr_code(1056);
  id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_A, jobs[id].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 1000);
  jobs[id].allow_aborted = 1;
  jobs[id].expect_status = -1;
  wait_pr_request("pr_abort", PASID_A, jobs[id].in_va >> 12, 0, 20000, index);
  $display("[%0d] pr_abort: abort of pasid %h's row with its page request outstanding", cycle,
           PASID_A);
  run_command(CMD_OP_ABORT, 0, pasid_set(PASID_A) * 4);
  wait_abort_done("pr_abort", id, index, 1);
  run_command(CMD_OP_RELEASE, 0, pasid_set(PASID_A) * 4);

  // Work-queue abort while the request is outstanding
  code = enc_code(2048);
  code.block_on_fault = 1;
  id = submit_encode(PASID_C, PR_ENC_WQ, code);
  pr_page(PASID_C, last_vpn(jobs[id].out_va, (code.e + 7) / 8), 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0,
          1000);
  jobs[id].allow_aborted = 1;
  jobs[id].expect_status = -1;
  wait_pr_request("pr_abort", PASID_C, last_vpn(jobs[id].out_va, (code.e + 7) / 8), 1, 20000,
                  index);
  $display("[%0d] pr_abort: abort of queue %0d with a page request outstanding", cycle, PR_ENC_WQ);
  run_command(CMD_OP_ABORT, 1, PR_ENC_WQ);
  wait_abort_done("pr_abort", id, index, 1);
  run_command(CMD_OP_RELEASE, 1, PR_ENC_WQ);

  // Aborts while a stream waits for allocation behind another PASID's request
  for (int target_wq = 0; target_wq < 2; target_wq++) begin
    code = pr_code(1056);
    holder = submit(PASID_B, PR_WQ, code, LLR_CODEWORD);
    pr_page(PASID_B, jobs[holder].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 2000);
    wait_pr_request("pr_abort", PASID_B, jobs[holder].in_va >> 12, 0, 20000, index);
    code = enc_code(2048);
    code.block_on_fault = 1;
    id = submit_encode(target_wq ? PASID_C : PASID_A, PR_ENC_WQ, code);
    pr_page(jobs[id].pasid, jobs[id].in_va >> 12, 0, 0);
    jobs[id].allow_aborted = 1;
    jobs[id].expect_status = -1;
    wait_lacking_read("pr_abort", jobs[id].pasid, jobs[id].in_va >> 12, 20000);
    repeat (40) @(posedge clk);
    $display("[%0d] pr_abort: abort of %s while job %0d waits for allocation", cycle,
             target_wq ? "the encoder queue" : "the row", id);
    if (target_wq) run_command(CMD_OP_ABORT, 1, PR_ENC_WQ);
    else run_command(CMD_OP_ABORT, 0, pasid_set(PASID_A) * 4);
    wait_abort_done("pr_abort", id, -1, 0);
    if (xlate.pr_events[index].answer_cycle != 0)
      fail($sformatf("pr_abort: job %0d waiting for allocation ended only after the response", id));
    if (jobs[id].pr_seen != 0)
      fail($sformatf("pr_abort: job %0d sent a page request after its abort", id));
    if (target_wq) run_command(CMD_OP_RELEASE, 1, PR_ENC_WQ);
    else run_command(CMD_OP_RELEASE, 0, pasid_set(PASID_A) * 4);
    wait_job(holder);
  end
  finish_test();
endtask

// Move a page to another physical page with its bytes, as a host does before an invalidation
function automatic void move_page(int unsigned pasid, longint unsigned vpn);
  longint unsigned old_ppn;
  longint unsigned new_ppn;
  old_ppn = pt_4k[key(pasid, vpn)].ppn;
  new_ppn = alloc_ppn();
  for (int line = 0; line < 64; line++)
    phys_line[(new_ppn<<6)+line] = phys_read_line((old_ppn << 12) + 64 * line);
  pt_4k[key(pasid, vpn)].ppn = new_ppn;
  if (page_owner.exists(old_ppn)) page_owner[new_ppn] = page_owner[old_ppn];
  pa_vpage[new_ppn] = vpn;
endfunction

// Invalidations of the page while its page request, and then its forced translation request,
// are outstanding
task automatic test_pr_invalidate();
  code_t code;
  int unsigned id;
  int index;
  int unsigned asked_before;
  logic [7:0] tag;
  longint start;
  longint unsigned vpn;
  pr_bring_up("pr_invalidate", 2);
  add_pasid(PASID_A, PR_WQ_MASK);

  // The invalidation completes while the page request waits for its answer
  code = pr_code(2048);
  id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  vpn = jobs[id].in_va >> 12;
  pr_page(PASID_A, vpn, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 50, 1);
  wait_pr_request("pr_invalidate", PASID_A, vpn, 0, 20000, index);
  tag = xlate.invalidate(PASID_A, 0, vpn, vpn);
  start = cycle;
  while (!xlate.inv_done[tag] && cycle - start < 3000) @(posedge clk);
  if (!xlate.inv_done[tag])
    fail("pr_invalidate: invalidation of the requested page waits for the page response");
  else $display("[%0d] pr_invalidate: invalidation done with the page request outstanding", cycle);
  xlate.release_page_answers();
  wait_job(id);

  // The invalidation waits for the forced translation request, whose answer is not installed
  code = pr_code(2048);
  id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  vpn = jobs[id].out_va >> 12;
  pr_page(PASID_A, vpn, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 50, 1);
  wait_pr_request("pr_invalidate", PASID_A, vpn, 1, 40000, index);
  xlate.snapshot_page(PASID_A, vpn);
  xlate.hold_page(PASID_A, vpn);
  asked_before = xlate.request_count(PASID_A, vpn);
  xlate.release_page_answers();
  start = cycle;
  while (xlate.pending_for(PASID_A, vpn) == 0 && cycle - start < 2000) @(posedge clk);
  if (xlate.pending_for(PASID_A, vpn) == 0) fail("pr_invalidate: no translation request after SUCCESS");
  move_page(PASID_A, vpn);
  tag = xlate.invalidate(PASID_A, 0, vpn, vpn);
  repeat (300) @(posedge clk);
  if (xlate.inv_done[tag])
    fail("pr_invalidate: invalidation done while the forced translation request was outstanding");
  $display("[%0d] pr_invalidate: page moved and invalidated with the forced request outstanding",
           cycle);
  xlate.release_oldest(PASID_A, vpn);
  xlate.wait_invalidation(tag);
  repeat (100) @(posedge clk);
  xlate.release_pages();
  wait_all_done();
  if (xlate.request_count(PASID_A, vpn) - asked_before < 2)
    fail($sformatf("pr_invalidate: %0d translation requests after SUCCESS, the stale answer was used",
                   xlate.request_count(PASID_A, vpn) - asked_before));
  finish_test();
endtask

// Reset with page requests outstanding, an access in the first cycle after it, and a fault on
// the same streams right after it
task automatic test_pr_reset();
  code_t code;
  int unsigned id;
  int unsigned decode;
  int unsigned encode;
  int index;
  int unsigned dropped;
  logic [31:0] data;
  bit done;
  pr_bring_up("pr_reset", PR_CAPACITY);
  add_pasid(PASID_A, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  code = pr_code(1056);
  decode = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_A, jobs[decode].in_va >> 12, 0, 0, PR_FAILURE, GRANT_ALL, 0, 0, 4000);
  code = enc_code(1056);
  code.block_on_fault = 1;
  encode = submit_encode(PASID_A, PR_ENC_WQ, code);
  pr_page(PASID_A, jobs[encode].in_va >> 12, 0, 0, PR_FAILURE, GRANT_ALL, 0, 0, 4000);
  wait_pr_request("pr_reset", PASID_A, jobs[decode].in_va >> 12, 0, 20000, index);
  wait_pr_request("pr_reset", PASID_A, jobs[encode].in_va >> 12, 0, 20000, index);
  dropped = xlate.pr_dropped;
  $display("[%0d] pr_reset: reset with %0d page requests outstanding", cycle,
           xlate.pr_outstanding());

  // Reset, and read VERSION with its setup phase in the cycle in which reset rises
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (8) @(posedge clk);
  if (xlate.pr_dropped - dropped != 2)
    fail($sformatf("pr_reset: the agent dropped %0d page requests, expected 2",
                   xlate.pr_dropped - dropped));
  @(negedge clk);
  done = 0;
  fork
    begin
      apb.read(REG_VERSION, data);
      done = 1;
    end
  join_none
  set_reset(1);
  clear_counts();
  wait (done);
  if (data !== 32'h0001_0002) fail($sformatf("pr_reset: first access after reset read VERSION %h", data));

  // Configure again and fault on the same streams at once, with other answers
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  setup_pr_wq(PR_WQ, 0, 1);
  setup_pr_wq(PR_ENC_WQ, 1, 1);
  apb.write(REG_PR_ALLOC, PR_CAPACITY);
  add_pasid(PASID_B, PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  code = pr_code(1056);
  id = submit(PASID_B, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_B, jobs[id].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 60);
  code = enc_code(1056);
  code.block_on_fault = 1;
  id = submit_encode(PASID_B, PR_ENC_WQ, code);
  pr_page(PASID_B, jobs[id].in_va >> 12, 0, 0, PR_INVALID, GRANT_ALL, 0, 0, 60);
  jobs[id].expect_status = ST_FAULT;
  $display("[%0d] pr_reset: new jobs of pasid %h fault on the same streams", cycle, PASID_B);
  wait_all_done();
  foreach (xlate.pr_events[e]) begin
    if (xlate.pr_events[e].pasid == PASID_B && xlate.pr_events[e].tag != 4'd0 &&
        xlate.pr_events[e].tag != 4'd4)
      fail($sformatf("pr_reset: page request after reset on tag %0d, expected 0 and 4",
                     xlate.pr_events[e].tag));
  end
  finish_test();
endtask

// Responses whose tag has no outstanding request change nothing and are logged with code 5
task automatic test_pr_stray();
  code_t code;
  int unsigned id;
  int index;
  logic [3:0] expected_tags[$];
  logic [31:0] data;
  pr_bring_up("pr_stray", 2);
  add_pasid(PASID_A, PR_WQ_MASK);
  apb.expect_read(REG_ERRLOG_COUNT, 0);

  // Tags of no stream, an idle stream and, with two pipelines, pipeline 1's HARQ read
  xlate.send_stray(4'd7, PR_SUCCESS);
  xlate.send_stray(4'd3, PR_FAILURE);
  xlate.send_stray(4'd9, PR_INVALID);
  expected_tags = '{4'd7, 4'd3, 4'd9};
  repeat (50) @(posedge clk);

  // A stray on another tag while a request is outstanding, then on the answered tag
  code = pr_code(1056);
  id = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_A, jobs[id].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, 2000);
  wait_pr_request("pr_stray", PASID_A, jobs[id].in_va >> 12, 0, 20000, index);
  xlate.send_stray(4'd4, PR_INVALID);
  expected_tags.push_back(4'd4);
  wait_job(id);
  if (index >= 0) begin
    xlate.send_stray(xlate.pr_events[index].tag, PR_FAILURE);
    expected_tags.push_back(xlate.pr_events[index].tag);
  end
  repeat (50) @(posedge clk);
  $display("[%0d] pr_stray: %0d strays sent, checking the error log", cycle, xlate.pr_strays_sent);

  // Read the log: code 5, the tag as reason, WQ and PASID 0
  apb.read(REG_ERRLOG_COUNT, data);
  if (data[4:0] != expected_tags.size() || data[31])
    fail($sformatf("pr_stray: error log count reads %h, expected %0d entries", data,
                   expected_tags.size()));
  foreach (expected_tags[i]) begin
    apb.read(REG_ERRLOG_HEAD, data);
    if (data !== {17'd0, 3'd0, expected_tags[i], 8'd5})
      fail($sformatf("pr_stray: log entry %0d reads %h, expected code 5 reason %0d", i, data,
                     expected_tags[i]));
    apb.expect_read(REG_ERRLOG_PASID, 0);
    apb.write(REG_ERRLOG_POP, 0);
  end
  apb.expect_read(REG_ERRLOG_COUNT, 0);
  finish_test();
endtask

// Random traffic with random absent and read-only pages and random answers
function automatic void pr_random_pages(int unsigned id, longint unsigned va,
                                        longint unsigned length, bit write, int percent);
  bit [1:0] code;
  bit [1:0] grant;
  int draw;
  for (longint unsigned vpn = va >> 12; vpn <= (va + length - 1) >> 12; vpn++) begin
    if ($urandom_range(99, 0) >= percent) continue;
    draw = $urandom_range(99, 0);
    code = draw < 70 ? PR_SUCCESS : draw < 80 ? PR_INVALID : draw < 90 ? PR_FAILURE : PR_CODE_3;
    draw = $urandom_range(99, 0);
    grant = draw < 70 ? GRANT_ALL : draw < 90 ? GRANT_ASKED : draw < 95 ? GRANT_READ : GRANT_NONE;
    pr_page(jobs[id].pasid, vpn, write && $urandom_range(1, 0), 0, code, grant,
            grant == GRANT_ASKED && write);
    jobs[id].expect_status = -1;
  end
endfunction

task automatic test_pr_random();
  int unsigned count;
  int unsigned pasids[3] = '{PASID_A, PASID_B, PASID_C};
  code_t code;
  int unsigned id;
  int unsigned pasid;
  bit block;
  int percent;
  count = 10;
  void'($value$plusargs("JOBS=%d", count));
  pr_bring_up("pr_random", $urandom_range(PR_CAPACITY, 1));
  xlate.pr_latency_max = 1500;
  foreach (pasids[i]) add_pasid(pasids[i], PR_WQ_MASK, 64, 0, 0, BOTH_OPCODES);
  for (int n = 0; n < count; n++) begin
    pasid = pasids[$urandom_range(2, 0)];
    block = $urandom_range(99, 0) < 75;
    percent = block ? 30 : 5;
    if ($urandom_range(99, 0) < 25) begin
      code = enc_code(k_size($urandom_range(187, 0)));
      code.block_on_fault = block;
      id = submit_encode(pasid, block ? PR_ENC_WQ : ($urandom_range(1, 0) ? PR_ENC_WQ : PLAIN_ENC_WQ),
                         code);
      pr_random_pages(id, jobs[id].in_va, jobs[id].in_len, 0, percent);
      pr_random_pages(id, jobs[id].out_va, (code.e + 7) / 8, 1, percent);
    end else begin
      code = default_code($urandom_range(7, 0) == 0 ? 6144 : k_size($urandom_range(140, 0)));
      code.half_iters = $urandom_range(4, 2);
      code.harq_in = $urandom_range(1, 0);
      code.harq_out = $urandom_range(1, 0);
      code.out_llr = $urandom_range(1, 0);
      code.block_on_fault = block;
      id = submit(pasid, block ? PR_WQ : ($urandom_range(1, 0) ? PR_WQ : PLAIN_WQ), code,
                  LLR_CODEWORD, 1, 0, 0, 0, code.harq_in);
      pr_random_pages(id, jobs[id].in_va, jobs[id].in_len, 0, percent);
      if (code.harq_in || code.harq_out)
        pr_random_pages(id, jobs[id].harq_va, jobs[id].harq_len, code.harq_out, percent);
      pr_random_pages(id, jobs[id].out_va, out_bytes_of(code), 1, percent);
    end
    $display("[%0d] pr_random: job %0d pasid %h K %0d%s", cycle, id, pasid, code.k,
             block ? " with block_on_fault" : "");
    repeat ($urandom_range(1000, 0)) @(posedge clk);
  end
  finish_test();
endtask

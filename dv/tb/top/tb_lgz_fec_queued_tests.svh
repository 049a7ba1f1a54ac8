// Queued transport-block CB tests

localparam int QUEUED_FILLERS = 16;
localparam int unsigned QUEUED_WQ = 1;
localparam int unsigned GOING_WQ = 2;
localparam int unsigned BLOCKER_WQ = 4;
localparam int unsigned BLOCKER_WQ_SECOND = 5;

// Post K=40 jobs of another PASID, the first ones with their input translation held so that
// they stop every decoder pipeline. The jobs alternate between two work queues, because the
// jobs of one bucket hold at most 8 of the decoder's 14 entries.
function automatic void post_blockers(int count, int held, ref int unsigned blockers[$]);
  code_t code;
  int unsigned id;
  code = default_code(40);
  code.half_iters = 2;
  for (int n = 0; n < count; n++) begin
    id = submit(PASID_B, n % 2 == 0 ? BLOCKER_WQ : BLOCKER_WQ_SECOND, code, LLR_RANDOM);
    if (n < held) xlate.hold_page(PASID_B, jobs[id].in_va >> 12);
    blockers.push_back(id);
  end
endfunction

// Wait until the blockers are accepted and the dispatch has stopped behind them, then check
// that neither blocker bucket holds more than its share
task automatic settle_blockers(int unsigned blockers[$]);
  int unsigned by_queue[2][$];
  int left[2];
  foreach (blockers[i]) wait_accepted(blockers[i]);
  repeat (300) @(posedge clk);
  foreach (blockers[i]) by_queue[jobs[blockers[i]].wq == BLOCKER_WQ_SECOND].push_back(blockers[i]);
  count_left(by_queue[0], BLOCKER_WQ, left[0]);
  count_left(by_queue[1], BLOCKER_WQ_SECOND, left[1]);
  if (left[0] > BUCKET_HOLD_MAX || left[1] > BUCKET_HOLD_MAX)
    fail($sformatf("tb_abort_queued: %0d and %0d blockers of queues %0d and %0d out of their queues, a bucket holds at most %0d",
                   left[0], left[1], BLOCKER_WQ, BLOCKER_WQ_SECOND, BUCKET_HOLD_MAX));
endtask

// Wait until the job unit has taken a job
task automatic wait_dispatched(string phase, int unsigned id);
  int unsigned waited;
  while (!jobs[id].dispatched && jobs[id].state != JOB_DONE && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (!jobs[id].dispatched)
    fail($sformatf("tb_abort_queued: %s, job %0d was not dispatched within %0d cycles", phase, id,
                   waited));
endtask

// End one CB of a 3-CB block before any engine starts it.
//
// The pipelines are held first, so the block's CBs wait in the job table after validation, or
// with the fillers before dispatch. The CB on the queued work queue is the first CB or the last
// one, and the other two sit on another work queue of the same PASID, dispatched in block
// order. A first CB held before dispatch is followed by the other two only after its record. A
// work-queue abort or a drain of the queued work queue is written while the CB waits, and the
// pipelines are released. A fresh block of another PASID then runs on the same context, which
// the block's last CB must have closed, whether it ran or was aborted.
task automatic queued_phase(string phase, int ctx, bit drain, bit first_queued, bit undispatched);
  code_t codes[$];
  longint unsigned inputs[$];
  int unsigned block[$];
  int unsigned blockers[$];
  int unsigned next[$];
  int unsigned target;
  int queued;
  int fillers;
  $display("[%0d] tb_abort_queued: %s, context %0d", cycle, phase, ctx);
  codes.push_back(tb_code(512, 0, ctx, 1, 0));
  codes.push_back(tb_code(1056, 11, ctx, 0, 0));
  codes.push_back(tb_code(1056, 0, ctx, 0, 1));
  codes[2].out_llr = 1;
  tb_inputs(PASID_A, codes, inputs);
  queued = first_queued ? 0 : 2;
  fillers = undispatched ? QUEUED_FILLERS : 0;

  // Hold the pipelines and post the CBs in block order
  post_blockers(DEC_NUM + (first_queued ? fillers : 0), DEC_NUM, blockers);
  settle_blockers(blockers);
  for (int c = 0; c < 3; c++) begin
    if (first_queued && c == 1 && undispatched) break;
    if (!first_queued && c == 2 && undispatched) begin
      post_blockers(fillers, 0, blockers);
      settle_blockers(blockers);
    end
    block.push_back(submit(PASID_A, c == queued ? QUEUED_WQ : GOING_WQ, codes[c], LLR_CODEWORD,
                           1, 0, 0, inputs[c]));
    if (!(undispatched && c == queued)) wait_dispatched(phase, block[c]);
  end
  target = block[queued];
  if (!drain) begin
    jobs[target].allow_aborted = 1;
    jobs[target].expect_status = ST_ABORTED;
  end
  repeat (300) @(posedge clk);

  // Check that the CB waits where the phase needs it
  if (jobs[target].input_reads != 0 || jobs[target].state == JOB_DONE)
    fail($sformatf("tb_abort_queued: %s, CB %0d started before the command", phase, target));
  if (jobs[target].dispatched == undispatched)
    fail($sformatf("tb_abort_queued: %s, CB %0d is %sdispatched at the command", phase, target,
                   undispatched ? "" : "not "));

  // Abort or drain the queued work queue, then let the pipelines go
  apb.write(REG_CMD, {16'd0, 8'(QUEUED_WQ), 5'd0, 1'b1, drain ? 2'd2 : 2'd1});
  repeat (100) @(posedge clk);
  xlate.release_pages();
  wait_command();
  release_target(1, QUEUED_WQ);
  wait_job(target);
  $display("[%0d] tb_abort_queued: %s, CB %0d ended with status %0d after %0d input reads", cycle,
           phase, target, jobs[target].status, jobs[target].input_reads);
  if (!drain && jobs[target].status != ST_ABORTED)
    fail($sformatf("tb_abort_queued: %s, CB %0d ended with status %0d, expected ABORTED", phase,
                   target, jobs[target].status));
  if (!drain && jobs[target].input_reads != 0)
    fail($sformatf("tb_abort_queued: %s, aborted CB %0d read its input", phase, target));

  // Continue the block after a queued first CB
  if (first_queued && undispatched) begin
    for (int c = 1; c < 3; c++) begin
      block.push_back(submit(PASID_A, GOING_WQ, codes[c], LLR_CODEWORD, 1, 0, 0, inputs[c]));
    end
  end
  wait_all_done();
  $display("[%0d] tb_abort_queued: %s, block ends with status %0d, %0d, %0d, last word 0 %h",
           cycle, phase, jobs[block[0]].status, jobs[block[1]].status, jobs[block[2]].status,
           jobs[block[2]].record[0]);
  if (drain) expect_tb_pass("tb_abort_queued", block[2]);
  else if (first_queued && jobs[block[2]].record[0][16+FLAG_TB_CRC_PASS])
    fail($sformatf("tb_abort_queued: %s, last CB %0d passed a block check without the first CB",
                   phase, block[2]));

  // Run a fresh block of another PASID on the context
  codes.delete();
  codes.push_back(tb_code(512, 0, ctx, 1, 0));
  codes.push_back(tb_code(1056, 11, ctx, 0, 1));
  submit_tb(PASID_C, GOING_WQ, codes, next);
  wait_all_done();
  expect_tb_pass("tb_abort_queued", next[1]);
  cover_hit($sformatf("tb_abort_queued_%0d%0d%0d", drain, first_queued, undispatched));
endtask

// Abort the row of a PASID whose first CB waits, validated or before dispatch. The abort
// closes the contexts that the PASID owns, so a fresh block of another PASID must then run on
// the context.
task automatic row_phase(string phase, int ctx, bit undispatched);
  code_t codes[$];
  int unsigned blockers[$];
  int unsigned next[$];
  int unsigned target;
  int unsigned row;
  $display("[%0d] tb_abort_queued: %s, context %0d", cycle, phase, ctx);
  row = pasid_set(PASID_A) * 4;
  post_blockers(DEC_NUM + (undispatched ? QUEUED_FILLERS : 0), DEC_NUM, blockers);
  settle_blockers(blockers);
  target = submit(PASID_A, QUEUED_WQ, tb_code(512, 0, ctx, 1, 0), LLR_CODEWORD);
  jobs[target].allow_aborted = 1;
  jobs[target].expect_status = ST_ABORTED;
  if (!undispatched) wait_dispatched(phase, target);
  repeat (300) @(posedge clk);
  if (jobs[target].input_reads != 0 || jobs[target].state == JOB_DONE)
    fail($sformatf("tb_abort_queued: %s, CB %0d started before the command", phase, target));
  if (jobs[target].dispatched == undispatched)
    fail($sformatf("tb_abort_queued: %s, CB %0d is %sdispatched at the command", phase, target,
                   undispatched ? "" : "not "));

  // Abort the row, then let the pipelines go
  apb.write(REG_CMD, {16'd0, 8'(row), 5'd0, 1'b0, 2'd1});
  repeat (100) @(posedge clk);
  xlate.release_pages();
  wait_command();
  release_target(0, row);
  wait_job(target);
  wait_all_done();
  $display("[%0d] tb_abort_queued: %s, CB %0d ended with status %0d after %0d input reads", cycle,
           phase, target, jobs[target].status, jobs[target].input_reads);
  if (jobs[target].status != ST_ABORTED)
    fail($sformatf("tb_abort_queued: %s, CB %0d ended with status %0d, expected ABORTED", phase,
                   target, jobs[target].status));

  // Run a fresh block of another PASID on the context
  codes.push_back(tb_code(512, 0, ctx, 1, 0));
  codes.push_back(tb_code(1056, 11, ctx, 0, 1));
  submit_tb(PASID_C, GOING_WQ, codes, next);
  wait_all_done();
  expect_tb_pass("tb_abort_queued", next[1]);
  cover_hit($sformatf("tb_abort_queued_row%0d", undispatched));
endtask

task automatic test_tb_abort_queued();
  int unsigned noisy;
  bring_up();
  add_pasid(PASID_A, 8'h06);
  add_pasid(PASID_B, 8'h30);
  add_pasid(PASID_C, 8'h04);

  // Leave a running CRC that is not zero on context 9
  noisy = submit(PASID_A, GOING_WQ, tb_code(512, 0, 9, 1, 1), LLR_RANDOM);
  wait_job(noisy);

  queued_phase("abort of a validated first CB", 9, 0, 1, 0);
  queued_phase("abort of a validated last CB", 10, 0, 0, 0);
  queued_phase("abort of a first CB before dispatch", 11, 0, 1, 1);
  queued_phase("abort of a last CB before dispatch", 12, 0, 0, 1);
  queued_phase("drain of a validated first CB", 13, 1, 1, 0);
  queued_phase("drain of a first CB before dispatch", 14, 1, 1, 1);
  row_phase("row abort of a validated first CB", 15, 0);
  row_phase("row abort of a first CB before dispatch", 8, 1);
  finish_test();
endtask

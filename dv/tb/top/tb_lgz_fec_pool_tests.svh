// Page request pool top-level tests

// Pool lowered under a waiting descriptor
// PR_POOL is lowered while a descriptor of a page request work queue waits at
// the decoder dispatch port. The other work queues must go on while the pool
// is full.
`ifndef LGZ_GATE
task automatic test_pr_pool_lower();
  localparam int WAIT = 15000;
  code_t code;
  int unsigned head;
  int unsigned flow[$];
  int unsigned others[$];
  longint lowered;
  longint worst_stuck;
  longint stuck_from;
  bit held;
  bit watching;
  int attempts;
  int unsigned ended;
  pr_bring_up("pr_pool_lower", 1);
  apb.write(REG_PR_POOL, {20'd0, 4'd7, 4'd0, 4'd7});
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  add_pasid(PASID_C, PR_WQ_MASK);

  code = pr_code(1056);
  head = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_page(PASID_A, jobs[head].in_va >> 12, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, WAIT);
  for (int i = 0; i < 16; i++) flow.push_back(submit(PASID_A, PR_WQ, default_code(40)));
  for (int i = 0; i < 24; i++) begin
    code = default_code(512);
    code.half_iters = 6;
    others.push_back(submit(i % 2 ? PASID_C : PASID_B, i % 2 ? PLAIN_WQ_2 : PLAIN_WQ, code));
  end

  // Lower the decoder pool to 1 while a descriptor of the page request queue is at the port
  held = 0;
  for (attempts = 0; attempts < 50 && !held; attempts++) begin
    longint start;
    start = cycle;
    while (!(dut.u_sfq.dec_disp_valid && dut.u_sfq.dec_disp_wq == PR_WQ) && cycle - start < 3000)
      @(posedge clk);
    apb.write(REG_PR_POOL, {20'd0, 4'd7, 4'd0, 4'd1});
    @(posedge clk);
    held = dut.u_sfq.dec_disp_valid && (dut.u_sfq.dec_disp_wq == PR_WQ) &&
           dut.u_job.dec_pr_full;
    if (!held) begin
      apb.write(REG_PR_POOL, {20'd0, 4'd7, 4'd0, 4'd7});
      repeat (7) @(posedge clk);
    end
  end
  lowered = cycle;
  $display("[%0d] pr_pool_lower: PR_POOL decoder field 1 after %0d attempts, port holds a queue %0d descriptor: %0d, pool count %0d",
           cycle, attempts, PR_WQ, held, dut.u_job.dec_pr_count);
  if (!held) fail("pr_pool_lower: could not lower the pool with a descriptor at the port");

  // Watch the decoder dispatch port while the head waits
  watching = 1;
  worst_stuck = 0;
  stuck_from = -1;
  fork
    begin
      while (watching) begin
        @(posedge clk);
        if (dut.u_sfq.dec_disp_valid && !dut.u_sfq.dec_disp_ready) begin
          if (stuck_from < 0) stuck_from = cycle;
          if (cycle - stuck_from > worst_stuck) worst_stuck = cycle - stuck_from;
        end else begin
          stuck_from = -1;
        end
      end
    end
  join_none

  wait_all_done();
  watching = 0;
  ended = 0;
  foreach (others[i])
    if (jobs[others[i]].record_cycle > lowered && jobs[others[i]].record_cycle < lowered + 10000)
      ended++;
  $display("pr_pool_lower: head record at cycle %0d; %0d of %0d jobs of other queues ended within 10000 cycles after the pool was lowered; decoder dispatch port held without a take for up to %0d cycles",
           jobs[head].record_cycle, ended, others.size(), worst_stuck);
  foreach (others[i])
    $display("pr_pool_lower: other job %0d (wq %0d) record at cycle %0d", others[i],
             jobs[others[i]].wq, jobs[others[i]].record_cycle);
  if (worst_stuck > 2000)
    fail($sformatf("pr_pool_lower: the decoder dispatch port was held %0d cycles by a page request queue descriptor while other queues had work",
                   worst_stuck));
  finish_test();
endtask
`else
// Fail on a netlist, which has none of the internal signals this test reads
task automatic test_pr_pool_lower();
  fail("pr_pool_lower: needs internal signals of the RTL, which a netlist does not have");
  finish_test();
endtask
`endif

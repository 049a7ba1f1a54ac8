// Page request tests of the job assignment

// Hold one tenant's output write for a page, and keep the other tenants'
// jobs ending
`ifndef LGZ_GATE
task automatic test_pr_held_flow();
  localparam int WAIT = 15000;
  code_t code;
  int unsigned head;
  int unsigned others[$];
  int index;
  longint window_start;
  longint last;
  longint gap;
  longint worst_gap;
  int unsigned ended;
  pr_bring_up("pr_held_flow", 1);
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  add_pasid(PASID_C, PR_WQ_MASK);
  if (DEC_NUM < 2) fail("pr_held_flow: the build has one decoder pipeline");

  code = pr_code(1056);
  head = submit(PASID_A, PR_WQ, code, LLR_CODEWORD);
  pr_buffer(PASID_A, jobs[head].out_va, out_bytes_of(code), 0, 0, PR_SUCCESS, GRANT_ALL, 0, WAIT);
  for (int i = 0; i < 48; i++)
    others.push_back(submit(i % 2 ? PASID_C : PASID_B, i % 2 ? PLAIN_WQ_2 : PLAIN_WQ,
                            default_code(40)));
  $display("[%0d] pr_held_flow: job %0d waits %0d cycles for its output page, 48 K=40 jobs on queues %0d and %0d",
           cycle, head, WAIT, PLAIN_WQ, PLAIN_WQ_2);
  wait_pr_request("pr_held_flow", PASID_A, jobs[head].out_va >> 12, 1, 20000, index);
  window_start = index >= 0 ? xlate.pr_events[index].sent_cycle : cycle;
  while (cycle < window_start + 10000) @(posedge clk);
  $display("[%0d] pr_held_flow: decoder entries %0d, dispatch valid %0d ready %0d (wq %0d), pipeline page waits rdm %b dec %b, entry_pipe %b",
           cycle, dut.u_job.dec_count, dut.u_sfq.dec_disp_valid, dut.u_job.dec_disp_ready,
           dut.u_sfq.dec_disp_wq, dut.u_job.rdm_pr_wait, dut.u_job.dec_pr_wait,
           dut.u_job.entry_pipe);
  for (int e = 0; e < 16; e++)
    $display("pr_held_flow: entry %0d state %0d", e, dut.u_job.entry_state[e]);
  wait_all_done();

  // Find the longest stretch of the wait without a record of the other queues
  last = window_start;
  worst_gap = 0;
  for (longint c = window_start; c < window_start + WAIT - 2000; c++) begin
    foreach (others[i])
      if (jobs[others[i]].record_cycle == c) begin
        ended++;
        last = c;
      end
    gap = c - last;
    if (gap > worst_gap) worst_gap = gap;
  end
  foreach (others[i])
    $display("pr_held_flow: job %0d (wq %0d) record at cycle %0d", others[i], jobs[others[i]].wq,
             jobs[others[i]].record_cycle);
  $display("pr_held_flow: page request at %0d, head record at %0d; %0d jobs of other queues ended in the wait, longest stretch without one %0d cycles",
           window_start, jobs[head].record_cycle, ended, worst_gap);
  if (worst_gap > 3000)
    fail($sformatf("pr_held_flow: no job of the other queues ended for %0d cycles while one job waited for a page",
                   worst_gap));
  finish_test();
endtask
`else
// Fail on a netlist, which has none of the internal signals this test reads
task automatic test_pr_held_flow();
  fail("pr_held_flow: needs internal signals of the RTL, which a netlist does not have");
  finish_test();
endtask
`endif

// Fault the tail of a HARQ write after the rate dematcher has handed its
// last beat to the DMA, and keep the other tenants' jobs ending
`ifndef LGZ_GATE
task automatic test_pr_tail_flow();
  localparam int WAIT = 15000;
  code_t code;
  int unsigned head;
  int unsigned others[$];
  int index;
  longint window_start;
  longint last;
  longint gap;
  longint worst_gap;
  longint unsigned tail_vpn;
  int unsigned ended;
  pr_bring_up("pr_tail_flow", 1);
  add_pasid(PASID_A, PR_WQ_MASK);
  add_pasid(PASID_B, PR_WQ_MASK);
  add_pasid(PASID_C, PR_WQ_MASK);

  code = pr_code(4096);
  code.harq_out = 1;
  // Align the image so that its last page holds only its last 12 bytes
  head = submit(PASID_A, PR_WQ, code, LLR_CODEWORD, 1, 0, alloc_buffer(PASID_A, 12300, 0, 1));
  tail_vpn = last_vpn(jobs[head].harq_va, jobs[head].harq_len);
  pr_page(PASID_A, tail_vpn, 0, 0, PR_SUCCESS, GRANT_ALL, 0, 0, WAIT);
  $display("[%0d] pr_tail_flow: job %0d HARQ image at %h, %0d bytes, last page %h absent",
           cycle, head, jobs[head].harq_va, jobs[head].harq_len, tail_vpn);
  for (int i = 0; i < 48; i++)
    others.push_back(submit(i % 2 ? PASID_C : PASID_B, i % 2 ? PLAIN_WQ_2 : PLAIN_WQ,
                            default_code(40)));
  // Note the handover, the next start and the first page wait of rate dematcher 0
  fork
    begin
      longint handover_cycle;
      longint start_cycle;
      handover_cycle = -1;
      start_cycle = -1;
      while (!dut.g_pipe[0].u_rdm.rdm_pr_wait) begin
        @(posedge clk);
        if (dut.g_pipe[0].u_rdm.handover) handover_cycle = cycle;
        if (dut.g_pipe[0].u_rdm.rdm_start_valid && dut.g_pipe[0].u_rdm.rdm_start_ready)
          start_cycle = cycle;
      end
      $display("[%0d] pr_tail_flow: rate dematcher 0 reports a page wait; handover at %0d, last start taken at %0d (job entry %0d), write tail %0d",
               cycle, handover_cycle, start_cycle, dut.g_pipe[0].u_rdm.job_id,
               dut.g_pipe[0].u_rdm.write_tail);
    end
  join_none
  wait_pr_request("pr_tail_flow", PASID_A, tail_vpn, 1, 30000, index);
  window_start = index >= 0 ? xlate.pr_events[index].sent_cycle : cycle;
  $display("[%0d] pr_tail_flow: rate dematcher 0 write tail %0d, tail job %0d, current job %0d, state %0d",
           cycle, dut.g_pipe[0].u_rdm.write_tail, dut.g_pipe[0].u_rdm.tail_job,
           dut.g_pipe[0].u_rdm.job_id, dut.g_pipe[0].u_rdm.state);
  while (cycle < window_start + 10000) @(posedge clk);
  $display("[%0d] pr_tail_flow: decoder entries %0d, dispatch valid %0d ready %0d, page waits rdm %b dec %b, rdm 0 state %0d job %0d tail %0d",
           cycle, dut.u_job.dec_count, dut.u_sfq.dec_disp_valid, dut.u_job.dec_disp_ready,
           dut.u_job.rdm_pr_wait, dut.u_job.dec_pr_wait, dut.g_pipe[0].u_rdm.state,
           dut.g_pipe[0].u_rdm.job_id, dut.g_pipe[0].u_rdm.write_tail);
  wait_all_done();

  last = window_start;
  worst_gap = 0;
  for (longint c = window_start; c < window_start + WAIT - 2000; c++) begin
    foreach (others[i])
      if (jobs[others[i]].record_cycle == c) begin
        ended++;
        last = c;
      end
    gap = c - last;
    if (gap > worst_gap) worst_gap = gap;
  end
  foreach (others[i])
    $display("pr_tail_flow: job %0d (wq %0d) record at cycle %0d", others[i], jobs[others[i]].wq,
             jobs[others[i]].record_cycle);
  $display("pr_tail_flow: page request at %0d, head record at %0d; %0d jobs of other queues ended in the wait, longest stretch without one %0d cycles",
           window_start, jobs[head].record_cycle, ended, worst_gap);
  if (worst_gap > 3000)
    fail($sformatf("pr_tail_flow: no job of the other queues ended for %0d cycles while one job waited for a page",
                   worst_gap));
  finish_test();
endtask
`else
// Fail on a netlist, which has none of the internal signals this test reads
task automatic test_pr_tail_flow();
  fail("pr_tail_flow: needs internal signals of the RTL, which a netlist does not have");
  finish_test();
endtask
`endif

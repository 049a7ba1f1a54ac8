// Fairness, error-log and overlap tests

// Port events of chosen jobs
bit followed_job[int unsigned];
int unsigned out_page_owner[longint unsigned];
int unsigned read_id_q[16][$];
longint input_beats[int unsigned][$];
longint output_aw_first[int unsigned];

// Follow the input beats and output writes of a job
function automatic void follow_job(int unsigned id);
  longint unsigned out_va;
  longint unsigned pa;
  followed_job[id] = 1;
  out_va = {jobs[id].words[13], jobs[id].words[12]};
  for (
      longint unsigned page = out_va >> 12; page <= (out_va + jobs[id].out_alloc - 1) >> 12; page++
  ) begin
    if (va_to_pa(jobs[id].pasid, page << 12, pa)) out_page_owner[pa>>12] = id;
  end
endfunction

always @(posedge clk or negedge rst_n) begin
  int unsigned id;
  if (!rst_n) begin
    foreach (read_id_q[i]) read_id_q[i].delete();
  end else begin
    // Note which job each read burst belongs to, since R data of one ID returns in order
    if (m_arvalid && m_arready) begin
      id = input_owner.exists(m_araddr >> 12) ? input_owner[m_araddr>>12] : 0;
      read_id_q[m_arid].push_back(id);
    end
    if (m_rvalid && m_rready && read_id_q[m_rid].size() != 0) begin
      id = read_id_q[m_rid][0];
      if (id != 0 && followed_job.exists(id)) input_beats[id].push_back(cycle);
      if (m_rlast) void'(read_id_q[m_rid].pop_front());
    end

    // Note the first output write of each job
    if (m_awvalid && m_awready && out_page_owner.exists(m_awaddr >> 12)) begin
      id = out_page_owner[m_awaddr>>12];
      if (!output_aw_first.exists(id)) output_aw_first[id] = cycle;
    end
  end
end

// Engine cost of a job by the cost function, from the reference model
function automatic int job_cost(int unsigned id);
  for (int i = 0; i < 16; i++) lgz_model_set_desc_word(i, jobs[id].words[i]);
  return lgz_model_cost();
endfunction

// Share of decoder time between two flows of one work queue.
//
// Flow X submits 18 cheap jobs (K=40, W=16, H=2) and flow Y 12 dearer ones (K=40, W=16, H=6), 1.6
// times X's decoder time. Both wait on work queue 0 with quantum Q before the first dispatch, Y's
// jobs enqueued first, in two buckets of the salted hash. Work queue 0 then has exactly those two
// busy buckets, so deficit round robin gives them turns in strict alternation. Each turn adds Q to
// the bucket's deficit and serves jobs while the head job's cost fits, so after t turns a
// backlogged flow has received S(t) = tQ - D(t) with 0 <= D(t) < c, c its job cost. At any dispatch
// one flow is in its turn t and the other has finished t or t - 1 turns, so while both are
// backlogged |S_X - S_Y| < Q + max(c_X, c_Y). The test checks this after every dispatch of the work
// queue up to the one that empties a flow, in dispatch order. Serving in arrival order gives Y
// three jobs (3 c_Y > Q + c_Y) before X's first, a turn that ignores the quantum empties a whole
// bucket, and a round robin that charges a job instead of its cost gives Y c_Y - c_X more per
// round, so each breaks the bound. Work queue 0 has pr_enable, so that its page request pool of 7
// keeps both buckets below their limit of 8 decoder entries. A bucket at its limit would end its
// turn and lose its deficit, while a full pool leaves deficits and turns as they are.
task automatic test_fair_share();
  localparam int QUANTUM = 300;
  localparam int X_JOBS = 18;
  localparam int Y_JOBS = 12;
  int unsigned flow_x;
  int unsigned flow_y;
  int bucket_x;
  int bucket_y;
  int unsigned blockers[$];
  int unsigned ids[$];
  int unsigned order[$];
  int unsigned id;
  logic [31:0] depth;
  logic [31:0] depth_second;
  code_t code;
  longint served_x;
  longint served_y;
  int left_x;
  int left_y;
  int jobs_x;
  int jobs_y;
  int cost_x;
  int cost_y;
  int bound;
  int worst;
  int cost;
  real share;
  real jain;

  bring_up();

  // Pick two PASIDs in different buckets of work queue 0, salt period 0
  flow_x   = PASID_A;
  flow_y   = PASID_B;
  bucket_x = bucket_of(flow_x, salt_after(0, 0));
  bucket_y = bucket_of(flow_y, salt_after(0, 0));
  if (bucket_x == bucket_y) begin
    flow_y   = PASID_D;
    bucket_y = bucket_of(flow_y, salt_after(0, 0));
  end
  if (bucket_x == bucket_y) fail("fair_share: flows X and Y share a bucket");
  $display("[%0d] fair_share: flow X pasid %h bucket %0d, flow Y pasid %h bucket %0d, quantum %0d",
           cycle, flow_x, bucket_x, flow_y, bucket_y, QUANTUM);
  add_pasid(flow_x, 8'h01, 64);
  add_pasid(flow_y, 8'h01, 64);
  add_pasid(PASID_C, 8'h06, 64);
  setup_wq(0, 1, 0, QUANTUM);
  apb.write(REG_WQ_CFG, {16'd0, 8'd1, 8'd5});
  apb.expect_read(REG_PR_POOL, {20'd0, 4'd7, 4'd0, 4'd7});
  portal.issue_percent = 100;

  // Fill the decoder's job table with jobs of queues 1 and 2 whose input cannot be translated,
  // until one of them stays queued. One bucket holds at most 8 decoder entries.
  depth_second = 0;
  do begin
    id = submit(PASID_C, blockers.size() % 2 == 0 ? 1 : 2, default_code(40), LLR_CODEWORD);
    for (
        longint unsigned page = jobs[id].in_va >> 12;
        page <= (jobs[id].in_va + jobs[id].in_len - 1) >> 12;
        page++
    )
    xlate.hold_page(PASID_C, page);
    blockers.push_back(id);
    wait_accepted(id);
    repeat (150) @(posedge clk);
    apb.read(REG_WQ_DEPTH + 16 * 1, depth);
    apb.read(REG_WQ_DEPTH + 16 * 2, depth_second);
  end while (depth[9:0] + depth_second[9:0] == 0 && blockers.size() < BLOCKERS_MAX);
  if (depth[9:0] + depth_second[9:0] == 0)
    fail($sformatf("fair_share: the decoder still takes jobs with %0d blocked", BLOCKERS_MAX));
  $display("[%0d] fair_share: decoder held by %0d jobs, %0d still queued", cycle, blockers.size(),
           depth[9:0] + depth_second[9:0]);

  // Queue Y's jobs, then X's once Y's are in
  for (int n = 0; n < Y_JOBS + X_JOBS; n++) begin
    if (n == Y_JOBS) foreach (ids[i]) wait_accepted(ids[i]);
    code = default_code(40);
    code.window = 16;
    code.half_iters = n < Y_JOBS ? 6 : 2;
    ids.push_back(submit(n < Y_JOBS ? flow_y : flow_x, 0, code, LLR_CODEWORD));
  end
  foreach (ids[i]) wait_accepted(ids[i]);
  apb.read(REG_WQ_DEPTH, depth);
  if (depth[9:0] != Y_JOBS + X_JOBS)
    fail($sformatf(
         "fair_share: %0d jobs queued on work queue 0 before the release, expected %0d",
         depth[9:0],
         Y_JOBS + X_JOBS
         ));
  $display("[%0d] fair_share: %0d jobs of Y and %0d of X queued, releasing the decoder", cycle,
           Y_JOBS, X_JOBS);
  xlate.release_pages();
  foreach (ids[i]) wait_job(ids[i]);
  foreach (blockers[i]) wait_job(blockers[i]);

  // Rank the work queue's jobs in dispatch order
  rank_by_dispatch("fair_share", ids, order);

  // Walk the dispatches while both flows are backlogged
  cost_x = job_cost(ids[Y_JOBS]);
  cost_y = job_cost(ids[0]);
  bound = QUANTUM + (cost_x > cost_y ? cost_x : cost_y);
  served_x = 0;
  served_y = 0;
  left_x = X_JOBS;
  left_y = Y_JOBS;
  jobs_x = 0;
  jobs_y = 0;
  worst = 0;
  foreach (order[i]) begin
    if (left_x == 0 || left_y == 0) break;
    id   = order[i];
    cost = job_cost(id);
    if (jobs[id].pasid == flow_x) begin
      served_x += cost;
      left_x--;
      jobs_x++;
    end else begin
      served_y += cost;
      left_y--;
      jobs_y++;
    end
    if (served_x - served_y > worst || served_y - served_x > worst)
      worst = served_x > served_y ? served_x - served_y : served_y - served_x;
    if (served_x - served_y >= bound || served_y - served_x >= bound)
      fail($sformatf(
           "fair_share: after dispatch %0d (job %0d) X has %0d and Y %0d decoder cycles, apart by %0d or more",
           i,
           id,
           served_x,
           served_y,
           bound
           ));
  end
  share = real'(served_x) / real'(served_x + served_y);
  jain = real'((served_x + served_y) * (served_x + served_y)) /
      (2.0 * (real'(served_x) * real'(served_x) + real'(served_y) * real'(served_y)));
  $display("fair_share: job cost X %0d Y %0d, bound %0d, largest gap %0d", cost_x, cost_y, bound,
           worst);
  $display("fair_share: while both were backlogged X had %0d jobs (%0d cycles), Y %0d jobs (%0d cycles)",
           jobs_x, served_x, jobs_y, served_y);
  $display("fair_share: share of X %0.3f, Jain's index %0.4f", share, jain);
  if (jobs_x + jobs_y < 12) fail("fair_share: fewer than 12 dispatches with both flows backlogged");
  finish_test();
endtask

// Pop the error log to empty and read the registers that then read 0
task automatic check_errlog_pop_to_empty();
  logic [1:0] bresp;
  logic buser;
  logic [31:0] data;
  logic [31:0] head[2];
  logic [31:0] pasid[2];
  int unsigned polls;

  // Log a malformed write of PASID A and a write of an unknown PASID on queue 5
  $display("[%0d] reg_reset_values: error log popped to empty", cycle);
  apb.expect_read(REG_ERRLOG_COUNT, 0);
  portal.write_raw(16'h3020, 8'd0, 3'd6, '1, {2'b10, PASID_A[19:0]}, '0, bresp, buser);
  portal.write_raw(16'h5000, 8'd0, 3'd6, '1, {2'b10, PASID_E[19:0]}, '0, bresp, buser);
  apb.expect_read(REG_ERRLOG_COUNT, 2);

  // Read each entry and pop it
  for (int i = 0; i < 2; i++) begin
    apb.read(REG_ERRLOG_HEAD, head[i]);
    apb.read(REG_ERRLOG_PASID, pasid[i]);
    apb.write(REG_ERRLOG_POP, 32'hFFFF_FFFF);
    apb.expect_read(REG_ERRLOG_COUNT, 1 - i);
  end
  if ((head[0] & 32'hFFFF_8FFF) !== 32'h0000_0101 || pasid[0] !== PASID_A)
    fail($sformatf(
         "reg_reset_values: first log entry reads head %h pasid %h, expected code 1 reason 1 pasid %h",
         head[0],
         pasid[0],
         PASID_A
         ));
  if (head[1] !== 32'h0000_5201 || pasid[1] !== PASID_E)
    fail($sformatf(
         "reg_reset_values: second log entry reads head %h pasid %h, expected 5201 pasid %h",
         head[1],
         pasid[1],
         PASID_E
         ));

  // Read the empty log and the write-only registers after writes to them
  apb.expect_read(REG_ERRLOG_HEAD, 0);
  apb.expect_read(REG_ERRLOG_PASID, 0);
  apb.expect_read(REG_ERRLOG_POP, 0);
  apb.write(REG_CMD, 32'h0000_0707);
  polls = 0;
  do begin
    apb.read(REG_CMD_STATUS, data);
    polls++;
  end while (!data[1] && polls < 200);
  if (!data[1]) fail("reg_reset_values: release of queue 7 never done");
  apb.expect_read(REG_CMD, 0);
endtask

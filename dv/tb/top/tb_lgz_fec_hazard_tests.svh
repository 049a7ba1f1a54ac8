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
// table can keep them apart.
task automatic test_flow_table_share();
  int unsigned candidates[3] = '{PASID_B, PASID_C, PASID_D};
  int unsigned flow_b;
  int unsigned long_id;
  int unsigned ids_b[$];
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
  wait_started(long_id);
  $display("[%0d] flow_table_share: long job %0d reads its input, 20 short jobs behind it", cycle,
           long_id);
  for (int n = 0; n < 20; n++) void'(submit(PASID_A, 0, default_code(40), LLR_CODEWORD));
  repeat (300) @(posedge clk);
  $display("[%0d] flow_table_share: 4 short jobs of the other flow", cycle);
  for (int n = 0; n < 4; n++) ids_b.push_back(submit(flow_b, 1, default_code(40), LLR_CODEWORD));
  wait_all_done();

  last_b = 0;
  foreach (ids_b[n]) if (jobs[ids_b[n]].record_cycle > last_b) last_b = jobs[ids_b[n]].record_cycle;
  $display("[%0d] flow_table_share: last record of pasid %h at %0d, long job's record at %0d",
           cycle, flow_b, last_b, jobs[long_id].record_cycle);
  if (last_b >= jobs[long_id].record_cycle)
    fail($sformatf(
         "flow_table_share: the other flow's last record at %0d came after the long job's at %0d",
         last_b,
         jobs[long_id].record_cycle
         ));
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

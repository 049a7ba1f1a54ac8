// Random traffic with commands and resets

localparam int unsigned MIX_PASIDS[4] = '{PASID_A, PASID_B, PASID_C, PASID_D};

// Configure the queues and rows of the mixed test, after reset too
task automatic mix_configure(int unsigned weights[4], int unsigned limits[4]);
  for (int q = 0; q < 2; q++) setup_wq(q, weights[q], limits[q], 4000);
  for (int q = 2; q < 4; q++) setup_enc_wq(q, weights[q], limits[q], 2000);
  foreach (MIX_PASIDS[i]) add_pasid(MIX_PASIDS[i], 8'h0F, $urandom_range(6, 2), i % 4, 0, 8'h06);
endtask

// Let every outstanding job of a command's target end ABORTED. Wait for the answer of every
// posted write first, so that no job of the target is accepted after the command. A job whose
// write was just accepted can still be posted in the scoreboard, so posted jobs count too.
task automatic mix_allow_aborted(bit is_wq, int unsigned index);
  while (portal.backlog() != 0) @(posedge clk);
  foreach (jobs[id]) begin
    if (jobs[id].state != JOB_ACCEPTED && jobs[id].state != JOB_POSTED) continue;
    if (is_wq ? jobs[id].wq == index : jobs[id].pasid == MIX_PASIDS[index]) begin
      jobs[id].allow_aborted = 1;
      jobs[id].expect_status = -1;
    end
  end
endtask

// Run a command on a work queue or a table row and release its target
task automatic mix_command(bit drain, bit is_wq, int unsigned index);
  int unsigned target;
  target = is_wq ? index : pasid_set(MIX_PASIDS[index]) * 4 + index % 4;
  if (!drain) mix_allow_aborted(is_wq, index);
  $display("[%0d] random_mix: %s %s %0d with %0d jobs pending", cycle, drain ? "drain" : "abort",
           is_wq ? "work queue" : "row", target, pending_jobs());
  apb.write(REG_CMD, {16'd0, target[7:0], 5'd0, is_wq, drain ? 2'd2 : 2'd1});
  wait_command();
  release_target(is_wq, target);
  cover_hit(drain ? "mix_drain" : "mix_abort");
endtask

// Reset the block in the middle of the traffic and configure it again
task automatic mix_reset(int unsigned weights[4], int unsigned limits[4]);
  $display("[%0d] random_mix: reset with %0d jobs pending", cycle, pending_jobs());
  @(negedge clk);
  set_reset(0);
  abandon_jobs();
  repeat (6) @(posedge clk);
  @(negedge clk);
  set_reset(1);
  clear_counts();
  repeat (3) @(posedge clk);
  for (int wq = 0; wq < 8; wq++) setup_wq(wq);
  mix_configure(weights, limits);
  cover_hit("mix_reset");
endtask

// Mix decode, encode and HARQ retransmission jobs of four PASIDs on four work queues with
// aborts and drains of queues and rows, invalidations and resets
task automatic test_random_mix();
  int unsigned weights[4];
  int unsigned limits[4];
  int unsigned previous[4];
  bit has_previous[4];
  int unsigned count;
  int unsigned resets;
  int unsigned id;
  int unsigned p;
  int unsigned wq;
  int unsigned pick;
  code_t code;
  bit priv;
  enc_bring_up();
  foreach (weights[q]) begin
    weights[q] = $urandom_range(4, 1);
    limits[q]  = $urandom_range(12, 0);
  end
  mix_configure(weights, limits);
  memory.latency_max = $urandom_range(150, 20);
  memory.write_latency_max = $urandom_range(200, 20);
  memory.ready_percent = $urandom_range(100, 40);
  memory.data_percent = $urandom_range(100, 50);
  xlate.latency_max = $urandom_range(60, 2);
  xlate.ready_percent = $urandom_range(100, 50);
  irq.ready_percent = $urandom_range(100, 30);
  portal.retry_delay_max = 120;
  record_unaligned_percent = 30;
  count = 40;
  void'($value$plusargs("JOBS=%d", count));
  $display("[%0d] random_mix: %0d jobs, memory latency up to %0d, ready %0d%%, data %0d%%", cycle,
           count, memory.latency_max, memory.ready_percent, memory.data_percent);

  for (int n = 0; n < count; n++) begin
    p = $urandom_range(3, 0);
    priv = $urandom_range(4, 0) == 0;
    pick = $urandom_range(5, 0);

    // Post an encode job, a retransmission on the PASID's last HARQ image, or a decode job
    if (pick < 2) begin
      code = random_enc_code(12000);
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      void'(submit_encode(MIX_PASIDS[p], 2 + $urandom_range(1, 0), code, 1, priv));
    end else if (pick == 2 && has_previous[p]) begin
      // Keep the privilege of the first transmission, because the testbench knows a page of
      // the image by its last job and checks every access to it against that job's user bits
      priv = jobs[previous[p]].priv;
      code = jobs[previous[p]].code;
      code.harq_in = 1;
      code.harq_out = $urandom_range(1, 0);
      code.k0 = k0_of(code.k, code.ncb, $urandom_range(3, 0)) % code.ncb;
      wq = jobs[previous[p]].wq;
      id = submit(MIX_PASIDS[p], wq, code, $urandom_range(2, 0), 1, priv,
                  jobs[previous[p]].harq_va);
      has_previous[p] = code.harq_out;
      previous[p] = id;
      cover_hit("mix_retransmission");
    end else begin
      code = random_dec_code();
      code.harq_in = $urandom_range(3, 0) == 0;
      code.irq = $urandom_range(3, 0) == 0;
      code.vector = $urandom_range(2047, 0);
      id = submit(MIX_PASIDS[p], $urandom_range(1, 0), code, $urandom_range(2, 0),
                  $urandom_range(9, 0) != 0, priv, 0, 0, code.harq_in);
      has_previous[p] = code.harq_out;
      previous[p] = id;
    end

    // Pace the traffic, then now and then invalidate, abort, drain or reset
    repeat ($urandom_range(400, 0)) @(posedge clk);
    pick = $urandom_range(19, 0);
    case (pick)
      0, 1, 2: begin
        mix_command(0, pick != 2, $urandom_range(3, 0));
        has_previous = '{default: 0};
      end
      3: mix_command(1, $urandom_range(1, 0), $urandom_range(3, 0));
      4: begin
        if (resets < 2) begin
          mix_reset(weights, limits);
          resets++;
          has_previous = '{default: 0};
        end
      end
      5, 6: void'(xlate.invalidate(MIX_PASIDS[$urandom_range(3, 0)], 1, 0, 64'hF_FFFF_FFFF_FFFF));
      default: ;
    endcase
  end
  $display("[%0d] random_mix: %0d jobs posted, %0d resets", cycle, count, resets);
  finish_test(2000, resets == 0);
endtask

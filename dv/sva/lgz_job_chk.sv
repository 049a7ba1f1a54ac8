// Job unit checker

module lgz_job_chk #(
    parameter int DEC_NUM   = 2,
    parameter int ENTRY_NUM = 16
) (
    input wire clk,
    input wire rst_n,
    input wire dec_disp_valid,
    input wire dec_disp_ready,
    input wire [511:0] dec_disp_desc,
    input wire [7:0] dec_disp_handle,
    input wire [19:0] dec_disp_pasid,
    input wire [2:0] dec_disp_wq,
    input wire enc_disp_valid,
    input wire enc_disp_ready,
    input wire [511:0] enc_disp_desc,
    input wire [7:0] enc_disp_handle,
    input wire [19:0] enc_disp_pasid,
    input wire [2:0] enc_disp_wq,
    input wire ret_valid,
    input wire [7:0] ret_handle,
    input wire blk_valid,
    input wire blk_is_wq,
    input wire [7:0] blk_index,
    input wire cmd_valid,
    input wire cmd_done,
    input wire [DEC_NUM-1:0] rdm_start_valid,
    input wire [DEC_NUM-1:0] rdm_start_ready,
    input wire [DEC_NUM*4-1:0] rdm_start_job,
    input wire [DEC_NUM-1:0] rdm_start_buf,
    input wire [DEC_NUM*512-1:0] rdm_start_desc,
    input wire [DEC_NUM*20-1:0] rdm_start_pasid,
    input wire [DEC_NUM-1:0] rdm_start_priv,
    input wire [DEC_NUM-1:0] rdm_done_valid,
    input wire [DEC_NUM*4-1:0] rdm_done_job,
    input wire [DEC_NUM*2-1:0] rdm_done_status,
    input wire [DEC_NUM-1:0] rdm_cancel,
    input wire [DEC_NUM*4-1:0] rdm_cancel_job,
    input wire [DEC_NUM-1:0] dec_start_valid,
    input wire [DEC_NUM-1:0] dec_start_ready,
    input wire [DEC_NUM*4-1:0] dec_start_job,
    input wire [DEC_NUM-1:0] dec_start_buf,
    input wire [DEC_NUM*512-1:0] dec_start_desc,
    input wire [DEC_NUM*20-1:0] dec_start_pasid,
    input wire [DEC_NUM-1:0] dec_start_priv,
    input wire [DEC_NUM*24-1:0] dec_start_ctx,
    input wire [DEC_NUM-1:0] dec_done_valid,
    input wire [DEC_NUM*4-1:0] dec_done_job,
    input wire [DEC_NUM-1:0] dec_cancel,
    input wire [DEC_NUM*4-1:0] dec_cancel_job,
    input wire [DEC_NUM-1:0] stat_dec_start,
    input wire [DEC_NUM-1:0] stat_dec_busy,
    input wire enc_start_valid,
    input wire enc_start_ready,
    input wire [3:0] enc_start_job,
    input wire [511:0] enc_start_desc,
    input wire [19:0] enc_start_pasid,
    input wire enc_start_priv,
    input wire enc_done_valid,
    input wire [3:0] enc_done_job,
    input wire enc_cancel,
    input wire [3:0] enc_cancel_job,
    input wire rec_cmd_valid,
    input wire rec_cmd_ready,
    input wire [19:0] rec_cmd_pasid,
    input wire rec_cmd_priv,
    input wire [63:0] rec_cmd_addr,
    input wire [31:0] rec_cmd_len,
    input wire rec_wr_valid,
    input wire rec_wr_ready,
    input wire [511:0] rec_wr_data,
    input wire rec_done_valid,
    input wire irq_valid,
    input wire irq_ready,
    input wire [10:0] irq_vector,
    input wire [19:0] irq_pasid,
    input wire disp_take,
    input wire [3:0] alloc_entry,
    input wire [ENTRY_NUM-1:0] entry_free,
    input wire [ENTRY_NUM-1:0] entry_ended,
    input wire [ENTRY_NUM-1:0] entry_last,
    input wire record_active,
    input wire [3:0] record_entry,
    input wire [4:0] dec_count,
    input wire [4:0] enc_count,
    input wire ctx_join,
    input wire [3:0] ctx_join_entry,
    input wire [3:0] ctx_join_ctx,
    input wire ctx_event,
    input wire [ENTRY_NUM-1:0] ctx_event_sel,
    input wire [7:0] cfg_wq_pr_enable,
    input wire [3:0] cfg_pr_pool_dec,
    input wire [3:0] cfg_pr_pool_enc,
    input wire dec_pr_full,
    input wire enc_pr_full,
    input wire [DEC_NUM-1:0] rdm_pr_wait,
    input wire [DEC_NUM-1:0] dec_pr_wait,
    input wire enc_pr_wait,
    input wire [ENTRY_NUM-1:0] entry_image_live,
    input wire [ENTRY_NUM-1:0] entry_ctx_clear,
    input wire [ENTRY_NUM-1:0] rdm_pick_mask,
    input wire rdm_go,
    input wire rdm_loading,
    input wire work_stale,
    input wire rdm_issue,
    input wire [3:0] rdm_issue_entry,
    input wire [DEC_NUM-1:0] rdm_issue_pipe,
    input wire enc_issue,
    input wire [2*DEC_NUM-1:0] buf_busy,
    input wire [2*DEC_NUM-1:0] buf_clear,
    input wire [DEC_NUM-1:0] pipe_bof
);

  typedef struct {
    bit [3:0] entry;
    bit [31:0] tag;
    bit [19:0] pasid;
    bit [7:0] handle;
    bit [2:0] wq;
    bit [63:0] addr;
    bit enc;
  } job_t;

  // Shadow of dispatched jobs in dispatch order, both engines
  job_t open_q[$];
  bit [7:0] retire_handle_q[$];
  bit retire_enc_q[$];
  bit command_open;
  bit data_open;
  bit [63:0] command_addr;
  bit [19:0] command_pasid;
  int dec_held;
  int enc_held;
  int records_open;
  int found;
  bit flow_passed;
  bit [3:0] rdm_order_q[DEC_NUM][$];
  bit [3:0] dec_order_q[DEC_NUM][$];
  bit [3:0] fill_q[DEC_NUM][$];
  bit [3:0] enc_order_q[$];
  bit [15:0] in_rdm[DEC_NUM];
  bit [15:0] in_dec[DEC_NUM];
  bit [15:0] in_enc;
  int unsigned entry_seq[16];
  int unsigned disp_seq;
  int core_jobs[DEC_NUM];
  bit [3:0] ctx_q[16][$];
  bit [3:0] entry_ctx[16];
  logic record_held;
  logic [DEC_NUM-1:0] rdm_take;
  logic [DEC_NUM-1:0] dec_take;
  logic [DEC_NUM-1:0] dec_fill_ok;
  logic [DEC_NUM-1:0] dec_ctx_ok;
  logic ctx_event_ok;
  logic [3:0] ctx_event_entry;
  logic record_flow_ok;
  logic record_fields_ok;
  int record_pos;

  // Shadow of each entry's HARQ image and page request pool membership
  bit entry_harq[16];
  bit [19:0] entry_pasid[16];
  bit [63:0] entry_first[16];
  bit [63:0] entry_length[16];
  bit [ENTRY_NUM-1:0] pool_dec;
  bit [ENTRY_NUM-1:0] pool_enc;
  bit [ENTRY_NUM-1:0] prev_rdm_pick;
  bit [ENTRY_NUM-1:0] past_free;
  logic [ENTRY_NUM-1:0] harq_blockers;
  logic rdm_pass_bad;
  int pool_dec_count;
  int pool_enc_count;

  // Changes of the pools and of pr_enable since each port's last take
  bit [3:0] seen_pool_dec;
  bit [3:0] seen_pool_enc;
  bit [7:0] seen_pr_enable;
  bit seen_valid;
  bit dec_pool_moved;
  bit enc_pool_moved;
  bit [7:0] dec_pr_moved;
  bit [7:0] enc_pr_moved;
  logic [7:0] pr_enable_moved;
  logic dec_excused;
  logic enc_excused;

  assign rdm_take = rdm_start_valid & rdm_start_ready;
  assign dec_take = dec_start_valid & dec_start_ready;

  // Index of a one-hot entry mask
  function automatic bit [3:0] index_of(bit [ENTRY_NUM-1:0] sel);
    bit [3:0] index = '0;
    for (int k = 0; k < ENTRY_NUM; k++) if (sel[k]) index |= 4'(k);
    return index;
  endfunction

  // Give these functions every value they read as an argument. The coverage
  // build keeps functions out of line, and there an always_comb is not woken
  // by a variable that only a called function reads.

  // Job of the rate dematcher start taken this cycle
  function automatic bit [3:0] taken_rdm_job(logic [DEC_NUM-1:0] take, logic [DEC_NUM*4-1:0] jobs);
    for (int p = 0; p < DEC_NUM; p++) if (take[p]) return jobs[p*4+:4];
    return '0;
  endfunction

  // Position of the recorded job, found by the entry that the unit records,
  // and whether an older job of its flow is open. Tags need not be unique.
  function automatic int record_position(job_t queue[$], bit active, bit [3:0] entry);
    if (!active) return -1;
    for (int n = 0; n < queue.size(); n++) begin
      if (queue[n].entry == entry) return n;
    end
    return -1;
  endfunction

  function automatic bit older_of_flow(job_t queue[$], int position);
    for (int n = 0; n < position; n++) begin
      if (queue[n].handle == queue[position].handle && queue[n].wq == queue[position].wq) return 1;
    end
    return 0;
  endfunction

  // Earlier entries of a pipeline's fill order that ended without a decode
  function automatic bit fill_head_ok(bit [3:0] fills[$], logic [ENTRY_NUM-1:0] ended,
                                      bit [3:0] job);
    for (int n = 0; n < fills.size(); n++) begin
      if (fills[n] == job) return 1;
      if (!ended[fills[n]]) return 0;
    end
    return 0;
  endfunction

  // Two images, taken as arcs of the circle of 64-bit addresses, meet when
  // either one holds the other's first byte
  function automatic bit images_meet(bit [63:0] first_a, bit [63:0] length_a, bit [63:0] first_b,
                                     bit [63:0] length_b);
    return (first_b - first_a < length_a) || (first_a - first_b < length_b);
  endfunction

  // Earlier live entries on an overlapping image of the same PASID, from the
  // shadow and not from the unit's masks
  function automatic logic [ENTRY_NUM-1:0] image_blockers(
      bit [3:0] job, bit harq[16], logic [ENTRY_NUM-1:0] live, int unsigned seq[16],
      bit [19:0] pasid[16], bit [63:0] first[16], bit [63:0] length[16]);
    logic [ENTRY_NUM-1:0] found = '0;
    if (!harq[job]) return found;
    for (int k = 0; k < ENTRY_NUM; k++) begin
      if (k != job && harq[k] && live[k] && seq[k] < seq[job] && pasid[k] == pasid[job] &&
          images_meet(first[k], length[k], first[job], length[job]))
        found[k] = 1'b1;
    end
    return found;
  endfunction

  // Decide the shadow checks before the edge, so that the assertions sample
  // them and not the shadow updated at the edge
  always_comb begin
    harq_blockers = image_blockers(
      taken_rdm_job(
        rdm_take, rdm_start_job
      ),
      entry_harq,
      entry_image_live,
      entry_seq,
      entry_pasid,
      entry_first,
      entry_length
    );
    pool_dec_count = $countones(pool_dec & ~(entry_free & ~past_free));
    pool_enc_count = $countones(pool_enc & ~(entry_free & ~past_free));
    record_pos = record_position(open_q, record_active, record_entry);
    record_flow_ok = record_pos >= 0 && !older_of_flow(open_q, record_pos);
    record_fields_ok = record_pos >= 0 && command_addr == open_q[record_pos].addr &&
        command_pasid == open_q[record_pos].pasid &&
        rec_wr_data[191:160] == open_q[record_pos].tag &&
        rec_wr_data[211:192] == open_q[record_pos].pasid;
    for (int p = 0; p < DEC_NUM; p++) begin
      dec_fill_ok[p] = fill_head_ok(fill_q[p], entry_ended, dec_start_job[p*4+:4]);
      dec_ctx_ok[p] = !entry_last[dec_start_job[p*4+:4]] ||
          (ctx_q[entry_ctx[dec_start_job[p*4+:4]]].size() > 0 &&
           ctx_q[entry_ctx[dec_start_job[p*4+:4]]][0] == dec_start_job[p*4+:4]);
    end
    ctx_event_entry = index_of(ctx_event_sel);
    ctx_event_ok = ctx_q[entry_ctx[ctx_event_entry]].size() > 0 &&
        ctx_q[entry_ctx[ctx_event_entry]][0] == ctx_event_entry;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q.delete();
      retire_handle_q.delete();
      retire_enc_q.delete();
      command_open <= 1'b0;
      data_open <= 1'b0;
      dec_held = 0;
      enc_held = 0;
      records_open <= 0;
      for (int p = 0; p < DEC_NUM; p++) begin
        rdm_order_q[p].delete();
        dec_order_q[p].delete();
        fill_q[p].delete();
        in_rdm[p] = '0;
        in_dec[p] = '0;
        core_jobs[p] = 0;
      end
      for (int c = 0; c < 16; c++) ctx_q[c].delete();
      enc_order_q.delete();
      in_enc = '0;
      disp_seq = 0;
      rdm_pass_bad <= 1'b0;
      prev_rdm_pick <= '0;
      pool_dec <= '0;
      pool_enc <= '0;
      past_free <= '1;
      for (int k = 0; k < 16; k++) entry_harq[k] = 1'b0;
    end else begin
      // Judge an assignment before this edge moves the shadow, and report it
      // a cycle later: Verilator otherwise samples the moved shadow. The job
      // assigned is the oldest that could start when it was picked.
      rdm_pass_bad <= 1'b0;
      for (int k = 0; k < ENTRY_NUM; k++) begin
        if (rdm_issue && prev_rdm_pick[k] && entry_seq[k] < entry_seq[rdm_issue_entry])
          rdm_pass_bad <= 1'b1;
      end
      prev_rdm_pick <= rdm_pick_mask;

      // Page request pool members, from the cycle after the handshake until
      // the entry frees
      // An entry stays free through its checks, so it leaves the pool only
      // when it becomes free again
      past_free <= entry_free;
      pool_dec <= pool_dec & ~(entry_free & ~past_free);
      pool_enc <= pool_enc & ~(entry_free & ~past_free);
      if (dec_disp_valid && dec_disp_ready && cfg_wq_pr_enable[dec_disp_wq])
        pool_dec[alloc_entry] <= 1'b1;
      if (enc_disp_valid && enc_disp_ready && cfg_wq_pr_enable[enc_disp_wq])
        pool_enc[alloc_entry] <= 1'b1;
      if (disp_take) begin
        entry_harq[alloc_entry] = !(enc_disp_valid && enc_disp_ready) &&
            (dec_disp_desc[10] || dec_disp_desc[11]);
        entry_pasid[alloc_entry] = dec_disp_pasid;
        entry_first[alloc_entry] = dec_disp_desc[383:320];
        entry_length[alloc_entry] = 64'(3 * dec_disp_desc[44:32]) + 64'd12;
      end

      // Dispatch
      if (dec_disp_valid && dec_disp_ready) begin
        open_q.push_back('{alloc_entry, dec_disp_desc[223:192], dec_disp_pasid, dec_disp_handle,
                           dec_disp_wq, dec_disp_desc[511:448], 1'b0});
        dec_held++;
      end
      if (enc_disp_valid && enc_disp_ready) begin
        open_q.push_back('{alloc_entry, enc_disp_desc[223:192], enc_disp_pasid, enc_disp_handle,
                           enc_disp_wq, enc_disp_desc[511:448], 1'b1});
        enc_held++;
      end
      if (disp_take) entry_seq[alloc_entry] = ++disp_seq;

      // Records and retirements
      if (rec_wr_valid && rec_wr_ready) begin
        found = record_position(open_q, record_active, record_entry);
        if (found >= 0) begin
          retire_handle_q.push_back(open_q[found].handle);
          retire_enc_q.push_back(open_q[found].enc);
          open_q.delete(found);
        end
      end
      if (ret_valid && retire_handle_q.size() > 0) begin
        void'(retire_handle_q.pop_front());
        if (retire_enc_q.pop_front()) enc_held--;
        else dec_held--;
      end
      if (rec_wr_valid && rec_wr_ready && !ret_valid) records_open <= records_open + 1;
      else if (ret_valid && !(rec_wr_valid && rec_wr_ready)) records_open <= records_open - 1;
      if (rec_cmd_valid && rec_cmd_ready) begin
        command_open  <= 1'b1;
        command_addr  <= rec_cmd_addr;
        command_pasid <= rec_cmd_pasid;
      end else if (rec_wr_valid && rec_wr_ready) begin
        command_open <= 1'b0;
      end
      if (rec_wr_valid && rec_wr_ready) data_open <= 1'b1;
      else if (rec_done_valid) data_open <= 1'b0;

      // Pipelines
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_done_valid[p]) begin
          if (rdm_order_q[p].size() > 0) void'(rdm_order_q[p].pop_front());
          in_rdm[p][rdm_done_job[p*4+:4]] = 1'b0;
        end
        if (dec_done_valid[p]) begin
          if (dec_order_q[p].size() > 0) void'(dec_order_q[p].pop_front());
          in_dec[p][dec_done_job[p*4+:4]] = 1'b0;
        end
        if (rdm_take[p]) begin
          rdm_order_q[p].push_back(rdm_start_job[p*4+:4]);
          fill_q[p].push_back(rdm_start_job[p*4+:4]);
          in_rdm[p][rdm_start_job[p*4+:4]] = 1'b1;
        end
        if (dec_take[p]) begin
          dec_order_q[p].push_back(dec_start_job[p*4+:4]);
          in_dec[p][dec_start_job[p*4+:4]] = 1'b1;
          while (fill_q[p].size() > 0 && fill_q[p][0] != dec_start_job[p*4+:4])
            void'(fill_q[p].pop_front());
          if (fill_q[p].size() > 0) void'(fill_q[p].pop_front());
        end
        core_jobs[p] = core_jobs[p] + int'(dec_take[p]) - int'(dec_done_valid[p]);
        // Drop filled jobs that ended without a decode
        for (int n = fill_q[p].size() - 1; n >= 0; n--) begin
          if (entry_ended[fill_q[p][n]] && !(dec_take[p] && dec_start_job[p*4+:4] == fill_q[p][n]))
            fill_q[p].delete(n);
        end
      end
      if (enc_done_valid) begin
        if (enc_order_q.size() > 0) void'(enc_order_q.pop_front());
        in_enc[enc_done_job] = 1'b0;
      end
      if (enc_start_valid && enc_start_ready) begin
        enc_order_q.push_back(enc_start_job);
        in_enc[enc_start_job] = 1'b1;
      end

      // Context events in join order per context
      if (ctx_event && ctx_q[entry_ctx[ctx_event_entry]].size() > 0 &&
          ctx_q[entry_ctx[ctx_event_entry]][0] == ctx_event_entry)
        void'(ctx_q[entry_ctx[ctx_event_entry]].pop_front());
      if (ctx_join) begin
        entry_ctx[ctx_join_entry] = ctx_join_ctx;
        ctx_q[ctx_join_ctx].push_back(ctx_join_entry);
      end
    end
  end

  // Whether an engine still holds the job of the record entry
  always_comb begin
    record_held = in_enc[record_entry];
    for (int p = 0; p < DEC_NUM; p++) begin
      if (in_rdm[p][record_entry] || in_dec[p][record_entry]) record_held = 1'b1;
    end
  end

  // Handshakes hold their payload, pipeline by pipeline
  for (genvar p = 0; p < DEC_NUM; p++) begin : g_pipe
    a_rdm_start_stable :
    assert property (@(posedge clk) disable iff (!rst_n) rdm_start_valid[p] && !rdm_start_ready[p] |=>
                     rdm_start_valid[p] && $stable(
        rdm_start_job[p*4+:4]
    ) && $stable(
        rdm_start_buf[p]
    ) && $stable(
        rdm_start_desc[p*512+:512]
    ) && $stable(
        rdm_start_pasid[p*20+:20]
    ) && $stable(
        rdm_start_priv[p]
    ))
    else begin
      lgz_check_pkg::fail();
      $error("rdm_start of pipeline %0d dropped or changed before ready", p);
    end

    a_dec_start_stable :
    assert property (@(posedge clk) disable iff (!rst_n) dec_start_valid[p] && !dec_start_ready[p] |=>
                     dec_start_valid[p] && $stable(
        dec_start_job[p*4+:4]
    ) && $stable(
        dec_start_buf[p]
    ) && $stable(
        dec_start_desc[p*512+:512]
    ) && $stable(
        dec_start_pasid[p*20+:20]
    ) && $stable(
        dec_start_priv[p]
    ) && $stable(
        dec_start_ctx[p*24+:24]
    ))
    else begin
      lgz_check_pkg::fail();
      $error("dec_start of pipeline %0d dropped or changed before ready", p);
    end

    // Each pipeline takes a job once and ends only jobs it holds, in start order
    a_rdm_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rdm_take[p] |-> !in_rdm[p][rdm_start_job[p*4+:4]] &&
                     !in_dec[p][rdm_start_job[p*4+:4]])
    else begin
      lgz_check_pkg::fail();
      $error("job %0d started on rate dematcher %0d twice", rdm_start_job[p*4+:4], p);
    end

    a_dec_once :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dec_take[p] |-> !in_dec[p][dec_start_job[p*4+:4]])
    else begin
      lgz_check_pkg::fail();
      $error("job %0d started on core %0d twice", dec_start_job[p*4+:4], p);
    end

    a_rdm_done_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rdm_done_valid[p] |-> rdm_order_q[p].size() > 0 &&
                     rdm_done_job[p*4+:4] == rdm_order_q[p][0])
    else begin
      lgz_check_pkg::fail();
      $error("rdm_done of pipeline %0d for job %0d out of start order", p, rdm_done_job[p*4+:4]);
    end

    a_dec_done_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dec_done_valid[p] |-> dec_order_q[p].size() > 0 &&
                     dec_done_job[p*4+:4] == dec_order_q[p][0])
    else begin
      lgz_check_pkg::fail();
      $error("dec_done of pipeline %0d for job %0d out of start order", p, dec_done_job[p*4+:4]);
    end

    a_rdm_cancel_known :
    assert property (@(posedge clk) disable iff (!rst_n) rdm_cancel[p] |-> in_rdm[p][rdm_cancel_job[p*4+:4]])
    else begin
      lgz_check_pkg::fail();
      $error("rdm_cancel of pipeline %0d for job %0d that it does not hold", p,
             rdm_cancel_job[p*4+:4]);
    end

    a_dec_cancel_known :
    assert property (@(posedge clk) disable iff (!rst_n) dec_cancel[p] |-> in_dec[p][dec_cancel_job[p*4+:4]])
    else begin
      lgz_check_pkg::fail();
      $error("dec_cancel of pipeline %0d for job %0d that it does not hold", p,
             dec_cancel_job[p*4+:4]);
    end

    // A pipeline decodes in the order of its fills
    a_dec_fill_order :
    assert property (@(posedge clk) disable iff (!rst_n) dec_take[p] |-> dec_fill_ok[p])
    else begin
      lgz_check_pkg::fail();
      $error("core %0d started job %0d ahead of an earlier fill", p, dec_start_job[p*4+:4]);
    end

    // A last CB reads its context only after every earlier event of it
    a_ctx_read_order :
    assert property (@(posedge clk) disable iff (!rst_n) dec_take[p] |-> dec_ctx_ok[p])
    else begin
      lgz_check_pkg::fail();
      $error("last CB job %0d started with earlier context events pending", dec_start_job[p*4+:4]);
    end

    // Statistics follow the decode handshakes
    a_stat_start :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 stat_dec_start[p] == $past(dec_take[p]))
    else begin
      lgz_check_pkg::fail();
      $error("stat_dec_start of pipeline %0d is not its decode start", p);
    end

    a_stat_busy :
    assert property (@(posedge clk) disable iff (!rst_n) stat_dec_busy[p] == (core_jobs[p] > 0))
    else begin
      lgz_check_pkg::fail();
      $error("stat_dec_busy of pipeline %0d with %0d jobs in its core", p, core_jobs[p]);
    end
  end

  // One rate dematcher start a cycle, in dispatch order
  a_rdm_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rdm_take) <= 1)
  else begin
    lgz_check_pkg::fail();
    $error("two rate dematcher starts in one cycle");
  end

  a_rdm_start_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !rdm_pass_bad)
  else begin
    lgz_check_pkg::fail();
    $error("rate dematcher start passed an older job that could start");
  end

  // No assigned decode job waits for another job: at its fill a last CB has
  // every earlier event of its context behind it, and a HARQ job no earlier
  // job of its PASID on an overlapping image that has not finished with it
  for (genvar p = 0; p < DEC_NUM; p++) begin : g_no_wait
    a_rdm_start_ctx_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rdm_take[p] && entry_last[rdm_start_job[p*4+:4]] |->
                     entry_ctx_clear[rdm_start_job[p*4+:4]])
    else begin
      lgz_check_pkg::fail();
      $error("last CB job %0d filled with earlier context events pending", rdm_start_job[p*4+:4]);
    end

    a_rdm_start_image_free :
    assert property (@(posedge clk) disable iff (!rst_n) rdm_take[p] |-> harq_blockers == '0)
    else begin
      lgz_check_pkg::fail();
      $error("HARQ job %0d filled while earlier jobs %h on its image are unfinished",
             rdm_start_job[p*4+:4], harq_blockers);
    end

    // A pipeline that waits for a page is assigned nothing
    a_rdm_no_assign_in_page_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rdm_issue && rdm_issue_pipe[p] |-> !rdm_pr_wait[p] && !dec_pr_wait[p])
    else begin
      lgz_check_pkg::fail();
      $error("job assigned to pipeline %0d while it waits for a page", p);
    end
  end

  // Decoder cost of the microarchitecture (section Cost functions) of a
  // valid decode descriptor
  function automatic int spec_dec_cost(bit [511:0] desc);
    int k = desc[44:32];
    int half_iters = desc[60:56];
    int window = desc[126:120];
    int sub_half = (k % 32 == 0) ? k / 32 : ((k % 16 == 0) ? k / 16 : k / 8);
    int border = (window / 4 < sub_half) ? window / 4 : sub_half;
    int latency = window / 2 + 20;
    if (desc[8]) return half_iters * (sub_half + border) + latency + 24;
    return border + half_iters * (sub_half + latency) + 24;
  endfunction

  // Work ahead of each pipeline: the cost of the jobs in its buffers, less
  // one for each cycle of their decodes, until the unit frees the buffer
  int spec_work[2*DEC_NUM];
  bit spec_decoding[2*DEC_NUM];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2 * DEC_NUM; b++) begin
        spec_work[b] <= 0;
        spec_decoding[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < 2 * DEC_NUM; b++) begin
        if (buf_clear[b]) begin
          spec_work[b] <= 0;
          spec_decoding[b] <= 1'b0;
        end else begin
          if (dec_start_valid[b/2] && dec_start_ready[b/2] && (dec_start_buf[b/2] == b[0]))
            spec_decoding[b] <= 1'b1;
          if (rdm_start_valid[b/2] && rdm_start_ready[b/2] && (rdm_start_buf[b/2] == b[0]) &&
              buf_busy[b])
            spec_work[b] <= spec_dec_cost(rdm_start_desc[(b/2)*512+:512]);
          else if (spec_decoding[b] && (spec_work[b] > 0)) spec_work[b] <= spec_work[b] - 1;
        end
      end
    end
  end

  // Work ahead above which a fill may wait for a pipeline that cannot take
  // it, and the countdown steps of the cycle in which the unit registers
  // its compares
  localparam int PipeLevel = 1024;
  localparam int CompareSlack = 2;

  // A fill goes to the open pipeline with the least work ahead among the
  // open ones, and never to one with more than PipeLevel cycles more work
  // than an eligible pipeline. Eligible is no page wait and no unfinished
  // block_on_fault job, and open adds a ready rate dematcher and a free
  // input buffer.
  function automatic bit choice_ok(input bit [DEC_NUM-1:0] issue_pipe,
                                   input bit [DEC_NUM-1:0] passed_over,
                                   input bit [DEC_NUM-1:0] open,
                                   input bit [2*DEC_NUM*32-1:0] work);
    int ahead_p;
    int ahead_q;
    choice_ok = 1'b1;
    for (int p = 0; p < DEC_NUM; p++) begin
      for (int q = 0; q < DEC_NUM; q++) begin
        ahead_p = int'(work[64*p+:32]) + int'(work[64*p+32+:32]);
        ahead_q = int'(work[64*q+:32]) + int'(work[64*q+32+:32]);
        if ((q != p) && issue_pipe[p] && open[q] && (ahead_p > ahead_q + CompareSlack))
          choice_ok = 1'b0;
        if ((q != p) && issue_pipe[p] && !passed_over[q] &&
            (ahead_p > ahead_q + PipeLevel + CompareSlack))
          choice_ok = 1'b0;
      end
    end
  endfunction

  // Busy cycles of a rate dematcher below which a fill still waits for its
  // lighter pipeline, and the cycles of slack that the check allows past them
  localparam int FreshCycles = 256;
  localparam int FreshSlack = 2;

  // Whether an open pipeline has work ahead within PipeLevel cycles of the
  // least eligible one, less the slack, and no lighter eligible pipeline
  // that cannot take the job has a fresh rate dematcher, so that a fill
  // must not wait
  function automatic bit fill_due(input bit [DEC_NUM-1:0] passed_over,
                                  input bit [DEC_NUM-1:0] open,
                                  input bit [DEC_NUM-1:0] fresh,
                                  input bit [2*DEC_NUM*32-1:0] work);
    int least = -1;
    int ahead_p;
    int ahead_q;
    bit waits;
    fill_due = 1'b0;
    for (int p = 0; p < DEC_NUM; p++) begin
      ahead_p = int'(work[64*p+:32]) + int'(work[64*p+32+:32]);
      if (!passed_over[p] && (least < 0 || ahead_p < least)) least = ahead_p;
    end
    for (int p = 0; p < DEC_NUM; p++) begin
      ahead_p = int'(work[64*p+:32]) + int'(work[64*p+32+:32]);
      waits = 1'b0;
      for (int q = 0; q < DEC_NUM; q++) begin
        ahead_q = int'(work[64*q+:32]) + int'(work[64*q+32+:32]);
        if ((q != p) && !passed_over[q] && !open[q] && fresh[q] && (ahead_q < ahead_p + CompareSlack))
          waits = 1'b1;
      end
      if (open[p] && !waits && (ahead_p + CompareSlack <= least + PipeLevel)) fill_due = 1'b1;
    end
  endfunction

  // Count each rate dematcher's busy stretch, up to the end of the slack
  int spec_busy[DEC_NUM];
  bit [DEC_NUM-1:0] spec_fresh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < DEC_NUM; p++) spec_busy[p] <= 0;
    end else begin
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_start_ready[p]) spec_busy[p] <= 0;
        else if (spec_busy[p] < FreshCycles + FreshSlack) spec_busy[p] <= spec_busy[p] + 1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < DEC_NUM; p++)
      spec_fresh[p] = !rdm_start_ready[p] && (spec_busy[p] < FreshCycles + FreshSlack);
  end

  // Pack the work counts, the pipelines that the choice passes over and the
  // open ones
  bit [2*DEC_NUM*32-1:0] spec_work_packed;
  bit [DEC_NUM-1:0] spec_passed_over;
  bit [DEC_NUM-1:0] spec_open;
  logic spec_fill_due;

  // Cycles since a fill's descriptor load. The unit charges the cost a cycle
  // after the load and compares a cycle later, so in that cycle a fill to
  // the other pipeline may wait once on the stale compare.
  logic [1:0] loading_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) loading_seen <= 2'b00;
    else loading_seen <= {loading_seen[0], rdm_loading};
  end

  always_comb begin
    for (int b = 0; b < 2 * DEC_NUM; b++) spec_work_packed[32*b+:32] = spec_work[b];
    spec_passed_over = rdm_pr_wait | dec_pr_wait | pipe_bof;
    for (int p = 0; p < DEC_NUM; p++)
      spec_open[p] = !spec_passed_over[p] && rdm_start_ready[p] && !(buf_busy[2*p] && buf_busy[2*p+1]);
    spec_fill_due = rdm_go && !rdm_loading && !(|rdm_start_valid) && !work_stale && !loading_seen[1] &&
        fill_due(spec_passed_over, spec_open, spec_fresh, spec_work_packed);
  end

  a_rdm_pipe_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rdm_issue |-> choice_ok(rdm_issue_pipe, spec_passed_over, spec_open, spec_work_packed))
  else begin
    lgz_check_pkg::fail();
    $error("fill issued to pipeline mask %b of open mask %b, work ahead %0d+%0d on pipeline 0, %0d+%0d on %0d",
           rdm_issue_pipe, spec_open, spec_work[0], spec_work[1], spec_work[2*DEC_NUM-2],
           spec_work[2*DEC_NUM-1], DEC_NUM - 1);
  end

  // No fill waits while an open pipeline is within PipeLevel of the least
  // work ahead, no lighter pipeline has a fresh rate dematcher, and a
  // decode job could start
  a_rdm_pipe_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n) spec_fill_due |-> rdm_issue)
  else begin
    lgz_check_pkg::fail();
    $error("fill held with open mask %b, fresh mask %b, work ahead %0d+%0d on pipeline 0, %0d+%0d on %0d",
           spec_open, spec_fresh, spec_work[0], spec_work[1], spec_work[2*DEC_NUM-2],
           spec_work[2*DEC_NUM-1], DEC_NUM - 1);
  end

  // No encode start while the encoder waits for a page
  a_enc_no_start_in_page_wait :
  assert property (@(posedge clk) disable iff (!rst_n) enc_issue |-> !enc_pr_wait)
  else begin
    lgz_check_pkg::fail();
    $error("encode job started while the encoder waits for a page");
  end

  // Excuse a take from the pool when the pool or the work queue's pr_enable
  // changed since the port's previous take. The scheduler chooses for a port
  // only while it is empty, so such a descriptor was chosen under the old
  // setting and is taken whatever the count.
  always @(posedge clk) begin
    seen_pool_dec <= cfg_pr_pool_dec;
    seen_pool_enc <= cfg_pr_pool_enc;
    seen_pr_enable <= cfg_wq_pr_enable;
    seen_valid <= 1'b1;
  end

  always_comb begin
    pr_enable_moved = seen_valid ? (cfg_wq_pr_enable ^ seen_pr_enable) : 8'd0;
    dec_excused = dec_pool_moved || (seen_valid && (cfg_pr_pool_dec != seen_pool_dec)) ||
                  dec_pr_moved[dec_disp_wq] || pr_enable_moved[dec_disp_wq];
    enc_excused = enc_pool_moved || (seen_valid && (cfg_pr_pool_enc != seen_pool_enc)) ||
                  enc_pr_moved[enc_disp_wq] || pr_enable_moved[enc_disp_wq];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_pool_moved <= 1'b0;
      enc_pool_moved <= 1'b0;
      dec_pr_moved <= '0;
      enc_pr_moved <= '0;
    end else begin
      dec_pool_moved <= !(dec_disp_valid && dec_disp_ready) &&
                        (dec_pool_moved || (seen_valid && (cfg_pr_pool_dec != seen_pool_dec)));
      enc_pool_moved <= !(enc_disp_valid && enc_disp_ready) &&
                        (enc_pool_moved || (seen_valid && (cfg_pr_pool_enc != seen_pool_enc)));
      dec_pr_moved <= (dec_disp_valid && dec_disp_ready) ? 8'd0 : (dec_pr_moved | pr_enable_moved);
      enc_pr_moved <= (enc_disp_valid && enc_disp_ready) ? 8'd0 : (enc_pr_moved | pr_enable_moved);
    end
  end

  // Each engine's page request entries stay within its pool: the count
  // rises only from below the pool register of the cycle of the take, or by
  // a descriptor that a change excuses, so after the pool is lowered below
  // the count, the count only falls once those are taken
  a_pool_dec_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pool_dec_count <= $past(pool_dec_count) ||
                   $past(pool_dec_count) < $past(cfg_pr_pool_dec) || $past(dec_excused))
  else begin
    lgz_check_pkg::fail();
    $error("%0d decoder entries of page request work queues, pool %0d", pool_dec_count,
           cfg_pr_pool_dec);
  end

  a_pool_enc_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pool_enc_count <= $past(pool_enc_count) ||
                   $past(pool_enc_count) < $past(cfg_pr_pool_enc) || $past(enc_excused))
  else begin
    lgz_check_pkg::fail();
    $error("%0d encoder entries of page request work queues, pool %0d", pool_enc_count,
           cfg_pr_pool_enc);
  end

  a_pool_dec_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_pr_full == (pool_dec_count >= cfg_pr_pool_dec))
  else begin
    lgz_check_pkg::fail();
    $error("dec_pr_full %0d with %0d entries in a pool of %0d", dec_pr_full, pool_dec_count,
           cfg_pr_pool_dec);
  end

  a_pool_enc_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enc_pr_full == (pool_enc_count >= cfg_pr_pool_enc))
  else begin
    lgz_check_pkg::fail();
    $error("enc_pr_full %0d with %0d entries in a pool of %0d", enc_pr_full, pool_enc_count,
           cfg_pr_pool_enc);
  end

  // Context events of one context follow dispatch order
  a_ctx_event_order :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_event |-> ctx_event_ok)
  else begin
    lgz_check_pkg::fail();
    $error("context event of job %0d ahead of an earlier job of its context", ctx_event_entry);
  end

  a_rec_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rec_cmd_valid && !rec_cmd_ready |=>
                   rec_cmd_valid && $stable(
      rec_cmd_pasid
  ) && $stable(
      rec_cmd_priv
  ) && $stable(
      rec_cmd_addr
  ) && $stable(
      rec_cmd_len
  ))
  else begin
    lgz_check_pkg::fail();
    $error("rec_cmd dropped or changed before ready");
  end

  a_rec_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && !rec_wr_ready |=>
                   rec_wr_valid && $stable(
      rec_wr_data
  ))
  else begin
    lgz_check_pkg::fail();
    $error("rec_wr dropped or changed before ready");
  end

  a_irq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) irq_valid && !irq_ready |=>
                   irq_valid && $stable(
      irq_vector
  ) && $stable(
      irq_pasid
  ))
  else begin
    lgz_check_pkg::fail();
    $error("interrupt message dropped or changed before ready");
  end

  a_enc_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_start_valid && !enc_start_ready |=>
                   enc_start_valid && $stable(
      enc_start_job
  ) && $stable(
      enc_start_desc
  ) && $stable(
      enc_start_pasid
  ) && $stable(
      enc_start_priv
  ))
  else begin
    lgz_check_pkg::fail();
    $error("enc_start dropped or changed before ready");
  end

  a_enc_disp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) enc_disp_valid && !enc_disp_ready |=>
                   enc_disp_valid && $stable(
      enc_disp_desc
  ) && $stable(
      enc_disp_handle
  ))
  else begin
    lgz_check_pkg::fail();
    $error("encoder dispatch dropped or changed before ready");
  end

  a_disp_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dec_disp_valid && !dec_disp_ready |=>
                   dec_disp_valid && $stable(
      dec_disp_desc
  ) && $stable(
      dec_disp_handle
  ))
  else begin
    lgz_check_pkg::fail();
    $error("dispatch dropped or changed before ready");
  end

  // One record per job, in dispatch order within each row and work queue
  a_ret_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> retire_handle_q.size() > 0)
  else begin
    lgz_check_pkg::fail();
    $error("ret_valid for handle %0d with no record written", ret_handle);
  end

  a_ret_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ret_valid && retire_handle_q.size() > 0 |-> ret_handle == retire_handle_q[0])
  else begin
    lgz_check_pkg::fail();
    $error("ret_handle %0d is not the job of the last record", ret_handle);
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && rec_wr_ready |->
                   record_flow_ok && rec_wr_data[31])
  else begin
    lgz_check_pkg::fail();
    $error(
        "record of entry %0d with tag %h is not the oldest open job of its row and WQ", record_entry,
        rec_wr_data[191:160]
        );
  end

  a_record_first :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && rec_wr_ready |-> command_open)
  else begin
    lgz_check_pkg::fail();
    $error("record data beat without its command");
  end

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && rec_wr_ready |->
                   record_fields_ok)
  else begin
    lgz_check_pkg::fail();
    $error(
        "record of entry %0d with tag %h and command at %h does not match the job of the entry",
        record_entry,
        rec_wr_data[191:160],
        command_addr
        );
  end

  a_record_done :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && rec_wr_ready |-> !record_held)
  else begin
    lgz_check_pkg::fail();
    $error("record of entry %0d written while an engine holds its job", record_entry);
  end

  a_record_single :
  assert property (@(posedge clk) disable iff (!rst_n) rec_wr_valid && rec_wr_ready |-> records_open == 0)
  else begin
    lgz_check_pkg::fail();
    $error("second record written before the first retired");
  end

  a_record_stream :
  assert property (@(posedge clk) disable iff (!rst_n) rec_cmd_valid |-> rec_cmd_len == 32)
  else begin
    lgz_check_pkg::fail();
    $error("record stream of %0d bytes", rec_cmd_len);
  end

  // Entries are shared, and each engine leaves two to the other
  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) dec_held + enc_held <= ENTRY_NUM)
  else begin
    lgz_check_pkg::fail();
    $error("%0d jobs outstanding in a %0d-entry table", dec_held + enc_held, ENTRY_NUM);
  end

  a_dec_share :
  assert property (@(posedge clk) disable iff (!rst_n) dec_held <= ENTRY_NUM - 2)
  else begin
    lgz_check_pkg::fail();
    $error("decoder holds %0d entries", dec_held);
  end

  a_enc_share :
  assert property (@(posedge clk) disable iff (!rst_n) enc_held <= ENTRY_NUM - 2)
  else begin
    lgz_check_pkg::fail();
    $error("encoder holds %0d entries", enc_held);
  end

  a_disp_one :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(dec_disp_valid && dec_disp_ready && enc_disp_valid && enc_disp_ready))
  else begin
    lgz_check_pkg::fail();
    $error("both dispatch ports taken in one cycle");
  end

  // The encoder takes each job once and ends only jobs it holds
  a_enc_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enc_start_valid && enc_start_ready |-> !in_enc[enc_start_job])
  else begin
    lgz_check_pkg::fail();
    $error("job %0d started on the encoder twice", enc_start_job);
  end

  a_enc_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid |-> in_enc[enc_done_job])
  else begin
    lgz_check_pkg::fail();
    $error("enc_done for job %0d that the encoder does not hold", enc_done_job);
  end

  a_enc_cancel_known :
  assert property (@(posedge clk) disable iff (!rst_n) enc_cancel |-> in_enc[enc_cancel_job])
  else begin
    lgz_check_pkg::fail();
    $error("enc_cancel for job %0d that the encoder does not hold", enc_cancel_job);
  end

  a_enc_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   enc_done_valid |-> enc_order_q.size() > 0 && enc_done_job == enc_order_q[0])
  else begin
    lgz_check_pkg::fail();
    $error("enc_done for job %0d out of start order", enc_done_job);
  end

  // A dispatch takes a free entry, and the counts name every used entry
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) disp_take |-> entry_free[alloc_entry])
  else begin
    lgz_check_pkg::fail();
    $error("dispatch taken into entry %0d, which is in use", alloc_entry);
  end

  a_counts_match_table :
  assert property (@(posedge clk) disable iff (!rst_n) ENTRY_NUM - $countones(
      entry_free
  ) == dec_count + enc_count)
  else begin
    lgz_check_pkg::fail();
    $error(
        "%0d entries in use, %0d counted",
        ENTRY_NUM - $countones(
            entry_free
        ),
        dec_count + enc_count
        );
  end

  // The memory path answers a record after its command and data beat, as
  // the formal harness assumes
  a_rec_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid |-> data_open)
  else begin
    lgz_check_pkg::fail();
    $error("record write answered before its data beat");
  end

  // Commands
  a_cmd_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done)
  else begin
    lgz_check_pkg::fail();
    $error("cmd_done longer than one cycle");
  end

  a_blk_by_command :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {blk_valid, blk_is_wq, blk_index}
  ) |-> $past(
      cmd_valid
  ))
  else begin
    lgz_check_pkg::fail();
    $error("block target changed without a command");
  end

endmodule

bind lgz_job lgz_job_chk #(
    .DEC_NUM  (DEC_NUM),
    .ENTRY_NUM(ENTRY_NUM)
) u_lgz_job_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dec_disp_valid (dec_disp_valid),
    .dec_disp_ready (dec_disp_ready),
    .dec_disp_desc  (dec_disp_desc),
    .dec_disp_handle(dec_disp_handle),
    .dec_disp_pasid (dec_disp_pasid),
    .dec_disp_wq    (dec_disp_wq),
    .enc_disp_valid (enc_disp_valid),
    .enc_disp_ready (enc_disp_ready),
    .enc_disp_desc  (enc_disp_desc),
    .enc_disp_handle(enc_disp_handle),
    .enc_disp_pasid (enc_disp_pasid),
    .enc_disp_wq    (enc_disp_wq),
    .ret_valid      (ret_valid),
    .ret_handle     (ret_handle),
    .blk_valid      (blk_valid),
    .blk_is_wq      (blk_is_wq),
    .blk_index      (blk_index),
    .cmd_valid      (cmd_valid),
    .cmd_done       (cmd_done),
    .rdm_start_valid(rdm_start_valid),
    .rdm_start_ready(rdm_start_ready),
    .rdm_start_job  (rdm_start_job),
    .rdm_start_buf  (rdm_start_buf),
    .rdm_start_desc (rdm_start_desc),
    .rdm_start_pasid(rdm_start_pasid),
    .rdm_start_priv (rdm_start_priv),
    .rdm_done_valid (rdm_done_valid),
    .rdm_done_job   (rdm_done_job),
    .rdm_done_status(rdm_done_status),
    .rdm_cancel     (rdm_cancel),
    .rdm_cancel_job (rdm_cancel_job),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_start_job  (dec_start_job),
    .dec_start_buf  (dec_start_buf),
    .dec_start_desc (dec_start_desc),
    .dec_start_pasid(dec_start_pasid),
    .dec_start_priv (dec_start_priv),
    .dec_start_ctx  (dec_start_ctx),
    .dec_done_valid (dec_done_valid),
    .dec_done_job   (dec_done_job),
    .dec_cancel     (dec_cancel),
    .dec_cancel_job (dec_cancel_job),
    .stat_dec_start (stat_dec_start),
    .stat_dec_busy  (stat_dec_busy),
    .enc_start_valid(enc_start_valid),
    .enc_start_ready(enc_start_ready),
    .enc_start_job  (enc_start_job),
    .enc_start_desc (enc_start_desc),
    .enc_start_pasid(enc_start_pasid),
    .enc_start_priv (enc_start_priv),
    .enc_done_valid (enc_done_valid),
    .enc_done_job   (enc_done_job),
    .enc_cancel     (enc_cancel),
    .enc_cancel_job (enc_cancel_job),
    .rec_cmd_valid  (rec_cmd_valid),
    .rec_cmd_ready  (rec_cmd_ready),
    .rec_cmd_pasid  (rec_cmd_pasid),
    .rec_cmd_priv   (rec_cmd_priv),
    .rec_cmd_addr   (rec_cmd_addr),
    .rec_cmd_len    (rec_cmd_len),
    .rec_wr_valid   (rec_wr_valid),
    .rec_wr_ready   (rec_wr_ready),
    .rec_wr_data    (rec_wr_data),
    .rec_done_valid (rec_done_valid),
    .irq_valid      (irq_valid),
    .irq_ready      (irq_ready),
    .irq_vector     (irq_vector),
    .irq_pasid      (irq_pasid),
    .disp_take      (disp_take),
    .alloc_entry    (alloc_entry),
    .entry_free     (entry_free),
    .entry_ended    (ended),
    .entry_last     (entry_last),
    .record_active  (rec_active),
    .record_entry   (rec_entry),
    .dec_count      (dec_count),
    .enc_count      (enc_count),
    .ctx_join       (u_ctx.join_valid),
    .ctx_join_entry (u_ctx.join_entry),
    .ctx_join_ctx   (u_ctx.join_ctx),
    .ctx_event      (u_ctx.event_valid),
    .ctx_event_sel  (u_ctx.event_sel),
    .cfg_wq_pr_enable(cfg_wq_pr_enable),
    .cfg_pr_pool_dec(cfg_pr_pool_dec),
    .cfg_pr_pool_enc(cfg_pr_pool_enc),
    .dec_pr_full    (dec_pr_full),
    .enc_pr_full    (enc_pr_full),
    .rdm_pr_wait    (rdm_pr_wait),
    .dec_pr_wait    (dec_pr_wait),
    .enc_pr_wait    (enc_pr_wait),
    .entry_image_live(image_live),
    .entry_ctx_clear(ctx_clear),
    .rdm_pick_mask  (pick_mask[PICK_RDM*ENTRY_NUM+:ENTRY_NUM]),
    .rdm_go         (u_start.rdm_go),
    .rdm_loading    (u_start.rdm_loading),
    .work_stale     (u_start.work_stale),
    .rdm_issue      (u_start.rdm_issue),
    .rdm_issue_entry(u_start.rdm_cand_entry),
    .rdm_issue_pipe (u_start.rdm_pipe_sel),
    .enc_issue      (u_start.enc_issue),
    .buf_busy       (u_start.buf_busy),
    .buf_clear      (u_start.buf_clear),
    .pipe_bof       (u_start.pipe_bof)
);

// Age matrix of the job table
module lgz_job_order_chk #(
    parameter int ENTRY_NUM = 16
) (
    input wire clk,
    input wire rst_n,
    input wire alloc_valid,
    input wire [3:0] alloc_entry,
    input wire retire_valid,
    input wire [3:0] retire_entry,
    input wire [ENTRY_NUM-1:0] older_of_retire
);

  // Live entries, shadowed from allocations and retirements
  bit [ENTRY_NUM-1:0] live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= '0;
    else begin
      if (retire_valid) live[retire_entry] <= 1'b0;
      if (alloc_valid) live[alloc_entry] <= 1'b1;
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !live[alloc_entry])
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d allocated while live", alloc_entry);
  end

  a_retire_live :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> live[retire_entry])
  else begin
    lgz_check_pkg::fail();
    $error("entry %0d retired while free", retire_entry);
  end

  // The age row of a retiring entry names only live entries
  a_retire_row_live :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> (older_of_retire & ~live) == '0)
  else begin
    lgz_check_pkg::fail();
    $error("age row of retiring entry %0d names a free entry", retire_entry);
  end

endmodule

bind lgz_job_order lgz_job_order_chk #(
    .ENTRY_NUM(ENTRY_NUM)
) u_lgz_job_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .alloc_valid    (alloc_valid),
    .alloc_entry    (alloc_entry),
    .retire_valid   (retire_valid),
    .retire_entry   (retire_entry),
    .older_of_retire(older[retire_entry])
);

// TB contexts of the descriptor checks
module lgz_job_check_chk #(
    parameter int CTX_NUM  = 16,
    parameter int HANDLE_W = 8
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    input wire in_ready,
    input wire busy,
    input wire abort_hit,
    input wire abort_wq,
    input wire close_valid,
    input wire [HANDLE_W-1:0] close_handle,
    input wire [HANDLE_W-1:0] handle,
    input wire out_valid,
    input wire [CTX_NUM-1:0] ctx_open
);

  // Row abort hits on the job in the checks, shadowed from the inputs. The
  // command cycle of an abort of the job's row counts as a hit.
  bit row_hit_seen;
  logic row_hit_any;

  assign row_hit_any = row_hit_seen ||
      (busy && ((abort_hit && !abort_wq) || (close_valid && (close_handle == handle))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_hit_seen <= 1'b0;
    else if (in_valid && in_ready) row_hit_seen <= 1'b0;
    else if (row_hit_any) row_hit_seen <= 1'b1;
  end

  // Contexts open only as a job leaves the checks
  a_ctx_open_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_open & ~$past(ctx_open)) != '0 |-> out_valid)
  else begin
    lgz_check_pkg::fail();
    $error("context opened outside the end of a check");
  end

  // A job that a row abort hit opens no context
  a_ctx_row_abort_opens_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && $past(row_hit_any) |-> (ctx_open & ~$past(ctx_open)) == '0)
  else begin
    lgz_check_pkg::fail();
    $error("a job hit by a row abort opened context bits %h", ctx_open & ~$past(ctx_open));
  end

endmodule

bind lgz_job_check lgz_job_check_chk #(
    .CTX_NUM (CTX_NUM),
    .HANDLE_W(HANDLE_W)
) u_lgz_job_check_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .in_ready    (in_ready),
    .busy        (busy),
    .abort_hit   (abort_hit),
    .abort_wq    (abort_wq),
    .close_valid (close_valid),
    .close_handle(close_handle),
    .handle      (handle),
    .out_valid   (out_valid),
    .ctx_open    (ctx_open)
);

// HARQ image wait masks
module lgz_job_wait_chk #(
    parameter int ENTRY_NUM = 16
) (
    input wire clk,
    input wire rst_n,
    input wire range_valid,
    input wire join_valid,
    input wire [3:0] join_entry,
    input wire [ENTRY_NUM-1:0] image_live,
    input wire [ENTRY_NUM-1:0] harq_mask[ENTRY_NUM]
);

  // Cycles from a range to its join that the image compares need, as the
  // formal proof of the wait masks assumes
  localparam int Settle = 3;

  // Join order of the entries, shadowed from the joins
  int unsigned join_seq[ENTRY_NUM];
  int unsigned joins;
  logic [ENTRY_NUM-1:0] past_live;
  logic masks_ok;
  logic range_open;
  int range_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joins <= 0;
      past_live <= '0;
    end else begin
      past_live <= image_live;
      if (join_valid) begin
        join_seq[join_entry] <= joins + 1;
        joins <= joins + 1;
      end
    end
  end

  // Follow the job in the checks from its range to its join
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_open <= 1'b0;
      range_age  <= 0;
    end else if (range_valid) begin
      range_open <= 1'b1;
      range_age  <= 1;
    end else begin
      if (join_valid) range_open <= 1'b0;
      if (range_age < Settle) range_age <= range_age + 1;
    end
  end

  a_range_one :
  assert property (@(posedge clk) disable iff (!rst_n) range_valid |-> !range_open)
  else begin
    lgz_check_pkg::fail();
    $error("an image taken while the job before it is still in the checks");
  end

  a_join_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   join_valid |-> range_open && range_age >= Settle && !range_valid)
  else begin
    lgz_check_pkg::fail();
    $error("a job joined %0d cycles after its image was taken", range_age);
  end

  // A mask names only entries that joined earlier and were finishing with
  // their image in the cycle before
  always_comb begin
    masks_ok = 1'b1;
    for (int i = 0; i < ENTRY_NUM; i++) begin
      for (int j = 0; j < ENTRY_NUM; j++) begin
        if (harq_mask[i][j] && !(past_live[j] && join_seq[j] < join_seq[i])) masks_ok = 1'b0;
      end
    end
  end

  a_harq_mask_older_live :
  assert property (@(posedge clk) disable iff (!rst_n) masks_ok)
  else begin
    lgz_check_pkg::fail();
    $error("a HARQ wait mask names an entry that is not an older job on its image");
  end

endmodule

bind lgz_job_wait lgz_job_wait_chk #(
    .ENTRY_NUM(ENTRY_NUM)
) u_lgz_job_wait_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .range_valid(range_valid),
    .join_valid (join_valid),
    .join_entry (join_entry),
    .image_live (image_live),
    .harq_mask  (harq_mask)
);

// Context wait masks
module lgz_job_ctx_mask_chk #(
    parameter int ENTRY_NUM = 16
) (
    input wire clk,
    input wire rst_n,
    input wire join_valid,
    input wire [3:0] join_entry,
    input wire [ENTRY_NUM-1:0] pending,
    input wire [ENTRY_NUM-1:0] wait_mask[ENTRY_NUM]
);

  int unsigned join_seq[ENTRY_NUM];
  int unsigned joins;
  logic masks_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) joins <= 0;
    else if (join_valid) begin
      join_seq[join_entry] <= joins + 1;
      joins <= joins + 1;
    end
  end

  // A context mask names only pending events of entries that joined earlier
  always_comb begin
    masks_ok = 1'b1;
    for (int i = 0; i < ENTRY_NUM; i++) begin
      for (int j = 0; j < ENTRY_NUM; j++) begin
        if (pending[i] && wait_mask[i][j] && !(pending[j] && join_seq[j] < join_seq[i]))
          masks_ok = 1'b0;
      end
    end
  end

  a_ctx_mask_older_live :
  assert property (@(posedge clk) disable iff (!rst_n) masks_ok)
  else begin
    lgz_check_pkg::fail();
    $error("a context wait mask names an entry that is not an older pending event");
  end

endmodule

bind lgz_job_ctx lgz_job_ctx_mask_chk #(
    .ENTRY_NUM(ENTRY_NUM)
) u_lgz_job_ctx_mask_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .join_valid(join_valid),
    .join_entry(join_entry),
    .pending   (pending),
    .wait_mask (wait_mask)
);

// Job unit checker of block_on_fault pipelines

module lgz_job_bof_chk #(
    parameter int DEC_NUM   = 2,
    parameter int ENTRY_NUM = 16,
    parameter int JOB_W     = 4,
    parameter int DESC_W    = 512
) (
    input wire clk,
    input wire rst_n,
    input wire [DEC_NUM-1:0] rdm_start_valid,
    input wire [DEC_NUM-1:0] rdm_start_ready,
    input wire [DEC_NUM*JOB_W-1:0] rdm_start_job,
    input wire [DEC_NUM*DESC_W-1:0] rdm_start_desc,
    input wire [ENTRY_NUM-1:0] ended,
    input wire [ENTRY_NUM-1:0] entry_free
);
  localparam int BlockOnFault = 13;

  logic [DEC_NUM-1:0] rdm_take;
  logic [ENTRY_NUM-1:0] bof_live;
  logic [ENTRY_NUM-1:0] bof_pipe[DEC_NUM];
  logic [DEC_NUM-1:0] bof_started;

  assign rdm_take = rdm_start_valid & rdm_start_ready;

  // Track each block_on_fault job from its fill start until its entry ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bof_live <= '0;
      for (int p = 0; p < DEC_NUM; p++) bof_pipe[p] <= '0;
    end else begin
      for (int e = 0; e < ENTRY_NUM; e++) begin
        if (ended[e] || entry_free[e]) begin
          bof_live[e] <= 1'b0;
          for (int p = 0; p < DEC_NUM; p++) bof_pipe[p][e] <= 1'b0;
        end
      end
      for (int p = 0; p < DEC_NUM; p++) begin
        if (rdm_take[p] && rdm_start_desc[p*DESC_W+BlockOnFault]) begin
          bof_live[rdm_start_job[p*JOB_W+:JOB_W]] <= 1'b1;
          bof_pipe[p][rdm_start_job[p*JOB_W+:JOB_W]] <= 1'b1;
        end
      end
    end
  end

  // A pipeline that holds an unfinished block_on_fault job fills no other job
  for (genvar p = 0; p < DEC_NUM; p++) begin : g_bof
    logic [ENTRY_NUM-1:0] others;
    always_comb begin
      others = bof_pipe[p] & bof_live;
      others[rdm_start_job[p*JOB_W+:JOB_W]] = 1'b0;
    end

    a_rdm_no_start_behind_bof :
    assert property (@(posedge clk) disable iff (!rst_n) rdm_take[p] |-> others == '0)
    else begin
      lgz_check_pkg::fail();
      $error("pipeline %0d filled job %0d while it holds unfinished block_on_fault jobs %h",
             p, rdm_start_job[p*JOB_W+:JOB_W], others);
    end

    assign bof_started[p] = rdm_take[p] && rdm_start_desc[p*DESC_W+BlockOnFault];

    c_rdm_start_bof :
    cover property (@(posedge clk) disable iff (!rst_n) bof_started[p]);
  end

endmodule

bind lgz_job lgz_job_bof_chk #(
    .DEC_NUM  (DEC_NUM),
    .ENTRY_NUM(ENTRY_NUM),
    .JOB_W    (JOB_W),
    .DESC_W   (DESC_W)
) u_lgz_job_bof_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rdm_start_valid(rdm_start_valid),
    .rdm_start_ready(rdm_start_ready),
    .rdm_start_job  (rdm_start_job),
    .rdm_start_desc (rdm_start_desc),
    .ended          (ended),
    .entry_free     (entry_free)
);

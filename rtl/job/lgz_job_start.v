// Job starts and pipeline assignment

module lgz_job_start (
    clk,
    rst_n,
    rdm_cand,
    rdm_mask,
    dec_cand,
    dec_mask,
    enc_cand,
    enc_mask,
    fill_pending,
    release_buf,
    desc_re,
    desc_raddr,
    desc_rdata,
    load_entry,
    load_pasid,
    load_priv,
    load_ctx,
    issue_sel,
    rdm_taken,
    dec_taken,
    enc_taken,
    entry_pipe,
    fill_clear,
    rdm_start_valid,
    rdm_start_ready,
    rdm_start_job,
    rdm_start_buf,
    rdm_start_desc,
    rdm_start_pasid,
    rdm_start_priv,
    rdm_pr_wait,
    dec_start_valid,
    dec_start_ready,
    dec_start_job,
    dec_start_buf,
    dec_start_desc,
    dec_start_pasid,
    dec_start_priv,
    dec_start_ctx,
    dec_buf_free,
    dec_buf_free_idx,
    dec_pr_wait,
    stat_dec_start,
    enc_start_valid,
    enc_start_ready,
    enc_start_job,
    enc_start_desc,
    enc_start_pasid,
    enc_start_priv,
    enc_pr_wait
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_sfq.vh"
  `include "lgz_dec_cost.vh"

  parameter DEC_NUM = 2;
  parameter ENTRY_NUM = JOB_NUM;

  localparam CRC_W = 24;
  localparam BUF_NUM = 2 * DEC_NUM;
  localparam [ENTRY_NUM-1:0] ONE_HOT = 1;
  localparam WORK_W = COST_W + 1;
  localparam [WORK_W:0] PIPE_LEVEL = 1024;
  localparam FILL_AGE_W = 9;

  input wire clk;
  input wire rst_n;
  input wire [ENTRY_NUM-1:0] rdm_cand;
  input wire [ENTRY_NUM-1:0] rdm_mask;
  input wire [DEC_NUM*ENTRY_NUM-1:0] dec_cand;
  input wire [DEC_NUM*ENTRY_NUM-1:0] dec_mask;
  input wire [ENTRY_NUM-1:0] enc_cand;
  input wire [ENTRY_NUM-1:0] enc_mask;
  input wire [ENTRY_NUM-1:0] fill_pending;
  input wire [ENTRY_NUM-1:0] release_buf;
  output wire desc_re;
  output wire [JOB_W-1:0] desc_raddr;
  input wire [DESC_W-1:0] desc_rdata;
  output reg [JOB_W-1:0] load_entry;
  input wire [PASID_W-1:0] load_pasid;
  input wire load_priv;
  input wire [CRC_W-1:0] load_ctx;
  output wire [ENTRY_NUM-1:0] issue_sel;
  output wire [ENTRY_NUM-1:0] rdm_taken;
  output wire [ENTRY_NUM-1:0] dec_taken;
  output wire [ENTRY_NUM-1:0] enc_taken;
  output reg [ENTRY_NUM-1:0] entry_pipe;
  output wire [ENTRY_NUM-1:0] fill_clear;
  output reg [DEC_NUM-1:0] rdm_start_valid;
  input wire [DEC_NUM-1:0] rdm_start_ready;
  output wire [DEC_NUM*JOB_W-1:0] rdm_start_job;
  output wire [DEC_NUM-1:0] rdm_start_buf;
  output wire [DEC_NUM*DESC_W-1:0] rdm_start_desc;
  output wire [DEC_NUM*PASID_W-1:0] rdm_start_pasid;
  output wire [DEC_NUM-1:0] rdm_start_priv;
  input wire [DEC_NUM-1:0] rdm_pr_wait;
  output reg [DEC_NUM-1:0] dec_start_valid;
  input wire [DEC_NUM-1:0] dec_start_ready;
  output reg [DEC_NUM*JOB_W-1:0] dec_start_job;
  output reg [DEC_NUM-1:0] dec_start_buf;
  output reg [DEC_NUM*DESC_W-1:0] dec_start_desc;
  output reg [DEC_NUM*PASID_W-1:0] dec_start_pasid;
  output reg [DEC_NUM-1:0] dec_start_priv;
  output reg [DEC_NUM*CRC_W-1:0] dec_start_ctx;
  input wire [DEC_NUM-1:0] dec_buf_free;
  input wire [DEC_NUM-1:0] dec_buf_free_idx;
  input wire [DEC_NUM-1:0] dec_pr_wait;
  output reg [DEC_NUM-1:0] stat_dec_start;
  output reg enc_start_valid;
  input wire enc_start_ready;
  output reg [JOB_W-1:0] enc_start_job;
  output reg [DESC_W-1:0] enc_start_desc;
  output reg [PASID_W-1:0] enc_start_pasid;
  output reg enc_start_priv;
  input wire enc_pr_wait;

  // Rate dematcher start, shared by the pipelines
  reg rdm_loading;
  reg [DEC_NUM-1:0] rdm_load_pipe;
  reg [JOB_W-1:0] rdm_job;
  reg rdm_buf;
  reg [DESC_W-1:0] rdm_desc;
  reg [PASID_W-1:0] rdm_pasid;
  reg rdm_priv;

  // Descriptor loads of the other starts
  reg [DEC_NUM-1:0] dec_loading;
  reg enc_loading;

  // Input buffers, two per pipeline, and the buffer of each entry
  reg [ENTRY_NUM-1:0] entry_buf;
  reg [BUF_NUM-1:0] buf_busy;
  reg [JOB_W-1:0] buf_owner[0:BUF_NUM-1];
  reg [BUF_NUM-1:0] buf_clear;

  // Live block_on_fault decode jobs, and the pipelines that hold one
  reg [ENTRY_NUM-1:0] bof_live;
  reg [ENTRY_NUM-1:0] bof_live_next;
  reg [DEC_NUM-1:0] pipe_bof;
  reg [DEC_NUM-1:0] pipe_bof_next;

  // Earlier fills of the same pipeline that each entry must let decode first
  reg [ENTRY_NUM-1:0] fill_wait[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] fill_ahead;

  wire rdm_go;
  wire rdm_issue;
  wire [DEC_NUM-1:0] pipe_free;
  wire [DEC_NUM-1:0] pipe_eligible;
  wire [DEC_NUM-1:0] pipe_open;
  wire [DEC_NUM-1:0] pipe_pref;
  wire [DEC_NUM-1:0] pipe_near;
  wire [DEC_NUM-1:0] pipe_take;
  wire work_stale;
  wire [DEC_NUM-1:0] rdm_pipe_sel;
  wire rdm_pipe_index;
  wire [DEC_NUM-1:0] rdm_pick_buf;
  wire [DEC_NUM-1:0] rdm_take;
  wire [JOB_W-1:0] rdm_cand_entry;
  wire [DEC_NUM-1:0] dec_go;
  wire [DEC_NUM-1:0] dec_issue;
  wire [DEC_NUM-1:0] dec_busy;
  wire [DEC_NUM-1:0] dec_take;
  wire [DEC_NUM*JOB_W-1:0] dec_cand_entry;
  wire enc_go;
  wire enc_issue;
  wire enc_take;
  wire [JOB_W-1:0] enc_cand_entry;
  reg [JOB_W-1:0] dec_raddr;
  reg [ENTRY_NUM-1:0] dec_taken_any;
  integer i;
  integer p;
  integer b;

  // Index of a one-hot entry mask
  function [JOB_W-1:0] index_of;
    input [ENTRY_NUM-1:0] sel;
    integer k;
    begin
      index_of = {JOB_W{1'b0}};
      for (k = 0; k < ENTRY_NUM; k = k + 1) begin
        if (sel[k]) index_of = index_of | k[JOB_W-1:0];
      end
    end
  endfunction

  // Give the oldest startable decode job to the open pipeline with the least
  // decode work ahead. Hold it for a pipeline that is not open only while
  // every open one has more than PIPE_LEVEL cycles more work, because the
  // work counts no fill time, and a hold for a busy rate dematcher leaves
  // the other one idle. A pipeline that waits for a page, or holds a
  // block_on_fault job that may still fault, is not eligible, so no job is
  // held behind another job's page. The wait always ends: the jobs in the
  // held-for pipeline's buffers wait for no later job, so they decode and
  // free their buffers, and a pipeline that starts to wait for a page drops
  // out of the choice.
  assign rdm_go = |(rdm_cand & rdm_mask);
  assign rdm_cand_entry = index_of(rdm_cand);

  genvar q;
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_open
      assign pipe_free[q] = rdm_start_ready[q] && !(buf_busy[2*q] && buf_busy[2*q+1]);
      assign pipe_eligible[q] = !rdm_pr_wait[q] && !dec_pr_wait[q] && !pipe_bof[q];
      assign pipe_open[q] = pipe_free[q] && pipe_eligible[q];
      assign rdm_pick_buf[q] = buf_busy[2*q];
    end
  endgenerate

  generate
    if (DEC_NUM > 1) begin : g_work
      reg [COST_W-1:0] buf_work[0:BUF_NUM-1];
      reg [BUF_NUM-1:0] buf_decoding;
      reg [BUF_NUM-1:0] buf_load;
      reg [BUF_NUM-1:0] buf_start;
      reg [COST_W-1:0] work_kept[0:BUF_NUM-1];
      reg [DEC_NUM-1:0] work_loaded;
      reg rdm_desc_new;
      reg second_less;
      reg work_tie;
      reg first_far;
      reg second_far;
      reg [FILL_AGE_W-1:0] fill_age_first;
      reg [FILL_AGE_W-1:0] fill_age_second;
      wire [DEC_NUM-1:0] fill_fresh;
      wire [COST_W-1:0] rdm_cost;
      wire [WORK_W-1:0] work_first;
      wire [WORK_W-1:0] work_second;
      integer w;

      // Charge the buffer of a new fill once its descriptor is in
      assign rdm_cost = lgz_dec_cost(rdm_desc);

      always @(*) begin
        for (w = 0; w < BUF_NUM; w = w + 1) begin
          buf_load[w] = rdm_desc_new && rdm_load_pipe[w>>1] && (rdm_buf == w[0]) && buf_busy[w] &&
                        !buf_clear[w];
          buf_start[w] = dec_take[w>>1] && (dec_start_buf[w>>1] == w[0]);
          work_kept[w] = buf_clear[w] ? {COST_W{1'b0}} : buf_work[w];
        end
      end

      // Count down from the decode start, and drop the rest when the buffer frees
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_decoding <= {BUF_NUM{1'b0}};
          for (w = 0; w < BUF_NUM; w = w + 1) buf_work[w] <= {COST_W{1'b0}};
        end else begin
          for (w = 0; w < BUF_NUM; w = w + 1) begin
            if (buf_clear[w]) begin
              buf_decoding[w] <= 1'b0;
              buf_work[w] <= {COST_W{1'b0}};
            end else begin
              if (buf_start[w]) buf_decoding[w] <= 1'b1;
              if (buf_load[w]) buf_work[w] <= rdm_cost;
              else if (buf_decoding[w] && (buf_work[w] != {COST_W{1'b0}}))
                buf_work[w] <= buf_work[w] - 1'b1;
            end
          end
        end
      end

      // Compare the pipelines a cycle ahead to keep the sums off the issue
      // path, with this cycle's frees applied, because a freed buffer opens
      // its pipeline in the next cycle. A load makes the compare stale for a
      // cycle. A countdown step seen a cycle late is harmless.
      assign work_first  = {1'b0, work_kept[0]} + {1'b0, work_kept[1]};
      assign work_second = {1'b0, work_kept[2]} + {1'b0, work_kept[3]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rdm_desc_new <= 1'b0;
          second_less  <= 1'b0;
          work_tie     <= 1'b0;
          first_far    <= 1'b0;
          second_far   <= 1'b0;
          work_loaded  <= {DEC_NUM{1'b0}};
        end else begin
          rdm_desc_new <= rdm_loading;
          second_less  <= (work_second < work_first);
          work_tie     <= (work_second == work_first);
          first_far    <= ({1'b0, work_first} > {1'b0, work_second} + PIPE_LEVEL);
          second_far   <= ({1'b0, work_second} > {1'b0, work_first} + PIPE_LEVEL);
          work_loaded  <= {|buf_load[3:2], |buf_load[1:0]};
        end
      end

      // Hold the issue after a load only while the loaded pipeline is open.
      // Otherwise the stale compare can only understate that pipeline's work,
      // so every fill it allows to the other one is also a fresh choice.
      assign work_stale   = |(work_loaded & pipe_open);

      // Prefer the eligible pipeline with less work, and both on a tie
      assign pipe_pref[0] = pipe_eligible[0] && !(pipe_eligible[1] && second_less);
      assign pipe_pref[1] = pipe_eligible[1] && !(pipe_eligible[0] && !second_less && !work_tie);

      // Count the cycles of each rate dematcher's busy stretch, up to 256
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_age_first  <= {FILL_AGE_W{1'b0}};
          fill_age_second <= {FILL_AGE_W{1'b0}};
        end else begin
          if (rdm_start_ready[0]) fill_age_first <= {FILL_AGE_W{1'b0}};
          else if (!fill_age_first[FILL_AGE_W-1]) fill_age_first <= fill_age_first + 1'b1;
          if (rdm_start_ready[1]) fill_age_second <= {FILL_AGE_W{1'b0}};
          else if (!fill_age_second[FILL_AGE_W-1]) fill_age_second <= fill_age_second + 1'b1;
        end
      end

      // A job still waits for a lighter pipeline whose rate dematcher has
      // been busy for fewer than 256 cycles, because a short fill ends
      // before the other pipeline's work would, and only a long one leaves
      // the other pipeline idle for long.
      assign fill_fresh = ~rdm_start_ready & ~{fill_age_second[FILL_AGE_W-1], fill_age_first[FILL_AGE_W-1]};

      // Accept a pipeline within PIPE_LEVEL of the other
      assign pipe_near[0] = pipe_eligible[0] && !(pipe_eligible[1] && (first_far || fill_fresh[1]));
      assign pipe_near[1] = pipe_eligible[1] && !(pipe_eligible[0] && (second_far || fill_fresh[0]));
    end else begin : g_one
      assign work_stale = 1'b0;
      assign pipe_pref  = pipe_eligible;
      assign pipe_near  = pipe_eligible;
    end
  endgenerate

  // Take the lowest open preferred pipeline, else the lowest open one near it
  assign pipe_take = (|(pipe_pref & pipe_open)) ? (pipe_pref & pipe_open) : (pipe_near & pipe_open);
  assign rdm_pipe_sel = pipe_take & (~pipe_take + 1'b1);
  assign rdm_pipe_index = (DEC_NUM > 1) && rdm_pipe_sel[DEC_NUM-1];
  assign rdm_issue = rdm_go && (|rdm_pipe_sel) && !rdm_loading && !(|rdm_start_valid) && !work_stale;
  assign rdm_take = rdm_start_valid & rdm_start_ready;

  // Start each pipeline's decodes in the order of its fills
  generate
    for (q = 0; q < DEC_NUM; q = q + 1) begin : g_dec_go
      wire [ENTRY_NUM-1:0] cand = dec_cand[q*ENTRY_NUM+:ENTRY_NUM];
      assign dec_go[q] = |(cand & dec_mask[q*ENTRY_NUM+:ENTRY_NUM]);
      assign dec_cand_entry[q*JOB_W+:JOB_W] = index_of(cand);
      assign dec_busy[q] = dec_start_valid[q] || dec_loading[q];
      if (q == 0) begin : g_first
        assign dec_issue[q] = dec_go[q] && !dec_busy[q] && !rdm_issue;
      end else begin : g_next
        assign dec_issue[q] = dec_go[q] && !dec_busy[q] && !rdm_issue && !(|dec_issue[q-1:0]);
      end
    end
  endgenerate
  assign dec_take = dec_start_valid & dec_start_ready;

  // Start no encode job while the encoder waits for a page
  assign enc_go = |(enc_cand & enc_mask);
  assign enc_cand_entry = index_of(enc_cand);
  assign enc_issue = enc_go && !enc_start_valid && !enc_loading && !rdm_issue && !(|dec_issue) &&
                     !enc_pr_wait;
  assign enc_take = enc_start_valid && enc_start_ready;

  // Read the descriptor of the one start issued this cycle
  always @(*) begin
    dec_raddr = {JOB_W{1'b0}};
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (dec_issue[p]) dec_raddr = dec_cand_entry[p*JOB_W+:JOB_W];
    end
  end
  assign desc_re = rdm_issue || (|dec_issue) || enc_issue;
  assign desc_raddr = rdm_issue ? rdm_cand_entry : ((|dec_issue) ? dec_raddr : enc_cand_entry);
  assign issue_sel = desc_re ? (ONE_HOT << desc_raddr) : {ENTRY_NUM{1'b0}};

  // Name the entries whose start was taken
  always @(*) begin
    dec_taken_any = {ENTRY_NUM{1'b0}};
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (dec_take[p]) dec_taken_any = dec_taken_any | (ONE_HOT << dec_start_job[p*JOB_W+:JOB_W]);
    end
  end
  assign rdm_taken = (|rdm_take) ? (ONE_HOT << rdm_job) : {ENTRY_NUM{1'b0}};
  assign dec_taken = dec_taken_any;
  assign enc_taken = enc_take ? (ONE_HOT << enc_start_job) : {ENTRY_NUM{1'b0}};

  // Load the start ports
  assign rdm_start_job = {DEC_NUM{rdm_job}};
  assign rdm_start_buf = {DEC_NUM{rdm_buf}};
  assign rdm_start_desc = {DEC_NUM{rdm_desc}};
  assign rdm_start_pasid = {DEC_NUM{rdm_pasid}};
  assign rdm_start_priv = {DEC_NUM{rdm_priv}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdm_start_valid <= {DEC_NUM{1'b0}};
      rdm_loading <= 1'b0;
      rdm_load_pipe <= {DEC_NUM{1'b0}};
      rdm_job <= {JOB_W{1'b0}};
      rdm_buf <= 1'b0;
      dec_start_valid <= {DEC_NUM{1'b0}};
      dec_start_job <= {(DEC_NUM * JOB_W) {1'b0}};
      dec_start_buf <= {DEC_NUM{1'b0}};
      dec_loading <= {DEC_NUM{1'b0}};
      enc_start_valid <= 1'b0;
      enc_start_job <= {JOB_W{1'b0}};
      enc_loading <= 1'b0;
      load_entry <= {JOB_W{1'b0}};
      stat_dec_start <= {DEC_NUM{1'b0}};
    end else begin
      if (desc_re) load_entry <= desc_raddr;
      rdm_loading <= rdm_issue;
      if (rdm_issue) begin
        rdm_load_pipe <= rdm_pipe_sel;
        rdm_job <= rdm_cand_entry;
        rdm_buf <= |(rdm_pick_buf & rdm_pipe_sel);
      end
      rdm_start_valid <= (rdm_start_valid & ~rdm_take) | (rdm_loading ? rdm_load_pipe :
                                                          {DEC_NUM{1'b0}});
      dec_loading <= dec_issue;
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (dec_issue[p]) begin
          dec_start_job[p*JOB_W+:JOB_W] <= dec_cand_entry[p*JOB_W+:JOB_W];
          dec_start_buf[p] <= entry_buf[dec_cand_entry[p*JOB_W+:JOB_W]];
        end
        if (dec_loading[p]) dec_start_valid[p] <= 1'b1;
        else if (dec_take[p]) dec_start_valid[p] <= 1'b0;
      end
      enc_loading <= enc_issue;
      if (enc_issue) enc_start_job <= enc_cand_entry;
      if (enc_loading) enc_start_valid <= 1'b1;
      else if (enc_take) enc_start_valid <= 1'b0;
      stat_dec_start <= dec_take;
    end
  end

  always @(posedge clk) begin
    if (rdm_loading) begin
      rdm_desc  <= desc_rdata;
      rdm_pasid <= load_pasid;
      rdm_priv  <= load_priv;
    end
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (dec_loading[p]) begin
        dec_start_desc[p*DESC_W+:DESC_W] <= desc_rdata;
        dec_start_pasid[p*PASID_W+:PASID_W] <= load_pasid;
        dec_start_priv[p] <= load_priv;
        dec_start_ctx[p*CRC_W+:CRC_W] <= load_ctx;
      end
    end
    if (enc_loading) begin
      enc_start_desc  <= desc_rdata;
      enc_start_pasid <= load_pasid;
      enc_start_priv  <= load_priv;
    end
  end

  // Free buffers that the core has read or whose job will not reach it
  always @(*) begin
    for (b = 0; b < BUF_NUM; b = b + 1) begin
      buf_clear[b] = dec_buf_free[b>>1] && (dec_buf_free_idx[b>>1] == b[0]);
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (release_buf[i] && (entry_pipe[i] == b[1]) && (entry_buf[i] == b[0]) &&
            (buf_owner[b] == i[JOB_W-1:0]))
          buf_clear[b] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_busy <= {BUF_NUM{1'b0}};
      for (b = 0; b < BUF_NUM; b = b + 1) buf_owner[b] <= {JOB_W{1'b0}};
    end else begin
      buf_busy <= buf_busy & ~buf_clear;
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (rdm_issue && rdm_pipe_sel[p]) begin
          buf_busy[2*p+rdm_pick_buf[p]]  <= 1'b1;
          buf_owner[2*p+rdm_pick_buf[p]] <= rdm_cand_entry;
        end
      end
    end
  end

  // Mark a block_on_fault job from its fill start until its buffer is
  // released, which is when its decode output has ended or the job ended
  // otherwise. A HARQ write tail keeps the job in its fill until the tail
  // ends, so the mark covers the tail too.
  always @(*) begin
    bof_live_next = (rdm_taken & {ENTRY_NUM{rdm_desc[DESC_BLOCK_ON_FAULT]}}) |
                    (bof_live & ~release_buf);
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      pipe_bof_next[p] = 1'b0;
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (bof_live_next[i] && (entry_pipe[i] == p[0])) pipe_bof_next[p] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bof_live <= {ENTRY_NUM{1'b0}};
      pipe_bof <= {DEC_NUM{1'b0}};
    end else begin
      bof_live <= bof_live_next;
      pipe_bof <= pipe_bof_next;
    end
  end

  // Find the fill still ahead on the pipeline that an issue goes to: the
  // owner of the other buffer, while its fill or decode start is pending
  always @(*) begin
    fill_ahead = {ENTRY_NUM{1'b0}};
    for (p = 0; p < DEC_NUM; p = p + 1) begin
      if (rdm_pipe_sel[p] && buf_busy[2*p+1-rdm_pick_buf[p]])
        fill_ahead = ONE_HOT << buf_owner[2*p+1-rdm_pick_buf[p]];
    end
    fill_ahead = fill_ahead & fill_pending;
  end

  // Place each decode job on its pipeline and buffer. Jobs can now be
  // assigned out of dispatch order, so the fill order of a pipeline is kept
  // per entry and not taken from the age matrix.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_pipe <= {ENTRY_NUM{1'b0}};
      entry_buf  <= {ENTRY_NUM{1'b0}};
      for (i = 0; i < ENTRY_NUM; i = i + 1) fill_wait[i] <= {ENTRY_NUM{1'b0}};
    end else begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (rdm_issue && (rdm_cand_entry == i[JOB_W-1:0])) begin
          entry_pipe[i] <= rdm_pipe_index;
          entry_buf[i]  <= |(rdm_pick_buf & rdm_pipe_sel);
          fill_wait[i]  <= fill_ahead;
        end else begin
          fill_wait[i] <= fill_wait[i] & fill_pending;
        end
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRY_NUM; e = e + 1) begin : g_fill
      assign fill_clear[e] = !(|(fill_wait[e] & fill_pending));
    end
  endgenerate

endmodule

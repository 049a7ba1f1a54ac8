// Stage trace of the decoder pipelines

// With +PIPE_TRACE, print one line per decode job when its output ends: the cycles at which
// each stage of its pipeline started and ended, and the pipeline's job count. Stream beats
// belong to the job that the rate dematcher or the output streamer holds at that cycle.
bit pipe_trace;
initial pipe_trace = $test$plusargs("PIPE_TRACE");

typedef struct {
  longint fill_start;
  longint llr_cmd;
  longint llr_first;
  longint llr_last;
  longint harq_cmd;
  longint harq_first;
  longint harq_last;
  longint fold_start;
  longint fold_end;
  longint write_cmd;
  longint write_last;
  longint handover;
  longint fill_end;
  longint dec_start;
  longint core_load;
  longint drain;
  longint out_cmd;
  longint out_last;
  longint out_end;
} stage_times_t;

`ifndef LGZ_GATE

function automatic void show_stage_times(int pipe, int count, int entry, stage_times_t t);
  $write("[%0d] pipe_trace: pipeline %0d job %0d entry %0d fill %0d llr_cmd %0d llr %0d..%0d", cycle,
         pipe, count, entry, t.fill_start, t.llr_cmd, t.llr_first, t.llr_last);
  $write(" harq_cmd %0d harq %0d..%0d fold %0d..%0d hwr_cmd %0d hwr_last %0d handover %0d",
         t.harq_cmd, t.harq_first, t.harq_last, t.fold_start, t.fold_end, t.write_cmd,
         t.write_last, t.handover);
  $display(" fill_end %0d dec_start %0d load %0d drain %0d out_cmd %0d out_last %0d out_end %0d",
           t.fill_end, t.dec_start, t.core_load, t.drain, t.out_cmd, t.out_last, t.out_end);
endfunction


localparam int TRACE_JOB_W = 4;
localparam int TRACE_PASID_W = 20;
localparam int TRACE_ADDR_W = 64;

// States of the rate dematcher that the trace follows
localparam logic [2:0] TRACE_RDM_IDLE = 3'd1;
localparam logic [2:0] TRACE_RDM_FOLD = 3'd4;
localparam logic [2:0] TRACE_RDM_WAIT = 3'd5;

for (genvar p = 0; p < DEC_NUM; p++) begin : g_trace
  stage_times_t times[16];
  int unsigned jobs_done;
  logic [TRACE_JOB_W-1:0] core_job;
  logic [TRACE_JOB_W-1:0] rdm_job;
  logic [TRACE_JOB_W-1:0] out_job;
  logic [TRACE_JOB_W-1:0] drained_jobs[$];
  logic [2:0] rdm_state_q;
  bit llr_seen;
  bit harq_seen;
  wire [TRACE_JOB_W-1:0] start_job = dut.job_rdm_start_job[p*TRACE_JOB_W+:TRACE_JOB_W];
  wire [TRACE_JOB_W-1:0] dec_job = dut.job_dec_start_job[p*TRACE_JOB_W+:TRACE_JOB_W];
  wire [TRACE_JOB_W-1:0] done_job = dut.dec_done_job[p*TRACE_JOB_W+:TRACE_JOB_W];
  wire [TRACE_JOB_W-1:0] fill_done_job = dut.rdm_done_job[p*TRACE_JOB_W+:TRACE_JOB_W];
  wire [2:0] rdm_state = dut.g_pipe[p].u_rdm.state;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_done <= 0;
      llr_seen  <= 0;
      harq_seen <= 0;
      drained_jobs.delete();
    end else begin
      // Note the owner of each fill
      if (dut.job_rdm_start_valid[p] && dut.rdm_start_ready[p]) begin
        times[start_job] = '{default: 0};
        times[start_job].fill_start = cycle;
        rdm_job <= start_job;
        llr_seen <= 0;
        harq_seen <= 0;
      end
      if (dut.rdm_in_cmd_valid[p] && dut.rdm_in_cmd_ready[p]) begin
        int unsigned id;
        id = job_of_input(dut.rdm_in_cmd_pasid[p*TRACE_PASID_W+:TRACE_PASID_W],
                            dut.rdm_in_cmd_addr[p*TRACE_ADDR_W+:TRACE_ADDR_W]);
        if (id != 0 && !fill_pipe.exists(id)) fill_pipe[id] = p;
      end
      if (pipe_trace) begin
        // Follow the fill streams
        if (dut.rdm_in_cmd_valid[p] && dut.rdm_in_cmd_ready[p]) times[rdm_job].llr_cmd = cycle;
        if (dut.rdm_in_rd_valid[p] && dut.rdm_in_rd_ready[p]) begin
          if (!llr_seen) times[rdm_job].llr_first = cycle;
          llr_seen <= 1;
          if (dut.rdm_in_rd_last[p]) times[rdm_job].llr_last = cycle;
        end
        if (dut.rdm_hrd_cmd_valid[p] && dut.rdm_hrd_cmd_ready[p]) times[rdm_job].harq_cmd = cycle;
        if (dut.rdm_hrd_rd_valid[p] && dut.rdm_hrd_rd_ready[p]) begin
          if (!harq_seen) times[rdm_job].harq_first = cycle;
          harq_seen <= 1;
          if (dut.rdm_hrd_rd_last[p]) times[rdm_job].harq_last = cycle;
        end
        if (rdm_state == TRACE_RDM_FOLD && rdm_state_q != TRACE_RDM_FOLD)
          times[rdm_job].fold_start = cycle;
        if (rdm_state == TRACE_RDM_WAIT && rdm_state_q == TRACE_RDM_FOLD)
          times[rdm_job].fold_end = cycle;
        if (rdm_state == TRACE_RDM_IDLE && rdm_state_q == TRACE_RDM_WAIT)
          times[rdm_job].handover = cycle;
        if (dut.rdm_hwr_cmd_valid[p] && dut.rdm_hwr_cmd_ready[p]) times[rdm_job].write_cmd = cycle;
        if (dut.rdm_hwr_wr_valid[p] && dut.rdm_hwr_wr_ready[p]) times[rdm_job].write_last = cycle;
        if (dut.rdm_done_valid[p]) times[fill_done_job].fill_end = cycle;

        // Follow the core and the output stream
        if (dut.job_dec_start_valid[p] && dut.dec_start_ready[p]) times[dec_job].dec_start = cycle;
        if (dut.g_pipe[p].u_dec.u_itc.job_load) begin
          core_job <= dut.g_pipe[p].u_dec.u_itc.pend_job;
          times[dut.g_pipe[p].u_dec.u_itc.pend_job].core_load = cycle;
        end
        // Stream outputs in the order the core drains
        if (dut.g_pipe[p].u_dec.u_itc.drained) begin
          times[core_job].drain = cycle;
          drained_jobs.push_back(core_job);
        end
        if (dut.g_pipe[p].u_dec.u_itc.stream_start && drained_jobs.size() != 0) begin
          out_job <= drained_jobs[0];
          drained_jobs.delete(0);
        end
        if (dut.dec_owr_cmd_valid[p] && dut.dec_owr_cmd_ready[p]) times[out_job].out_cmd = cycle;
        if (dut.dec_owr_wr_valid[p] && dut.dec_owr_wr_ready[p]) times[out_job].out_last = cycle;
        if (dut.dec_done_valid[p]) begin
          times[done_job].out_end = cycle;
          show_stage_times(p, jobs_done, done_job, times[done_job]);
          jobs_done <= jobs_done + 1;
        end
      end
      rdm_state_q <= rdm_state;
    end
  end
end
`endif

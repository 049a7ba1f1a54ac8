// Sequencer and job interface checker

module lgz_itc_chk (
    clk,
    rst_n,
    rd_valid,
    rd_first_pair,
    rd_last_pair,
    wr_valid,
    wr_last,
    siso_out_valid,
    job_load,
    dec_active,
    owr_cmd_valid,
    owr_cmd_ready,
    owr_cmd_addr,
    owr_cmd_len,
    owr_wr_valid,
    owr_wr_ready,
    owr_wr_data,
    owr_done_valid,
    dec_done_valid,
    dec_done_job,
    dec_done_status,
    dec_done_crc,
    dec_done_shift,
    dec_start_valid,
    dec_start_ready,
    dec_start_job,
    dec_buf_free,
    init_busy
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  // Failed checks, read by the testbench at the end
  int failures = 0;

  input wire clk;
  input wire rst_n;
  input wire rd_valid;
  input wire rd_first_pair;
  input wire rd_last_pair;
  input wire wr_valid;
  input wire wr_last;
  input wire siso_out_valid;
  input wire job_load;
  input wire dec_active;
  input wire owr_cmd_valid;
  input wire owr_cmd_ready;
  input wire [ADDR_W-1:0] owr_cmd_addr;
  input wire [LEN_W-1:0] owr_cmd_len;
  input wire owr_wr_valid;
  input wire owr_wr_ready;
  input wire [BEAT_W-1:0] owr_wr_data;
  input wire owr_done_valid;
  input wire dec_done_valid;
  input wire [JOB_W-1:0] dec_done_job;
  input wire [DMA_STATUS_W-1:0] dec_done_status;
  input wire [CRC_W-1:0] dec_done_crc;
  input wire [CRC_W-1:0] dec_done_shift;
  input wire dec_start_valid;
  input wire dec_start_ready;
  input wire [JOB_W-1:0] dec_start_job;
  input wire dec_buf_free;
  input wire init_busy;

  // Skip the first edge, which an asynchronous reset from a random start
  // state may not have reached yet
  logic armed;
  lgz_first_edge u_first_edge (
      .clk  (clk),
      .armed(armed)
  );

  // Jobs taken by the core and not yet reported, one bit per job index
  reg [JOB_NUM-1:0] held;
  wire start_taken = dec_start_valid && dec_start_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= {JOB_NUM{1'b0}};
    end else begin
      held <= (held & ~(dec_done_valid ? ({{(JOB_NUM - 1) {1'b0}}, 1'b1} << dec_done_job) :
          {JOB_NUM{1'b0}})) | (start_taken ? ({{(JOB_NUM - 1) {1'b0}}, 1'b1} << dec_start_job) :
          {JOB_NUM{1'b0}});
    end
  end

  // Schedule: acquisition reads lead straight into pair 0
  wire rd_acq = rd_first_pair && !rd_valid;

  acquisition_then_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) rd_acq |=> rd_acq || rd_valid && rd_first_pair)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("acquisition reads not followed by pair 0");
  end

  pairs_after_acquisition :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_first_pair |-> $past(rd_acq))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("pair 0 read without acquisition reads before it");
  end

  // Schedule: no stall inside a half-iteration
  reads_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_last_pair |=> rd_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("read stream broken inside a half-iteration");
  end

  writes_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_last |=> wr_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("write stream broken inside a half-iteration");
  end

  lanes_match_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) siso_out_valid == $past(
      wr_valid, WR_TOKEN_LEAD - WR_LAT
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("lane output and write token out of step");
  end

  reads_only_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> dec_active)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("read outside a job");
  end

  load_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_load |-> !dec_active && !init_busy)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job loaded while another decodes or start values are pending");
  end

  // Stream handshakes hold until taken
  cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    owr_cmd_valid && !owr_cmd_ready |=> owr_cmd_valid && $stable(
      owr_cmd_addr
  ) && $stable(
      owr_cmd_len
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output command dropped or changed before it was taken");
  end

  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    owr_wr_valid && !owr_wr_ready && !owr_done_valid |=> owr_wr_valid && $stable(
      owr_wr_data
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("output beat dropped or changed before it was taken");
  end

  // Job handshakes: each taken job is reported once, under its own index
  start_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken |-> !$isunknown(dec_start_job))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("start taken with an unknown job index");
  end

  start_index_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_taken |-> !held[dec_start_job])
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job %0d started again while the core still holds it", dec_start_job);
  end

  done_for_held_job :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done_valid |-> !$isunknown(
      dec_done_job
  ) && held[dec_done_job])
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("done for job %0d, which the core does not hold", dec_done_job);
  end

  ready_low_in_reset :
  assert property (@(posedge clk) armed && !rst_n |-> !dec_start_ready && !dec_done_valid && !dec_buf_free)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("start ready, done or buffer free high in reset");
  end

  // The fold values are known with every OK done
  done_fold_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_done_valid && dec_done_status == DMA_OK |-> !$isunknown(
      dec_done_crc
  ) && !$isunknown(
      dec_done_shift
  ) && dec_done_shift != 0)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("OK done for job %0d with an unknown payload CRC or shift", dec_done_job);
  end

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done_valid |=> !dec_done_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("done held for two cycles");
  end

  cover_back_to_back :
  cover property (@(posedge clk) dec_start_valid && dec_start_ready && dec_active);

endmodule

bind lgz_dec lgz_itc_chk u_itc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_valid       (rd_valid),
    .rd_first_pair  (rd_first_pair),
    .rd_last_pair   (rd_last_pair),
    .wr_valid       (wr_valid),
    .wr_last        (wr_last),
    .siso_out_valid (siso_out_valid),
    .job_load       (job_load),
    .dec_active     (u_itc.dec_active),
    .owr_cmd_valid  (owr_cmd_valid),
    .owr_cmd_ready  (owr_cmd_ready),
    .owr_cmd_addr   (owr_cmd_addr),
    .owr_cmd_len    (owr_cmd_len),
    .owr_wr_valid   (owr_wr_valid),
    .owr_wr_ready   (owr_wr_ready),
    .owr_wr_data    (owr_wr_data),
    .owr_done_valid (owr_done_valid),
    .dec_done_valid (dec_done_valid),
    .dec_done_job   (dec_done_job),
    .dec_done_status(dec_done_status),
    .dec_done_crc   (dec_done_crc),
    .dec_done_shift (dec_done_shift),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_start_job  (dec_start_job),
    .dec_buf_free   (dec_buf_free),
    .init_busy      (init_busy)
);

// Page request signals of the decoder core
module lgz_dec_pr_chk (
    input logic clk,
    input logic rst_n,
    input logic dec_start_valid,
    input logic dec_start_ready,
    input logic [511:0] dec_start_desc,
    input logic owr_cmd_valid,
    input logic owr_cmd_block,
    input logic owr_pr_wait,
    input logic dec_pr_wait,
    input logic dec_done_valid,
    input logic [1:0] dec_done_status,
    input logic [1:0] dec_done_pr
);
  `include "lgz_desc.vh"

  // Keep the block bits of the jobs between start and done, oldest first. The core streams
  // the output of its oldest unreported job.
  bit blocks[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) blocks.delete();
    else begin
      if (dec_done_valid && blocks.size() != 0) void'(blocks.pop_front());
      if (dec_start_valid && dec_start_ready) blocks.push_back(dec_start_desc[DESC_BLOCK_ON_FAULT]);
    end
  end

  a_owr_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    owr_cmd_valid |-> blocks.size() != 0 && owr_cmd_block == blocks[0])
  else begin
    lgz_check_pkg::fail();
    $error("output stream opened with block_on_fault %0d, the job has %0d", owr_cmd_block,
           blocks.size() != 0 ? blocks[0] : 1'b0);
  end

  a_pr_wait :
  assert property (@(posedge clk) disable iff (!rst_n) dec_pr_wait == owr_pr_wait)
  else begin
    lgz_check_pkg::fail();
    $error("dec_pr_wait is %0d, the output stream's wait %0d", dec_pr_wait, owr_pr_wait);
  end

  a_done_pr_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec_done_valid && dec_done_pr != 2'd0 |-> dec_done_status == 2'd1)
  else begin
    lgz_check_pkg::fail();
    $error("done with page request outcome %0d and status %0d", dec_done_pr, dec_done_status);
  end
endmodule

bind lgz_dec lgz_dec_pr_chk u_dec_pr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .dec_start_valid(dec_start_valid),
    .dec_start_ready(dec_start_ready),
    .dec_start_desc (dec_start_desc),
    .owr_cmd_valid  (owr_cmd_valid),
    .owr_cmd_block  (owr_cmd_block),
    .owr_pr_wait    (owr_pr_wait),
    .dec_pr_wait    (dec_pr_wait),
    .dec_done_valid (dec_done_valid),
    .dec_done_status(dec_done_status),
    .dec_done_pr    (dec_done_pr)
);

// Rate dematcher

module lgz_rdm (
    clk,
    rst_n,
    rdm_start_valid,
    rdm_start_ready,
    rdm_start_job,
    rdm_start_buf,
    rdm_start_desc,
    rdm_start_pasid,
    rdm_start_priv,
    rdm_done_valid,
    rdm_done_job,
    rdm_done_status,
    rdm_done_stream,
    rdm_done_bytes,
    rdm_done_addr,
    rdm_done_pr,
    rdm_pr_wait,
    rdm_cancel,
    rdm_cancel_job,
    init_done,
    inw_valid,
    inw_buf,
    inw_sel,
    inw_row,
    inw_data,
    tail_valid,
    tail_buf,
    tail_data,
    rin_cmd_valid,
    rin_cmd_ready,
    rin_cmd_pasid,
    rin_cmd_priv,
    rin_cmd_addr,
    rin_cmd_len,
    rin_cmd_block,
    rin_rd_valid,
    rin_rd_ready,
    rin_rd_data,
    rin_rd_last,
    rin_done_valid,
    rin_done_status,
    rin_done_bytes,
    rin_done_addr,
    rin_done_pr,
    rin_pr_wait,
    rin_cancel,
    hrd_cmd_valid,
    hrd_cmd_ready,
    hrd_cmd_pasid,
    hrd_cmd_priv,
    hrd_cmd_addr,
    hrd_cmd_len,
    hrd_cmd_block,
    hrd_rd_valid,
    hrd_rd_ready,
    hrd_rd_data,
    hrd_rd_last,
    hrd_done_valid,
    hrd_done_status,
    hrd_done_bytes,
    hrd_done_addr,
    hrd_done_pr,
    hrd_pr_wait,
    hrd_cancel,
    hwr_cmd_valid,
    hwr_cmd_ready,
    hwr_cmd_pasid,
    hwr_cmd_priv,
    hwr_cmd_addr,
    hwr_cmd_len,
    hwr_cmd_block,
    hwr_wr_valid,
    hwr_wr_ready,
    hwr_wr_data,
    hwr_done_valid,
    hwr_done_status,
    hwr_done_bytes,
    hwr_done_addr,
    hwr_done_pr,
    hwr_pr_wait,
    hwr_cancel
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire rdm_start_valid;
  output wire rdm_start_ready;
  input wire [JOB_W-1:0] rdm_start_job;
  input wire rdm_start_buf;
  input wire [DESC_W-1:0] rdm_start_desc;
  input wire [PASID_W-1:0] rdm_start_pasid;
  input wire rdm_start_priv;
  output reg rdm_done_valid;
  output reg [JOB_W-1:0] rdm_done_job;
  output reg [DMA_STATUS_W-1:0] rdm_done_status;
  output reg [7:0] rdm_done_stream;
  output reg [LEN_W-1:0] rdm_done_bytes;
  output reg [ADDR_W-1:0] rdm_done_addr;
  output reg [PR_OUT_W-1:0] rdm_done_pr;
  output wire rdm_pr_wait;
  input wire rdm_cancel;
  input wire [JOB_W-1:0] rdm_cancel_job;
  output reg init_done;
  output wire inw_valid;
  output wire inw_buf;
  output wire [1:0] inw_sel;
  output wire [ROW_W-1:0] inw_row;
  output wire [255:0] inw_data;
  output wire tail_valid;
  output wire tail_buf;
  output wire [95:0] tail_data;
  output wire rin_cmd_valid;
  input wire rin_cmd_ready;
  output wire [PASID_W-1:0] rin_cmd_pasid;
  output wire rin_cmd_priv;
  output wire [ADDR_W-1:0] rin_cmd_addr;
  output wire [LEN_W-1:0] rin_cmd_len;
  output wire rin_cmd_block;
  input wire rin_rd_valid;
  output wire rin_rd_ready;
  input wire [BEAT_W-1:0] rin_rd_data;
  // The stream length is known, so the last-beat flags are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rin_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rin_done_valid;
  input wire [DMA_STATUS_W-1:0] rin_done_status;
  input wire [LEN_W-1:0] rin_done_bytes;
  input wire [ADDR_W-1:0] rin_done_addr;
  input wire [PR_OUT_W-1:0] rin_done_pr;
  input wire rin_pr_wait;
  output wire rin_cancel;
  output wire hrd_cmd_valid;
  input wire hrd_cmd_ready;
  output wire [PASID_W-1:0] hrd_cmd_pasid;
  output wire hrd_cmd_priv;
  output wire [ADDR_W-1:0] hrd_cmd_addr;
  output wire [LEN_W-1:0] hrd_cmd_len;
  output wire hrd_cmd_block;
  input wire hrd_rd_valid;
  output wire hrd_rd_ready;
  input wire [BEAT_W-1:0] hrd_rd_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire hrd_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire hrd_done_valid;
  input wire [DMA_STATUS_W-1:0] hrd_done_status;
  input wire [LEN_W-1:0] hrd_done_bytes;
  input wire [ADDR_W-1:0] hrd_done_addr;
  input wire [PR_OUT_W-1:0] hrd_done_pr;
  input wire hrd_pr_wait;
  output wire hrd_cancel;
  output wire hwr_cmd_valid;
  input wire hwr_cmd_ready;
  output wire [PASID_W-1:0] hwr_cmd_pasid;
  output wire hwr_cmd_priv;
  output wire [ADDR_W-1:0] hwr_cmd_addr;
  output wire [LEN_W-1:0] hwr_cmd_len;
  output wire hwr_cmd_block;
  output wire hwr_wr_valid;
  input wire hwr_wr_ready;
  output wire [BEAT_W-1:0] hwr_wr_data;
  input wire hwr_done_valid;
  input wire [DMA_STATUS_W-1:0] hwr_done_status;
  input wire [LEN_W-1:0] hwr_done_bytes;
  input wire [ADDR_W-1:0] hwr_done_addr;
  input wire [PR_OUT_W-1:0] hwr_done_pr;
  input wire hwr_pr_wait;
  output wire hwr_cancel;

  localparam [RDM_ADDR_W-1:0] SWEEP_LAST = RDM_DEPTH - 1;
  localparam RIN_FIFO_DEPTH = 4;
  localparam RIN_FIFO_AW = 2;

  reg [2:0] state;
  reg [RDM_ADDR_W-1:0] sweep_addr;

  // Job fields
  reg [JOB_W-1:0] job_id;
  reg job_buf;
  reg [PASID_W-1:0] job_pasid;
  reg job_priv;
  reg [K_W-1:0] job_k;
  reg [F_W-1:0] job_f;
  reg [E_W-1:0] job_e;
  reg [RDM_POS_W-1:0] job_k0;
  reg [RDM_POS_W-1:0] job_ncb;
  reg job_harq_in;
  reg job_harq_out;
  reg job_block;
  reg [ADDR_W-1:0] job_in_addr;
  reg [ADDR_W-1:0] job_harq_addr;

  // Derived code sizes
  reg [RDM_ADDR_W-1:0] rows;
  reg [RDM_POS_W-1:0] kpi;
  reg [4:0] nd;
  reg [6:0] ndf;
  reg [2:0] lanes_log2;
  reg [SUB_W-1:0] sub_len;
  reg [LEN_W-1:0] harq_len;
  wire [K_W:0] rows_sum;

  // Streams
  reg rin_req;
  reg rin_open;
  reg rin_ok;
  reg hrd_req;
  reg hrd_open;
  reg hrd_ok;
  reg hwr_due;
  reg hwr_req;
  reg hwr_open;
  reg hwr_ok;
  reg fail_seen;
  reg hrd_held;
  reg [DMA_STATUS_W-1:0] held_status;
  reg [LEN_W-1:0] held_bytes;
  reg [ADDR_W-1:0] held_addr;
  reg [PR_OUT_W-1:0] held_pr;
  reg write_tail;
  reg [JOB_W-1:0] tail_job;
  reg tail_cancelled;
  reg [DMA_STATUS_W-1:0] fail_status;
  reg [7:0] fail_stream;
  reg [LEN_W-1:0] fail_bytes;
  reg [ADDR_W-1:0] fail_addr;
  reg [PR_OUT_W-1:0] fail_pr;
  wire rin_fail;
  wire hrd_fail;
  wire hwr_fail;
  wire hrd_early_fail;
  wire held_fire;
  wire hwr_tail_fail;
  wire tail_cancel_hit;
  wire handover;
  wire cancel_hit;
  wire job_active;
  wire fail_now;
  wire streams_idle;
  wire reads_ok;

  // Sub-module links
  wire walk_start;
  wire walk_clear;
  wire walk_finished;
  wire grp_valid;
  wire grp_ready;
  wire grp_region;
  wire [4:0] grp_col;
  wire [RDM_OFF_W-1:0] grp_off;
  wire [RDM_SLOTS-1:0] grp_mask;
  wire [RDM_SLOTS*5-1:0] grp_index;
  wire [RDM_LEN_W-1:0] grp_count;
  wire beat_valid;
  wire beat_ready;
  wire [BEAT_W-1:0] beat_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RIN_FIFO_AW:0] rin_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire put_valid;
  wire put_region;
  wire [4:0] put_col;
  wire [RDM_OFF_W-1:0] put_off;
  wire [RDM_SLOTS-1:0] put_mask;
  wire [RDM_SLOTS*LLR_W-1:0] put_data;
  wire front_busy;
  wire fold_start;
  wire fold_finished;
  wire rd_valid;
  wire [1:0] rd_stream;
  wire [K_W-1:0] rd_pos;
  wire [RDM_LEN_W-1:0] rd_len;
  wire seg_valid;
  wire [RDM_SLOTS*LLR_W-1:0] seg_data;
  wire hin_valid;
  wire [RDM_CHUNK_BYTES*8-1:0] hin_data;
  wire hin_take;
  wire [3:0] hin_words;
  wire hin_flush;
  wire hout_valid;
  wire [RDM_SIZE_W:0] hout_size;
  wire [RDM_CHUNK_BYTES*8-1:0] hout_data;
  wire hout_room;
  wire hout_flush;
  wire harq_drain;
  wire hwr_beat_valid;
  wire front_done;
  wire rin_fifo_ready;
  wire hrd_fifo_ready;

  assign rdm_start_ready = (state == RDM_ST_IDLE);
  assign job_active = (state == RDM_ST_SETUP) || (state == RDM_ST_FRONT) ||
                      (state == RDM_ST_FOLD) || (state == RDM_ST_WAIT);

  // Watch for a failed stream or a cancel
  assign rin_fail = rin_done_valid && (rin_done_status != DMA_OK);
  assign hrd_fail = hrd_done_valid && (hrd_done_status != DMA_OK);
  assign hwr_fail = hwr_done_valid && (hwr_done_status != DMA_OK) && !write_tail;
  assign hwr_tail_fail = hwr_done_valid && (hwr_done_status != DMA_OK) && write_tail;
  assign cancel_hit = rdm_cancel && (rdm_cancel_job == job_id);
  assign tail_cancel_hit = write_tail && rdm_cancel && (rdm_cancel_job == tail_job);
  // The HARQ read runs beside the input stream, but a failure of it counts only once the input
  // has ended well, so that an input failure is still the one reported
  assign hrd_early_fail = hrd_fail && !rin_ok;
  assign held_fire = (hrd_held || hrd_early_fail) && rin_done_valid && (rin_done_status == DMA_OK);
  assign fail_now = job_active && (rin_fail || (hrd_fail && rin_ok) || held_fire || hwr_fail ||
                                   cancel_hit);
  assign streams_idle = !rin_req && !rin_open && !hrd_req && !hrd_open && !hwr_req && !hwr_open;
  assign reads_ok = rin_ok && (!job_harq_in || hrd_ok);

  // Size the circular buffer
  assign rows_sum = {1'b0, rdm_start_desc[DESC_K_LSB+:K_W]} + 14'd35;

  assign walk_start = (state == RDM_ST_SETUP);
  assign walk_clear = (state == RDM_ST_ABORT) || (state == RDM_ST_SWEEP);
  assign front_done = walk_finished && !put_valid && !front_busy && rin_ok && !rin_open;
  assign fold_start = (state == RDM_ST_FRONT) && front_done;
  assign harq_drain = (state == RDM_ST_ABORT) || (state == RDM_ST_SWEEP) || (state == RDM_ST_IDLE);

  // Leave the HARQ write responses to the write tail once every beat is handed over, so that
  // the next job can read its input meanwhile
  assign handover = (state == RDM_ST_WAIT) && job_harq_out && !write_tail && hwr_open &&
                    !hwr_done_valid && !hwr_req && !hwr_beat_valid &&
                    (!job_harq_in || hrd_ok) && !hrd_req && !hrd_open && !rin_req && !rin_open &&
                    !fail_now;

  // Sequence the job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RDM_ST_SWEEP;
      sweep_addr <= {RDM_ADDR_W{1'b0}};
      init_done <= 1'b0;
      job_id <= {JOB_W{1'b0}};
      job_buf <= 1'b0;
      job_pasid <= {PASID_W{1'b0}};
      job_priv <= 1'b0;
      job_k <= {K_W{1'b0}};
      job_f <= {F_W{1'b0}};
      job_e <= {E_W{1'b0}};
      job_k0 <= {RDM_POS_W{1'b0}};
      job_ncb <= {RDM_POS_W{1'b0}};
      job_harq_in <= 1'b0;
      job_harq_out <= 1'b0;
      job_block <= 1'b0;
      job_in_addr <= {ADDR_W{1'b0}};
      job_harq_addr <= {ADDR_W{1'b0}};
      rows <= {RDM_ADDR_W{1'b0}};
      kpi <= {RDM_POS_W{1'b0}};
      nd <= 5'd0;
      ndf <= 7'd0;
      lanes_log2 <= 3'd2;
      sub_len <= {SUB_W{1'b0}};
      harq_len <= {LEN_W{1'b0}};
      rdm_done_valid <= 1'b0;
      rdm_done_job <= {JOB_W{1'b0}};
      rdm_done_status <= DMA_OK;
      rdm_done_stream <= 8'd0;
      rdm_done_bytes <= {LEN_W{1'b0}};
      rdm_done_addr <= {ADDR_W{1'b0}};
      rdm_done_pr <= PR_OUT_NONE;
    end else begin
      rdm_done_valid <= 1'b0;
      case (state)
        RDM_ST_SWEEP: begin
          sweep_addr <= sweep_addr + 1'b1;
          if (sweep_addr == SWEEP_LAST) begin
            sweep_addr <= {RDM_ADDR_W{1'b0}};
            init_done <= 1'b1;
            state <= RDM_ST_IDLE;
          end
        end
        RDM_ST_IDLE: begin
          if (rdm_start_valid) begin
            job_id <= rdm_start_job;
            job_buf <= rdm_start_buf;
            job_pasid <= rdm_start_pasid;
            job_priv <= rdm_start_priv;
            job_k <= rdm_start_desc[DESC_K_LSB+:K_W];
            job_f <= rdm_start_desc[DESC_F_LSB+:F_W];
            job_e <= rdm_start_desc[DESC_E_LSB+:E_W];
            job_k0 <= rdm_start_desc[DESC_K0_LSB+:RDM_POS_W];
            job_ncb <= rdm_start_desc[DESC_NCB_LSB+:RDM_POS_W];
            job_harq_in <= rdm_start_desc[DESC_HARQ_IN];
            job_harq_out <= rdm_start_desc[DESC_HARQ_OUT];
            job_block <= rdm_start_desc[DESC_BLOCK_ON_FAULT];
            job_in_addr <= rdm_start_desc[DESC_IN_ADDR_LSB+:ADDR_W];
            job_harq_addr <= rdm_start_desc[DESC_HARQ_ADDR_LSB+:ADDR_W];
            state <= RDM_ST_SETUP;
          end
        end
        RDM_ST_SETUP: begin
          state <= RDM_ST_FRONT;
        end
        RDM_ST_FRONT: begin
          if (fold_start) state <= RDM_ST_FOLD;
        end
        RDM_ST_FOLD: begin
          if (fold_finished) state <= RDM_ST_WAIT;
        end
        RDM_ST_WAIT: begin
          if (handover) begin
            state <= RDM_ST_IDLE;
          end else if ((!job_harq_in || hrd_ok) && (!job_harq_out || hwr_ok) && streams_idle &&
                       !write_tail) begin
            state <= RDM_ST_DONE;
          end
        end
        RDM_ST_DONE: begin
          rdm_done_valid <= 1'b1;
          rdm_done_job <= job_id;
          rdm_done_status <= DMA_OK;
          rdm_done_stream <= 8'd0;
          rdm_done_bytes <= {LEN_W{1'b0}};
          rdm_done_addr <= {ADDR_W{1'b0}};
          rdm_done_pr <= PR_OUT_NONE;
          state <= RDM_ST_IDLE;
        end
        default: begin
          if (streams_idle && !put_valid && !front_busy && !write_tail) begin
            rdm_done_valid <= 1'b1;
            rdm_done_job <= job_id;
            rdm_done_status <= fail_status;
            rdm_done_stream <= fail_stream;
            rdm_done_bytes <= fail_bytes;
            rdm_done_addr <= fail_addr;
            rdm_done_pr <= fail_pr;
            state <= RDM_ST_SWEEP;
          end
        end
      endcase

      // Work out the code sizes while the job sets up
      if (state == RDM_ST_IDLE) begin
        rows <= rows_sum[K_W-1:5];
        kpi  <= {1'b0, rows_sum[K_W:5], 5'd0};
        nd   <= 5'd31 - rows_sum[4:0];
      end
      if (state == RDM_ST_SETUP) begin
        ndf <= {2'd0, nd} + {1'b0, job_f};
        if (job_k[4:0] == 5'd0) begin
          lanes_log2 <= 3'd4;
          sub_len <= job_k[K_W-1:4];
        end else if (job_k[3:0] == 4'd0) begin
          lanes_log2 <= 3'd3;
          sub_len <= job_k[SUB_W+2:3];
        end else begin
          lanes_log2 <= 3'd2;
          sub_len <= job_k[SUB_W+1:2];
        end
        harq_len <= {18'd0, job_k, 1'b0} + {19'd0, job_k} + 32'd12;
      end

      if (fail_now) state <= RDM_ST_ABORT;

      // Report the job in the write tail when its last B response is in
      if (write_tail && hwr_done_valid) begin
        rdm_done_valid <= 1'b1;
        rdm_done_job   <= tail_job;
        if (tail_cancelled || tail_cancel_hit) begin
          rdm_done_status <= DMA_CANCELLED;
          rdm_done_stream <= 8'd0;
          rdm_done_bytes  <= {LEN_W{1'b0}};
          rdm_done_addr   <= {ADDR_W{1'b0}};
          rdm_done_pr     <= PR_OUT_NONE;
        end else begin
          rdm_done_status <= hwr_done_status;
          rdm_done_stream <= hwr_tail_fail ? STREAM_HARQ_WR : 8'd0;
          rdm_done_bytes  <= hwr_tail_fail ? hwr_done_bytes : {LEN_W{1'b0}};
          rdm_done_addr   <= hwr_tail_fail ? hwr_done_addr : {ADDR_W{1'b0}};
          rdm_done_pr     <= hwr_tail_fail ? hwr_done_pr : PR_OUT_NONE;
        end
      end
    end
  end

  // Track the job whose HARQ write responses are still due
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_tail <= 1'b0;
      tail_job <= {JOB_W{1'b0}};
      tail_cancelled <= 1'b0;
    end else if (handover) begin
      write_tail <= 1'b1;
      tail_job <= job_id;
      tail_cancelled <= 1'b0;
    end else if (write_tail) begin
      if (hwr_done_valid) write_tail <= 1'b0;
      if (tail_cancel_hit) tail_cancelled <= 1'b1;
    end
  end

  // Open, watch and cancel the three streams
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rin_req <= 1'b0;
      rin_open <= 1'b0;
      rin_ok <= 1'b0;
      hrd_req <= 1'b0;
      hrd_open <= 1'b0;
      hrd_ok <= 1'b0;
      hwr_due <= 1'b0;
      hwr_req <= 1'b0;
      hwr_open <= 1'b0;
      hwr_ok <= 1'b0;
      fail_seen <= 1'b0;
      hrd_held <= 1'b0;
      held_status <= DMA_OK;
      held_bytes <= {LEN_W{1'b0}};
      held_addr <= {ADDR_W{1'b0}};
      held_pr <= PR_OUT_NONE;
      fail_status <= DMA_OK;
      fail_stream <= 8'd0;
      fail_bytes <= {LEN_W{1'b0}};
      fail_addr <= {ADDR_W{1'b0}};
      fail_pr <= PR_OUT_NONE;
    end else begin
      if (state == RDM_ST_SETUP) begin
        rin_req <= !fail_now;
        hrd_req <= job_harq_in && !fail_now;
        hwr_due <= job_harq_out && !fail_now;
        rin_ok <= 1'b0;
        hrd_ok <= 1'b0;
        hwr_ok <= 1'b0;
        fail_seen <= 1'b0;
        hrd_held <= 1'b0;
      end
      if (rin_cmd_valid && rin_cmd_ready) begin
        rin_req  <= 1'b0;
        rin_open <= 1'b1;
      end
      if (rin_done_valid) begin
        rin_open <= 1'b0;
        if (!fail_now && (state != RDM_ST_ABORT)) rin_ok <= 1'b1;
      end
      if (hrd_cmd_valid && hrd_cmd_ready) begin
        hrd_req  <= 1'b0;
        hrd_open <= 1'b1;
      end
      if (hrd_done_valid) begin
        hrd_open <= 1'b0;
        hrd_ok   <= !hrd_fail;
      end
      if (hrd_early_fail && job_active && !hrd_held) begin
        hrd_held    <= 1'b1;
        held_status <= hrd_done_status;
        held_bytes  <= hrd_done_bytes;
        held_addr   <= hrd_done_addr;
        held_pr     <= hrd_done_pr;
      end
      // Open the HARQ write once both reads have ended well, so that a failed read leaves the
      // stored image as it was
      if (hwr_due && reads_ok && job_active && !fail_now) begin
        hwr_due <= 1'b0;
        hwr_req <= 1'b1;
      end
      if (state == RDM_ST_ABORT) hwr_due <= 1'b0;
      if (hwr_cmd_valid && hwr_cmd_ready) begin
        hwr_req  <= 1'b0;
        hwr_open <= 1'b1;
      end

      if (hwr_done_valid) begin
        hwr_open <= 1'b0;
        if (!write_tail) hwr_ok <= !hwr_fail;
      end

      // Keep the first failure for the report
      if (fail_now && !fail_seen && (state != RDM_ST_ABORT)) begin
        fail_seen <= 1'b1;
        if (rin_fail) begin
          fail_status <= rin_done_status;
          fail_stream <= STREAM_INPUT;
          fail_bytes  <= rin_done_bytes;
          fail_addr   <= rin_done_addr;
          fail_pr     <= rin_done_pr;
        end else if (held_fire) begin
          fail_status <= hrd_held ? held_status : hrd_done_status;
          fail_stream <= STREAM_HARQ_RD;
          fail_bytes  <= hrd_held ? held_bytes : hrd_done_bytes;
          fail_addr   <= hrd_held ? held_addr : hrd_done_addr;
          fail_pr     <= hrd_held ? held_pr : hrd_done_pr;
        end else if (hrd_fail) begin
          fail_status <= hrd_done_status;
          fail_stream <= STREAM_HARQ_RD;
          fail_bytes  <= hrd_done_bytes;
          fail_addr   <= hrd_done_addr;
          fail_pr     <= hrd_done_pr;
        end else if (hwr_fail) begin
          fail_status <= hwr_done_status;
          fail_stream <= STREAM_HARQ_WR;
          fail_bytes  <= hwr_done_bytes;
          fail_addr   <= hwr_done_addr;
          fail_pr     <= hwr_done_pr;
        end else begin
          fail_status <= DMA_CANCELLED;
          fail_stream <= 8'd0;
          fail_bytes  <= {LEN_W{1'b0}};
          fail_addr   <= {ADDR_W{1'b0}};
          fail_pr     <= PR_OUT_NONE;
        end
      end
    end
  end

  // Stream commands
  assign rin_cmd_valid = rin_req;
  assign rin_cmd_pasid = job_pasid;
  assign rin_cmd_priv = job_priv;
  assign rin_cmd_addr = job_in_addr;
  assign rin_cmd_len = {15'd0, job_e};
  assign rin_cmd_block = job_block;
  assign rin_cancel = (state == RDM_ST_ABORT) && rin_open;
  assign hrd_cmd_valid = hrd_req;
  assign hrd_cmd_pasid = job_pasid;
  assign hrd_cmd_priv = job_priv;
  assign hrd_cmd_addr = job_harq_addr;
  assign hrd_cmd_len = harq_len;
  assign hrd_cmd_block = job_block;
  assign hrd_cancel = (state == RDM_ST_ABORT) && hrd_open;
  assign hwr_cmd_valid = hwr_req && !write_tail;
  assign hwr_cmd_pasid = job_pasid;
  assign hwr_cmd_priv = job_priv;
  assign hwr_cmd_addr = job_harq_addr;
  assign hwr_cmd_len = harq_len;
  assign hwr_cmd_block = job_block;

  // Report a page wait of any stream, the write tail's included
  assign rdm_pr_wait = rin_pr_wait || hrd_pr_wait || hwr_pr_wait;
  assign hwr_cancel = write_tail ? (tail_cancelled || tail_cancel_hit) :
                      ((state == RDM_ST_ABORT) && hwr_open);
  assign hwr_wr_valid = hwr_beat_valid && hwr_open && !write_tail && !harq_drain;

  // Take no read beat while in reset or sweeping
  assign rin_rd_ready = rin_fifo_ready && (state != RDM_ST_SWEEP);
  assign hrd_rd_ready = hrd_fifo_ready && (state != RDM_ST_SWEEP);

  // Queue the input beats
  lgz_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (RIN_FIFO_DEPTH),
      .ADDR_W(RIN_FIFO_AW)
  ) u_rin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rin_rd_valid),
      .in_ready (rin_fifo_ready),
      .in_data  (rin_rd_data),
      .out_valid(beat_valid),
      .out_ready(beat_ready || (state != RDM_ST_FRONT)),
      .out_data (beat_data),
      .count    (rin_count)
  );

  lgz_rdm_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (walk_clear),
      .start     (walk_start),
      .cfg_rows  (rows),
      .cfg_kpi   (kpi),
      .cfg_ncb   (job_ncb),
      .cfg_k0    (job_k0),
      .cfg_e     (job_e),
      .cfg_nd    (nd),
      .cfg_ndf   (ndf),
      .grp_valid (grp_valid),
      .grp_ready (grp_ready),
      .grp_region(grp_region),
      .grp_col   (grp_col),
      .grp_off   (grp_off),
      .grp_mask  (grp_mask),
      .grp_index (grp_index),
      .grp_count (grp_count),
      .finished  (walk_finished)
  );

  lgz_rdm_llr u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state != RDM_ST_FRONT),
      .beat_valid(beat_valid && (state == RDM_ST_FRONT)),
      .beat_ready(beat_ready),
      .beat_data (beat_data),
      .grp_valid (grp_valid),
      .grp_ready (grp_ready),
      .grp_region(grp_region),
      .grp_col   (grp_col),
      .grp_off   (grp_off),
      .grp_mask  (grp_mask),
      .grp_index (grp_index),
      .grp_count (grp_count),
      .put_valid (put_valid),
      .put_region(put_region),
      .put_col   (put_col),
      .put_off   (put_off),
      .put_mask  (put_mask),
      .put_data  (put_data)
  );

  lgz_rdm_dibuf u_dibuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep     (state == RDM_ST_SWEEP),
      .sweep_addr(sweep_addr),
      .fold_mode (state == RDM_ST_FOLD),
      .put_valid (put_valid),
      .put_region(put_region),
      .put_col   (put_col),
      .put_off   (put_off),
      .put_mask  (put_mask),
      .put_data  (put_data),
      .front_busy(front_busy),
      .rd_valid  (rd_valid),
      .rd_stream (rd_stream),
      .rd_pos    (rd_pos),
      .rd_len    (rd_len),
      .seg_valid (seg_valid),
      .seg_data  (seg_data)
  );

  lgz_rdm_fold u_fold (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (harq_drain),
      .start         (fold_start),
      .cfg_nd        (nd),
      .cfg_k         (job_k),
      .cfg_f         (job_f),
      .cfg_sub       (sub_len),
      .cfg_lanes_log2(lanes_log2),
      .cfg_harq_in   (job_harq_in),
      .cfg_harq_out  (job_harq_out),
      .cfg_buf       (job_buf),
      .finished      (fold_finished),
      .rd_valid      (rd_valid),
      .rd_stream     (rd_stream),
      .rd_pos        (rd_pos),
      .rd_len        (rd_len),
      .seg_valid     (seg_valid),
      .seg_data      (seg_data),
      .hin_valid     (hin_valid),
      .hin_data      (hin_data),
      .hin_take      (hin_take),
      .hin_words     (hin_words),
      .hin_flush     (hin_flush),
      .hout_valid    (hout_valid),
      .hout_size     (hout_size),
      .hout_data     (hout_data),
      .hout_room     (hout_room),
      .hout_flush    (hout_flush),
      .inw_valid     (inw_valid),
      .inw_buf       (inw_buf),
      .inw_sel       (inw_sel),
      .inw_row       (inw_row),
      .inw_data      (inw_data),
      .tail_valid    (tail_valid),
      .tail_buf      (tail_buf),
      .tail_data     (tail_data)
  );

  lgz_rdm_hunpack u_hunpack (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain      (harq_drain),
      .beat_valid (hrd_rd_valid),
      .beat_ready (hrd_fifo_ready),
      .beat_data  (hrd_rd_data),
      .chunk_valid(hin_valid),
      .chunk_data (hin_data),
      .chunk_take (hin_take),
      .chunk_words(hin_words),
      .flush      (hin_flush)
  );

  lgz_rdm_hpack u_hpack (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain      (harq_drain),
      .chunk_valid(hout_valid),
      .chunk_size (hout_size),
      .chunk_data (hout_data),
      .room       (hout_room),
      .flush      (hout_flush),
      .beat_valid (hwr_beat_valid),
      .beat_ready (hwr_wr_ready),
      .beat_data  (hwr_wr_data)
  );

endmodule

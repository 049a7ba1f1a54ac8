// Turbo encoder

module lgz_enc (
    clk,
    rst_n,
    enc_start_valid,
    enc_start_ready,
    enc_start_job,
    enc_start_desc,
    enc_start_pasid,
    enc_start_priv,
    enc_done_valid,
    enc_done_job,
    enc_done_status,
    enc_done_stream,
    enc_done_cycles,
    enc_done_bytes,
    enc_done_addr,
    enc_done_pr,
    enc_pr_wait,
    enc_cancel,
    enc_cancel_job,
    erd_cmd_valid,
    erd_cmd_ready,
    erd_cmd_pasid,
    erd_cmd_priv,
    erd_cmd_addr,
    erd_cmd_len,
    erd_cmd_block,
    erd_rd_valid,
    erd_rd_ready,
    erd_rd_data,
    erd_rd_last,
    erd_done_valid,
    erd_done_status,
    erd_done_bytes,
    erd_done_addr,
    erd_done_pr,
    erd_pr_wait,
    erd_cancel,
    ewr_cmd_valid,
    ewr_cmd_ready,
    ewr_cmd_pasid,
    ewr_cmd_priv,
    ewr_cmd_addr,
    ewr_cmd_len,
    ewr_cmd_block,
    ewr_wr_valid,
    ewr_wr_ready,
    ewr_wr_data,
    ewr_done_valid,
    ewr_done_status,
    ewr_done_bytes,
    ewr_done_addr,
    ewr_done_pr,
    ewr_pr_wait,
    ewr_cancel
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_enc.vh"
  `include "lgz_enc_cost.vh"

  localparam BANK_ADDR_ALL_W = ENC_BANKS * ENC_STORE_AW;
  localparam BANK_DATA_ALL_W = ENC_BANKS * ENC_BANK_W;

  input wire clk;
  input wire rst_n;

  input wire enc_start_valid;
  output wire enc_start_ready;
  input wire [JOB_W-1:0] enc_start_job;
  input wire [DESC_W-1:0] enc_start_desc;
  input wire [PASID_W-1:0] enc_start_pasid;
  input wire enc_start_priv;
  output reg enc_done_valid;
  output reg [JOB_W-1:0] enc_done_job;
  output reg [DMA_STATUS_W-1:0] enc_done_status;
  output reg [7:0] enc_done_stream;
  output reg [31:0] enc_done_cycles;
  output reg [LEN_W-1:0] enc_done_bytes;
  output reg [ADDR_W-1:0] enc_done_addr;
  output reg [PR_OUT_W-1:0] enc_done_pr;
  output wire enc_pr_wait;
  input wire enc_cancel;
  input wire [JOB_W-1:0] enc_cancel_job;

  output wire erd_cmd_valid;
  input wire erd_cmd_ready;
  output wire [PASID_W-1:0] erd_cmd_pasid;
  output wire erd_cmd_priv;
  output wire [ADDR_W-1:0] erd_cmd_addr;
  output wire [LEN_W-1:0] erd_cmd_len;
  output wire erd_cmd_block;
  input wire erd_rd_valid;
  output wire erd_rd_ready;
  input wire [BEAT_W-1:0] erd_rd_data;
  input wire erd_rd_last;
  input wire erd_done_valid;
  input wire [DMA_STATUS_W-1:0] erd_done_status;
  input wire [LEN_W-1:0] erd_done_bytes;
  input wire [ADDR_W-1:0] erd_done_addr;
  input wire [PR_OUT_W-1:0] erd_done_pr;
  input wire erd_pr_wait;
  output wire erd_cancel;

  output wire ewr_cmd_valid;
  input wire ewr_cmd_ready;
  output wire [PASID_W-1:0] ewr_cmd_pasid;
  output wire ewr_cmd_priv;
  output wire [ADDR_W-1:0] ewr_cmd_addr;
  output wire [LEN_W-1:0] ewr_cmd_len;
  output wire ewr_cmd_block;
  output wire ewr_wr_valid;
  input wire ewr_wr_ready;
  output wire [BEAT_W-1:0] ewr_wr_data;
  input wire ewr_done_valid;
  input wire [DMA_STATUS_W-1:0] ewr_done_status;
  input wire [LEN_W-1:0] ewr_done_bytes;
  input wire [ADDR_W-1:0] ewr_done_addr;
  input wire [PR_OUT_W-1:0] ewr_done_pr;
  input wire ewr_pr_wait;
  output wire ewr_cancel;

  // Job contexts, indexed by job
  reg [JOB_NUM-1:0] ctx_live;
  reg [JOB_NUM-1:0] ctx_cancel;
  reg [JOB_NUM-1:0] ctx_ended;
  reg [PASID_W-1:0] ctx_pasid[0:JOB_NUM-1];
  reg ctx_priv[0:JOB_NUM-1];
  reg [K_W-1:0] ctx_k[0:JOB_NUM-1];
  reg [F_W-1:0] ctx_filler[0:JOB_NUM-1];
  reg [K_W-1:0] ctx_f1[0:JOB_NUM-1];
  reg [K_W-1:0] ctx_f2[0:JOB_NUM-1];
  reg [E_W-1:0] ctx_e[0:JOB_NUM-1];
  reg [ENC_K0_W-1:0] ctx_k0[0:JOB_NUM-1];
  reg [ENC_NCB_W-1:0] ctx_ncb[0:JOB_NUM-1];
  reg [ADDR_W-1:0] ctx_out_addr[0:JOB_NUM-1];
  reg [DMA_STATUS_W-1:0] ctx_status[0:JOB_NUM-1];
  reg [7:0] ctx_stream[0:JOB_NUM-1];
  reg [LEN_W-1:0] ctx_bytes[0:JOB_NUM-1];
  reg [ADDR_W-1:0] ctx_addr[0:JOB_NUM-1];
  reg [ENC_COST_W-1:0] ctx_cycles[0:JOB_NUM-1];

  // Start port, registered before any use
  reg start_s1;
  reg [JOB_W-1:0] start_job_s1;
  reg [PASID_W-1:0] start_pasid_s1;
  reg start_priv_s1;
  reg [K_W-1:0] start_k_s1;
  reg [F_W-1:0] start_filler_s1;
  reg start_crc_attach_s1;
  reg start_crc24b_s1;
  reg [K_W-1:0] start_f1_s1;
  reg [K_W-1:0] start_f2_s1;
  reg [E_W-1:0] start_e_s1;
  reg [ENC_K0_W-1:0] start_k0_s1;
  reg [NCB_W-1:0] start_ncb_s1;
  reg [ADDR_W-1:0] start_in_addr_s1;
  reg [ADDR_W-1:0] start_out_addr_s1;
  reg cancel_s1;
  reg [JOB_W-1:0] cancel_job_s1;

  // Cycle function of the job just started, one step after the start
  reg size_pending;
  reg [JOB_W-1:0] size_job;
  reg [K_W-1:0] size_k;
  reg [E_W-1:0] size_e;
  reg [NCB_W-1:0] size_ncb;
  reg [NCB_W-1:0] cost_real;

  // Jobs in the order they were taken
  reg [JOB_W-1:0] order_job[0:ENC_ORDER_DEPTH-1];
  reg [ENC_ORDER_AW-1:0] order_head;
  reg [ENC_ORDER_AW-1:0] order_tail;
  reg [ENC_ORDER_AW:0] order_count;
  wire [JOB_W-1:0] head_job;
  wire report;
  wire take;
  wire [K_W-1:0] start_payload;
  // Rounding sums: only their upper bits are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [K_W:0] start_payload_sum;
  wire [DMA_STATUS_W-1:0] head_status;
  wire head_ok;
  wire head_fault;
  wire [E_W:0] head_e_bytes;
  wire [E_W:0] out_e_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take no job in the cycles of reset
  reg running;

  // Bank store buffers
  reg [1:0] buf_busy;
  wire start_buf;

  // Input stage
  reg [1:0] in_state;
  reg [JOB_W-1:0] in_job;
  reg in_buf;
  reg [PASID_W-1:0] in_pasid;
  reg in_priv;
  reg [ADDR_W-1:0] in_addr;
  reg [LEN_W-1:0] in_len;
  reg in_finished;
  reg erd_seen;
  reg [DMA_STATUS_W-1:0] erd_status;
  reg [LEN_W-1:0] erd_bytes;
  reg [ADDR_W-1:0] erd_addr;
  wire in_done;
  wire in_fail;
  wire in_pass;
  wire in_drop;

  // Full buffers waiting for the RSC pair
  wire full_valid;
  wire [JOB_W:0] full_data;
  wire [JOB_W-1:0] full_job;
  wire full_buf;
  wire full_skip;
  wire full_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] full_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // RSC pair
  reg [JOB_W-1:0] rsc_job;
  reg rsc_buf;
  wire rsc_job_valid;
  wire rsc_job_ready;
  wire rsc_take;
  wire rsc_done;
  wire rsc_dropped;
  wire nat_re;
  wire [ENC_STORE_AW-1:0] nat_raddr;
  wire [ENC_WORD_W-1:0] nat_rdata;
  wire bank_re;
  wire [BANK_ADDR_ALL_W-1:0] bank_raddr;
  wire [BANK_DATA_ALL_W-1:0] bank_rdata;

  // Rate matcher links
  wire rm_job_valid;
  wire rm_job_ready;
  wire [K_W-1:0] rm_job_k;
  wire [F_W-1:0] rm_job_f;
  wire [E_W-1:0] rm_job_e;
  wire [ENC_K0_W-1:0] rm_job_k0;
  wire [ENC_NCB_W-1:0] rm_job_ncb;
  wire cw_valid;
  wire [ENC_GROUP_W-1:0] cw_index;
  wire [ENC_STEPS-1:0] cw_d0;
  wire [ENC_STEPS-1:0] cw_d1;
  wire [ENC_STEPS-1:0] cw_d2;
  wire cw_tail_valid;
  wire [ENC_TAIL_W-1:0] cw_tail;
  wire rm_load_drop;
  wire om_valid;
  wire om_ready;
  wire [ENC_WORD_W-1:0] om_data;
  wire om_last;
  reg rm_out_drop;

  // Jobs loaded in the rate matcher, in order
  wire rmq_valid;
  wire [JOB_W-1:0] rmq_job;
  wire rmq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENC_RMQ_AW:0] rmq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output stage
  reg [2:0] out_state;
  reg [JOB_W-1:0] out_job;
  reg [PASID_W-1:0] out_pasid;
  reg out_priv;
  reg [ADDR_W-1:0] out_addr;
  reg [LEN_W-1:0] out_len;
  reg [2:0] pack_count;
  reg [BEAT_W-1:0] pack_data;
  reg [BEAT_W-1:0] beat_data;
  reg beat_valid;
  reg last_taken;
  wire om_take;
  wire [BEAT_W-1:0] pack_next;
  wire out_open;
  wire out_end;
  wire out_skip;
  wire words_left;

  integer job;

  // The stream length is known, so the last-beat flag is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rd_last = erd_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take a job when the input stage and a buffer are free and no job is
  // still being started
  assign enc_start_ready = running && !start_s1 && (in_state == ENC_IN_IDLE) && !(&buf_busy) &&
      (order_count != ENC_ORDER_DEPTH[ENC_ORDER_AW:0]);
  assign take = enc_start_valid && enc_start_ready;

  // Register the start port in every cycle, without an enable, so that no
  // decode, compare or add lies behind it, and keep the cancel port a cycle
  // for a cancel of the take cycle. The hold repair pads the input ports.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_s1 <= 1'b0;
    else start_s1 <= take;
  end

  always @(posedge clk) begin
    start_job_s1 <= enc_start_job;
    start_pasid_s1 <= enc_start_pasid;
    start_priv_s1 <= enc_start_priv;
    start_k_s1 <= enc_start_desc[DESC_K_LSB+:K_W];
    start_filler_s1 <= enc_start_desc[DESC_F_LSB+:F_W];
    start_crc_attach_s1 <= enc_start_desc[DESC_CRC_ATTACH];
    start_crc24b_s1 <= enc_start_desc[DESC_CB_CRC24B];
    start_f1_s1 <= enc_start_desc[DESC_F1_LSB+:K_W];
    start_f2_s1 <= enc_start_desc[DESC_F2_LSB+:K_W];
    start_e_s1 <= enc_start_desc[DESC_E_LSB+:E_W];
    start_k0_s1 <= enc_start_desc[DESC_K0_LSB+:ENC_K0_W];
    start_ncb_s1 <= enc_start_desc[DESC_NCB_LSB+:NCB_W];
    start_in_addr_s1 <= enc_start_desc[DESC_IN_ADDR_LSB+:ADDR_W];
    start_out_addr_s1 <= enc_start_desc[DESC_OUT_ADDR_LSB+:ADDR_W];
    cancel_s1 <= enc_cancel;
    cancel_job_s1 <= enc_cancel_job;
  end

  // Size the input stream from the registered fields
  assign start_payload = start_k_s1 - {{(K_W - F_W) {1'b0}}, start_filler_s1} -
      (start_crc_attach_s1 ? 13'd24 : 13'd0);
  assign start_payload_sum = {1'b0, start_payload} + 14'd7;
  assign start_buf = buf_busy[0];

  // Keep each job's parameters
  always @(posedge clk) begin
    if (start_s1) begin
      ctx_pasid[start_job_s1] <= start_pasid_s1;
      ctx_priv[start_job_s1] <= start_priv_s1;
      ctx_k[start_job_s1] <= start_k_s1;
      ctx_filler[start_job_s1] <= start_filler_s1;
      ctx_f1[start_job_s1] <= start_f1_s1;
      ctx_f2[start_job_s1] <= start_f2_s1;
      ctx_e[start_job_s1] <= start_e_s1;
      ctx_k0[start_job_s1] <= start_k0_s1;
      ctx_ncb[start_job_s1] <= start_ncb_s1;
      ctx_out_addr[start_job_s1] <= start_out_addr_s1;
    end
    if (in_fail) begin
      ctx_status[in_job] <= (erd_status == DMA_OK) ? DMA_CANCELLED : erd_status;
      ctx_stream[in_job] <= STREAM_INPUT;
      ctx_bytes[in_job]  <= erd_bytes;
      ctx_addr[in_job]   <= erd_addr;
    end
    if (full_skip) ctx_status[full_job] <= DMA_CANCELLED;
    if (rsc_done && rsc_dropped) ctx_status[rsc_job] <= DMA_CANCELLED;
    if (out_end) begin
      ctx_status[out_job] <= ewr_done_status;
      ctx_stream[out_job] <= STREAM_OUTPUT;
      ctx_bytes[out_job]  <= ewr_done_bytes;
      ctx_addr[out_job]   <= ewr_done_addr;
    end
    if (out_skip) ctx_status[rmq_job] <= DMA_CANCELLED;
    if (size_pending) ctx_cycles[size_job] <= lgz_enc_cost_cycles(size_k, size_e, size_ncb, cost_real);
  end

  // Form the non-NULL bound of a new job from its registered fields, then
  // its cycle figure. Its report comes far later, after both of its streams.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) size_pending <= 1'b0;
    else size_pending <= start_s1;
  end

  always @(posedge clk) begin
    if (start_s1) begin
      size_job  <= start_job_s1;
      size_k    <= start_k_s1;
      size_e    <= start_e_s1;
      size_ncb  <= start_ncb_s1;
      cost_real <= lgz_enc_cost_real(start_k_s1, start_filler_s1, start_ncb_s1);
    end
  end

  // Track live, cancelled and ended jobs. A new job also takes a cancel of
  // the cycle in which it was taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live   <= {JOB_NUM{1'b0}};
      ctx_cancel <= {JOB_NUM{1'b0}};
      ctx_ended  <= {JOB_NUM{1'b0}};
    end else begin
      for (job = 0; job < JOB_NUM; job = job + 1) begin
        if (report && head_job == job[JOB_W-1:0]) begin
          ctx_live[job]   <= 1'b0;
          ctx_cancel[job] <= 1'b0;
          ctx_ended[job]  <= 1'b0;
        end else if (start_s1 && start_job_s1 == job[JOB_W-1:0]) begin
          ctx_live[job] <= 1'b1;
          ctx_cancel[job] <= (enc_cancel && (enc_cancel_job == job[JOB_W-1:0])) ||
              (cancel_s1 && (cancel_job_s1 == job[JOB_W-1:0]));
          ctx_ended[job] <= 1'b0;
        end else begin
          if (ctx_live[job] && enc_cancel && enc_cancel_job == job[JOB_W-1:0])
            ctx_cancel[job] <= 1'b1;
          if ((in_fail && in_job == job[JOB_W-1:0]) ||
              (full_skip && full_job == job[JOB_W-1:0]) ||
              (rsc_done && rsc_dropped && rsc_job == job[JOB_W-1:0]) ||
              (out_end && out_job == job[JOB_W-1:0]) ||
              (out_skip && rmq_job == job[JOB_W-1:0])) begin
            ctx_ended[job] <= 1'b1;
          end
        end
      end
    end
  end

  // Report jobs in the order they were taken
  assign head_job = order_job[order_head];
  assign report = (order_count != {(ENC_ORDER_AW + 1) {1'b0}}) && ctx_ended[head_job];
  assign head_status = (ctx_status[head_job] == DMA_OK && ctx_cancel[head_job]) ? DMA_CANCELLED :
      ctx_status[head_job];
  assign head_ok = (head_status == DMA_OK);
  assign head_fault = (head_status == DMA_FAULT);
  assign head_e_bytes = {1'b0, ctx_e[head_job]} + 18'd7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head <= {ENC_ORDER_AW{1'b0}};
      order_tail <= {ENC_ORDER_AW{1'b0}};
      order_count <= {(ENC_ORDER_AW + 1) {1'b0}};
      enc_done_valid <= 1'b0;
      enc_done_job <= {JOB_W{1'b0}};
      enc_done_status <= DMA_OK;
      enc_done_stream <= 8'd0;
      enc_done_cycles <= 32'd0;
      enc_done_bytes <= {LEN_W{1'b0}};
      enc_done_addr <= {ADDR_W{1'b0}};
    end else begin
      enc_done_valid <= report;
      if (start_s1) order_tail <= order_tail + 1'b1;
      if (report) order_head <= order_head + 1'b1;
      if (start_s1 && !report) order_count <= order_count + 1'b1;
      else if (report && !start_s1) order_count <= order_count - 1'b1;
      if (report) begin
        enc_done_job <= head_job;
        enc_done_status <= head_status;
        enc_done_stream <= (head_ok || head_status == DMA_CANCELLED) ? 8'd0 : ctx_stream[head_job];
        enc_done_cycles <= head_ok ? {{(32 - ENC_COST_W) {1'b0}}, ctx_cycles[head_job]} : 32'd0;
        enc_done_bytes <= head_ok ? {{(LEN_W - E_W + 2) {1'b0}}, head_e_bytes[E_W:3]} :
            head_fault ? ctx_bytes[head_job] : {LEN_W{1'b0}};
        enc_done_addr <= head_fault ? ctx_addr[head_job] : {ADDR_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (start_s1) order_job[order_tail] <= start_job_s1;
  end

  // Claim and release the bank store buffers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running  <= 1'b0;
      buf_busy <= 2'b00;
    end else begin
      running <= 1'b1;
      if (start_s1) buf_busy[start_buf] <= 1'b1;
      if (in_fail) buf_busy[in_buf] <= 1'b0;
      if (full_skip) buf_busy[full_buf] <= 1'b0;
      if (rsc_done) buf_busy[rsc_buf] <= 1'b0;
    end
  end

  // Input stream
  assign in_fail = (in_state == ENC_IN_RUN) && erd_seen && ((erd_status != DMA_OK) || ctx_cancel[in_job]);
  assign in_pass = (in_state == ENC_IN_RUN) && erd_seen && !in_fail && in_finished;
  assign in_drop = in_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state <= ENC_IN_IDLE;
      in_job <= {JOB_W{1'b0}};
      in_buf <= 1'b0;
      in_pasid <= {PASID_W{1'b0}};
      in_priv <= 1'b0;
      in_addr <= {ADDR_W{1'b0}};
      in_len <= {LEN_W{1'b0}};
      in_finished <= 1'b0;
      erd_seen <= 1'b0;
      erd_status <= DMA_OK;
      erd_bytes <= {LEN_W{1'b0}};
      erd_addr <= {ADDR_W{1'b0}};
    end else begin
      if (in_done) in_finished <= 1'b1;
      if (erd_done_valid && in_state == ENC_IN_RUN) begin
        erd_seen   <= 1'b1;
        erd_status <= erd_done_status;
        erd_bytes  <= erd_done_bytes;
        erd_addr   <= erd_done_addr;
      end
      case (in_state)
        ENC_IN_IDLE: begin
          if (start_s1) begin
            in_job <= start_job_s1;
            in_buf <= start_buf;
            in_pasid <= start_pasid_s1;
            in_priv <= start_priv_s1;
            in_addr <= start_in_addr_s1;
            in_len <= {{(LEN_W - K_W + 2) {1'b0}}, start_payload_sum[K_W:3]};
            in_finished <= 1'b0;
            erd_seen <= 1'b0;
            in_state <= ENC_IN_CMD;
          end
        end
        ENC_IN_CMD: begin
          if (erd_cmd_ready) in_state <= ENC_IN_RUN;
        end
        ENC_IN_RUN: begin
          if (in_fail || in_pass) in_state <= ENC_IN_IDLE;
        end
        default: in_state <= ENC_IN_IDLE;
      endcase
    end
  end

  assign erd_cmd_valid = (in_state == ENC_IN_CMD);
  assign erd_cmd_pasid = in_pasid;
  assign erd_cmd_priv = in_priv;
  assign erd_cmd_addr = in_addr;
  assign erd_cmd_len = in_len;
  assign erd_cancel = (in_state == ENC_IN_RUN) && !erd_seen && ctx_cancel[in_job];

  lgz_enc_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_s1),
      .start_buf       (start_buf),
      .start_k         (start_k_s1),
      .start_filler    (start_filler_s1),
      .start_crc_attach(start_crc_attach_s1),
      .start_crc24b    (start_crc24b_s1),
      .drop            (in_drop),
      .done            (in_done),
      .in_valid        (erd_rd_valid),
      .in_ready        (erd_rd_ready),
      .in_data         (erd_rd_data),
      .nat_re          (nat_re),
      .nat_raddr       (nat_raddr),
      .nat_rdata       (nat_rdata),
      .bank_re         (bank_re),
      .bank_raddr      (bank_raddr),
      .bank_rdata      (bank_rdata)
  );

  // Queue filled buffers for the RSC pair
  /* verilator lint_off PINCONNECTEMPTY */
  lgz_fifo #(
      .WIDTH (JOB_W + 1),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_full (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_pass),
      .in_ready (),
      .in_data  ({in_job, in_buf}),
      .out_valid(full_valid),
      .out_ready(full_pop),
      .out_data (full_data),
      .count    (full_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Skip a buffer whose job was cancelled while it waited
  assign full_job = full_data[JOB_W:1];
  assign full_buf = full_data[0];
  assign rsc_job_valid = full_valid && !ctx_cancel[full_job];
  assign full_skip = full_valid && rsc_job_ready && ctx_cancel[full_job];
  assign rsc_take = rsc_job_valid && rsc_job_ready;
  assign full_pop = rsc_take || full_skip;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsc_job <= {JOB_W{1'b0}};
      rsc_buf <= 1'b0;
    end else if (rsc_take) begin
      rsc_job <= full_job;
      rsc_buf <= full_buf;
    end
  end

  lgz_enc_rsc u_rsc (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (rsc_job_valid),
      .job_ready    (rsc_job_ready),
      .job_buf      (full_buf),
      .job_k        (ctx_k[full_job]),
      .job_filler   (ctx_filler[full_job]),
      .job_f1       (ctx_f1[full_job]),
      .job_f2       (ctx_f2[full_job]),
      .job_e        (ctx_e[full_job]),
      .job_k0       (ctx_k0[full_job]),
      .job_ncb      (ctx_ncb[full_job]),
      .cancel       (ctx_cancel[rsc_job]),
      .done         (rsc_done),
      .done_dropped (rsc_dropped),
      .nat_re       (nat_re),
      .nat_raddr    (nat_raddr),
      .nat_rdata    (nat_rdata),
      .bank_re      (bank_re),
      .bank_raddr   (bank_raddr),
      .bank_rdata   (bank_rdata),
      .rm_job_valid (rm_job_valid),
      .rm_job_ready (rm_job_ready),
      .rm_job_k     (rm_job_k),
      .rm_job_f     (rm_job_f),
      .rm_job_e     (rm_job_e),
      .rm_job_k0    (rm_job_k0),
      .rm_job_ncb   (rm_job_ncb),
      .cw_valid     (cw_valid),
      .cw_index     (cw_index),
      .cw_d0        (cw_d0),
      .cw_d1        (cw_d1),
      .cw_d2        (cw_d2),
      .cw_tail_valid(cw_tail_valid),
      .cw_tail      (cw_tail),
      .rm_load_drop (rm_load_drop)
  );

  lgz_enc_rm u_rm (
      .clk          (clk),
      .rst_n        (rst_n),
      .rm_job_valid (rm_job_valid),
      .rm_job_ready (rm_job_ready),
      .rm_job_k     (rm_job_k),
      .rm_job_f     (rm_job_f),
      .rm_job_e     (rm_job_e),
      .rm_job_k0    (rm_job_k0),
      .rm_job_ncb   (rm_job_ncb),
      .cw_valid     (cw_valid),
      .cw_index     (cw_index),
      .cw_d0        (cw_d0),
      .cw_d1        (cw_d1),
      .cw_d2        (cw_d2),
      .cw_tail_valid(cw_tail_valid),
      .cw_tail      (cw_tail),
      .rm_load_drop (rm_load_drop),
      .om_valid     (om_valid),
      .om_ready     (om_ready),
      .om_data      (om_data),
      .om_last      (om_last),
      .rm_out_drop  (rm_out_drop)
  );

  // Queue the jobs whose load has ended, for the output stage
  /* verilator lint_off PINCONNECTEMPTY */
  lgz_fifo #(
      .WIDTH (JOB_W),
      .DEPTH (ENC_RMQ_DEPTH),
      .ADDR_W(ENC_RMQ_AW)
  ) u_rmq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsc_done && !rsc_dropped),
      .in_ready (),
      .in_data  (rsc_job),
      .out_valid(rmq_valid),
      .out_ready(rmq_pop),
      .out_data (rmq_job),
      .count    (rmq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output stream
  assign rmq_pop = (out_state == ENC_OUT_IDLE) && rmq_valid;
  assign out_skip = rmq_pop && ctx_cancel[rmq_job];
  assign out_open = (out_state == ENC_OUT_STREAM) || (out_state == ENC_OUT_WAIT);
  assign out_end = out_open && ewr_done_valid;
  assign words_left = !last_taken && !(om_take && om_last);
  // Take a word that completes a beat only while the beat register is empty,
  // so the write stream's ready does not reach the rate matcher
  assign om_ready = (out_state == ENC_OUT_STREAM) && !last_taken &&
      (!beat_valid || (pack_count != 3'd7 && !om_last));
  assign om_take = om_valid && om_ready;
  assign pack_next = pack_data | ({{(BEAT_W - ENC_WORD_W) {1'b0}}, om_data} << {pack_count, 6'd0});
  assign out_e_bytes = {1'b0, ctx_e[rmq_job]} + 18'd7;

  // A job that leaves words in the rate matcher is dropped once its first word
  // is up, so the drop never depends on how long the rate matcher takes to load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= ENC_OUT_IDLE;
      out_job <= {JOB_W{1'b0}};
      out_pasid <= {PASID_W{1'b0}};
      out_priv <= 1'b0;
      out_addr <= {ADDR_W{1'b0}};
      out_len <= {LEN_W{1'b0}};
      pack_count <= 3'd0;
      beat_valid <= 1'b0;
      last_taken <= 1'b0;
      rm_out_drop <= 1'b0;
    end else begin
      rm_out_drop <= 1'b0;
      if (ewr_wr_valid && ewr_wr_ready) beat_valid <= 1'b0;
      if (om_take) begin
        if (pack_count == 3'd7 || om_last) begin
          beat_valid <= 1'b1;
          pack_count <= 3'd0;
        end else begin
          pack_count <= pack_count + 1'b1;
        end
        if (om_last) last_taken <= 1'b1;
      end
      case (out_state)
        ENC_OUT_IDLE: begin
          if (rmq_valid) begin
            out_job   <= rmq_job;
            out_pasid <= ctx_pasid[rmq_job];
            out_priv  <= ctx_priv[rmq_job];
            out_addr  <= ctx_out_addr[rmq_job];
            out_len   <= {{(LEN_W - E_W + 2) {1'b0}}, out_e_bytes[E_W:3]};
            out_state <= out_skip ? ENC_OUT_DROP : ENC_OUT_CMD;
          end
        end
        ENC_OUT_DROP: begin
          if (om_valid) begin
            rm_out_drop <= 1'b1;
            out_state   <= ENC_OUT_SETTLE;
          end
        end
        ENC_OUT_SETTLE: begin
          out_state <= ENC_OUT_IDLE;
        end
        ENC_OUT_CMD: begin
          pack_count <= 3'd0;
          last_taken <= 1'b0;
          if (ewr_cmd_ready) out_state <= ENC_OUT_STREAM;
        end
        ENC_OUT_STREAM: begin
          if (last_taken && !beat_valid) out_state <= ENC_OUT_WAIT;
        end
        default: ;
      endcase
      if (out_end) begin
        beat_valid <= 1'b0;
        out_state  <= words_left ? ENC_OUT_DROP : ENC_OUT_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (out_state == ENC_OUT_CMD) begin
      pack_data <= {BEAT_W{1'b0}};
    end else if (om_take) begin
      if (pack_count == 3'd7 || om_last) begin
        beat_data <= pack_next;
        pack_data <= {BEAT_W{1'b0}};
      end else begin
        pack_data <= pack_next;
      end
    end
  end

  assign ewr_cmd_valid = (out_state == ENC_OUT_CMD);
  assign ewr_cmd_pasid = out_pasid;
  assign ewr_cmd_priv = out_priv;
  assign ewr_cmd_addr = out_addr;
  assign ewr_cmd_len = out_len;
  assign ewr_wr_valid = beat_valid && out_open;
  assign ewr_wr_data = beat_data;
  assign ewr_cancel = out_open && ctx_cancel[out_job];

  // Page requests: each job's block_on_fault bit and the outcome of its failing stream
  reg [JOB_NUM-1:0] ctx_block;
  reg [PR_OUT_W-1:0] ctx_pr[0:JOB_NUM-1];
  reg [PR_OUT_W-1:0] erd_pr;

  always @(posedge clk) begin
    if (take) ctx_block[enc_start_job] <= enc_start_desc[DESC_BLOCK_ON_FAULT];
    if (in_fail) ctx_pr[in_job] <= erd_pr;
    if (out_end) ctx_pr[out_job] <= ewr_done_pr;
  end

  // Keep the input stream's outcome with its status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) erd_pr <= PR_OUT_NONE;
    else if (erd_done_valid && in_state == ENC_IN_RUN) erd_pr <= erd_done_pr;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) enc_done_pr <= PR_OUT_NONE;
    else if (report) enc_done_pr <= head_fault ? ctx_pr[head_job] : PR_OUT_NONE;
  end

  assign erd_cmd_block = ctx_block[in_job];
  assign ewr_cmd_block = ctx_block[out_job];
  assign enc_pr_wait = erd_pr_wait || ewr_pr_wait;

endmodule

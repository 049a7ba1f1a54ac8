// Half-iteration sequencer and job control

module lgz_itc (
    clk,
    rst_n,
    dec_start_valid,
    dec_start_ready,
    dec_start_job,
    dec_start_buf,
    dec_start_desc,
    dec_start_pasid,
    dec_start_priv,
    dec_buf_free,
    dec_buf_free_idx,
    dec_done_valid,
    dec_done_job,
    dec_done_status,
    dec_done_flags,
    dec_done_half_iters,
    dec_done_cycles,
    dec_done_bytes,
    dec_done_addr,
    dec_done_pr,
    dec_cancel,
    dec_cancel_job,
    dec_start_ctx,
    dec_done_crc,
    dec_done_shift,
    owr_cmd_valid,
    owr_cmd_ready,
    owr_cmd_pasid,
    owr_cmd_priv,
    owr_cmd_addr,
    owr_cmd_len,
    owr_cmd_block,
    owr_wr_valid,
    owr_wr_ready,
    owr_wr_data,
    owr_done_valid,
    owr_done_status,
    owr_done_bytes,
    owr_done_addr,
    owr_done_pr,
    owr_cancel,
    init_start,
    init_sub_len,
    init_lanes_log2,
    init_f1,
    init_f2,
    init_busy,
    prep_start,
    prep_k,
    prep_filler,
    prep_cb_crc24b,
    prep_busy,
    job_ctx,
    job_load,
    cfg_sub_len,
    cfg_win,
    cfg_lanes_log2,
    cfg_in_buf,
    cfg_out_buf,
    cfg_out_llr,
    rd_valid,
    rd_code,
    rd_pair,
    rd_first_pair,
    rd_last_pair,
    rd_hi_first,
    rd_apr_zero,
    rd_copy,
    rd_conflict,
    wr_valid,
    wr_code,
    wr_pair,
    wr_replay_addr,
    wr_copy,
    wr_first,
    wr_last,
    verdict_valid,
    verdict_pass,
    verdict_tb_pass,
    verdict_crc,
    verdict_shift,
    out_block,
    str_valid,
    str_buf,
    str_rows,
    str_data_even,
    str_data_odd
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_core.vh"

  localparam SYS_W = LANES * LLR_W;

  input wire clk;
  input wire rst_n;

  input wire dec_start_valid;
  output wire dec_start_ready;
  input wire [JOB_W-1:0] dec_start_job;
  input wire dec_start_buf;
  input wire [DESC_W-1:0] dec_start_desc;
  input wire [PASID_W-1:0] dec_start_pasid;
  input wire dec_start_priv;
  output reg dec_buf_free;
  output reg dec_buf_free_idx;
  output reg dec_done_valid;
  output reg [JOB_W-1:0] dec_done_job;
  output reg [DMA_STATUS_W-1:0] dec_done_status;
  output reg [3:0] dec_done_flags;
  output reg [HI_W-1:0] dec_done_half_iters;
  output reg [31:0] dec_done_cycles;
  output reg [LEN_W-1:0] dec_done_bytes;
  output reg [ADDR_W-1:0] dec_done_addr;
  output reg [PR_OUT_W-1:0] dec_done_pr;
  input wire dec_cancel;
  input wire [JOB_W-1:0] dec_cancel_job;
  input wire [CRC_W-1:0] dec_start_ctx;
  output reg [CRC_W-1:0] dec_done_crc;
  output reg [CRC_W-1:0] dec_done_shift;

  output wire owr_cmd_valid;
  input wire owr_cmd_ready;
  output wire [PASID_W-1:0] owr_cmd_pasid;
  output wire owr_cmd_priv;
  output wire [ADDR_W-1:0] owr_cmd_addr;
  output wire [LEN_W-1:0] owr_cmd_len;
  output wire owr_cmd_block;
  output wire owr_wr_valid;
  input wire owr_wr_ready;
  output wire [BEAT_W-1:0] owr_wr_data;
  input wire owr_done_valid;
  input wire [DMA_STATUS_W-1:0] owr_done_status;
  input wire [LEN_W-1:0] owr_done_bytes;
  input wire [ADDR_W-1:0] owr_done_addr;
  input wire [PR_OUT_W-1:0] owr_done_pr;
  output wire owr_cancel;

  output reg init_start;
  output wire [SUB_W-1:0] init_sub_len;
  output wire [2:0] init_lanes_log2;
  output wire [K_W-1:0] init_f1;
  output wire [K_W-1:0] init_f2;
  input wire init_busy;
  output wire prep_start;
  output wire [K_W-1:0] prep_k;
  output wire [F_W-1:0] prep_filler;
  output wire prep_cb_crc24b;
  input wire prep_busy;
  output wire [CRC_W-1:0] job_ctx;

  output wire job_load;
  output reg [SUB_W-1:0] cfg_sub_len;
  output reg [WIN_W-1:0] cfg_win;
  output reg [2:0] cfg_lanes_log2;
  output reg cfg_in_buf;
  output reg cfg_out_buf;
  output reg cfg_out_llr;

  output wire rd_valid;
  output wire rd_code;
  output wire [ROW_W-1:0] rd_pair;
  output wire rd_first_pair;
  output wire rd_last_pair;
  output wire rd_hi_first;
  output wire rd_apr_zero;
  output wire rd_copy;
  input wire rd_conflict;

  output wire wr_valid;
  output wire wr_code;
  output wire [ROW_W-1:0] wr_pair;
  output wire [REPLAY_AW-1:0] wr_replay_addr;
  output wire wr_copy;
  output wire wr_first;
  output wire wr_last;

  input wire verdict_valid;
  input wire verdict_pass;
  input wire verdict_tb_pass;
  input wire [CRC_W-1:0] verdict_crc;
  input wire [CRC_W-1:0] verdict_shift;
  output wire out_block;

  output wire str_valid;
  output wire str_buf;
  output wire [LANES*ROW_W-1:0] str_rows;
  input wire [SYS_W-1:0] str_data_even;
  input wire [SYS_W-1:0] str_data_odd;

  // Result of a decoded job, carried to the streamer
  localparam R_CYCLES = 0;
  localparam R_HI = R_CYCLES + 32;
  localparam R_FLAGS = R_HI + HI_W;
  localparam R_CANCEL = R_FLAGS + 4;
  localparam R_OUT_BUF = R_CANCEL + 1;
  localparam R_OUT_LLR = R_OUT_BUF + 1;
  localparam R_LANES = R_OUT_LLR + 1;
  localparam R_SUB = R_LANES + 3;
  localparam R_F = R_SUB + SUB_W;
  localparam R_K = R_F + F_W;
  localparam R_ADDR = R_K + K_W;
  localparam R_PRIV = R_ADDR + ADDR_W;
  localparam R_PASID = R_PRIV + 1;
  localparam R_JOB = R_PASID + PASID_W;
  localparam R_CRC = R_JOB + JOB_W;
  localparam R_SHIFT = R_CRC + CRC_W;
  localparam R_BLOCK = R_SHIFT + CRC_W;
  localparam RES_W = R_BLOCK + 1;

  localparam [1:0] PEND_EMPTY = 2'd0;
  localparam [1:0] PEND_KICK = 2'd1;
  localparam [1:0] PEND_PREP = 2'd2;
  localparam [1:0] PEND_READY = 2'd3;

  // Pending job, prepared while the current one decodes
  reg running;
  reg [1:0] pend_state;
  reg pend_settle;
  reg [JOB_W-1:0] pend_job;
  reg pend_buf;
  reg [PASID_W-1:0] pend_pasid;
  reg pend_priv;
  reg [K_W-1:0] pend_k;
  reg [F_W-1:0] pend_f;
  reg [HI_W-1:0] pend_hi;
  reg [K_W-1:0] pend_f1;
  reg [K_W-1:0] pend_f2;
  reg [WIN_W-1:0] pend_win;
  reg pend_overlap;
  reg pend_out_llr;
  reg pend_block;
  reg [DESC_STOP_W-1:0] pend_stop;
  reg [ADDR_W-1:0] pend_addr;
  reg [2:0] pend_lanes_log2;
  reg pend_cb_crc24b;
  reg pend_tb;
  reg pend_tb_last;
  reg [CRC_W-1:0] pend_ctx;
  wire [K_W-1:0] start_k;
  wire [2:0] start_lanes_log2;
  wire [4:0] pend_half_border;
  wire start_last_cb;

  // Decoding job
  reg dec_active;
  reg [JOB_W-1:0] d_job;
  reg [PASID_W-1:0] d_pasid;
  reg d_priv;
  reg [K_W-1:0] d_k;
  reg [F_W-1:0] d_f;
  reg [HI_W-1:0] d_hi;
  reg d_overlap;
  reg [DESC_STOP_W-1:0] d_stop;
  reg [ADDR_W-1:0] d_addr;
  reg d_block;
  reg d_tb_last_cb;
  reg [CRC_W-1:0] d_crc;
  reg [CRC_W-1:0] d_shift;
  reg [ROW_W-1:0] d_last_pair;
  reg [ROW_W-1:0] d_pairs;
  reg [5:0] d_win_half;
  reg [6:0] d_latency;
  reg [5:0] d_kick_tap;
  reg [4:0] d_half_border;
  reg [ROW_W-1:0] d_acq_row;
  reg out_buf_next;

  // Read sequencer
  reg rd_run;
  reg rd_acq;
  reg [4:0] rd_k;
  reg rd_wait_run;
  reg [6:0] rd_wait;
  reg [HI_W-1:0] rd_h;
  reg [ROW_W-1:0] rd_m;
  reg [HI_W:0] rd_started;
  wire start_allowed;

  // Write sequencer
  reg [WR_DELAY_MAX-1:0] start_pipe;
  wire wr_kick;
  wire [WR_DELAY_MAX-1:0] kick_mask;
  reg wr_run;
  reg wr_h;
  reg wr_next_h;
  reg [ROW_W-1:0] wr_c;
  reg [ROW_W-1:0] wr_win_base;
  reg [ROW_W-1:0] wr_win_len;
  reg [5:0] wr_j;
  reg [REPLAY_AW-1:0] wr_rbase;
  reg [REPLAY_AW-1:0] wr_rbase_next;
  wire [ROW_W-1:0] wr_next_base;
  wire [ROW_W-1:0] wr_left;

  // Verdicts and record fields
  reg [HI_W:0] vd_h;
  reg final_done;
  reg stopped;
  reg cancel_req;
  reg [HI_W-1:0] hi_done;
  reg cb_pass;
  reg tb_pass;
  reg conflict;
  wire final_verdict;
  reg [31:0] job_cycle;
  reg [31:0] engine_cycles;
  wire drained;
  wire [3:0] flags;

  // Decoded job slots
  reg dd_valid;
  reg [RES_W-1:0] dd_res;
  reg s_valid;
  reg s_started;
  reg [RES_W-1:0] s_res;
  wire [RES_W-1:0] d_res;
  wire stream_start;
  wire stream_done;
  wire [DMA_STATUS_W-1:0] stream_status;
  wire [LEN_W-1:0] stream_bytes;
  wire [ADDR_W-1:0] stream_addr;
  wire [PR_OUT_W-1:0] stream_pr;

  // Pick P from K and take the fields of a new job
  assign start_k = dec_start_desc[DESC_K_LSB+:K_W];
  assign start_lanes_log2 = (start_k[4:0] == 5'd0) ? 3'd4 : (start_k[3:0] == 4'd0) ? 3'd3 : 3'd2;
  assign dec_start_ready = running && (pend_state == PEND_EMPTY);

  assign init_sub_len = (pend_lanes_log2 == 3'd4) ? pend_k[K_W-1:4] :
      (pend_lanes_log2 == 3'd3) ? pend_k[K_W-2:3] : pend_k[K_W-3:2];
  assign init_lanes_log2 = pend_lanes_log2;
  assign init_f1 = pend_f1;
  assign init_f2 = pend_f2;
  assign prep_start = init_start;
  assign prep_k = pend_k;
  assign prep_filler = pend_f;
  assign prep_cb_crc24b = pend_cb_crc24b;
  assign job_ctx = pend_ctx;

  // Take the context for a last CB only, whatever the port carries otherwise
  assign start_last_cb = dec_start_desc[DESC_TB] && dec_start_desc[DESC_TB_LAST] &&
      !dec_start_desc[DESC_TB_FIRST];

  assign job_load = (pend_state == PEND_READY) && !dec_active && !dd_valid;

  // Count Ab/2 = min(floor(W/4), B/2) acquisition reads per half-iteration
  assign pend_half_border = ({3'd0, pend_win[WIN_W-1:2]} < init_sub_len[SUB_W-1:1]) ?
      pend_win[WIN_W-1:2] : init_sub_len[5:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      pend_state <= PEND_EMPTY;
      pend_settle <= 1'b0;
      init_start <= 1'b0;
    end else begin
      running <= 1'b1;
      init_start <= 1'b0;
      case (pend_state)
        PEND_EMPTY: begin
          if (dec_start_valid && dec_start_ready) begin
            pend_state <= PEND_KICK;
          end
        end
        PEND_KICK: begin
          init_start  <= 1'b1;
          pend_settle <= 1'b1;
          pend_state  <= PEND_PREP;
        end
        PEND_PREP: begin
          pend_settle <= 1'b0;
          if (!pend_settle && !init_start && !init_busy && !prep_busy) pend_state <= PEND_READY;
        end
        PEND_READY: begin
          if (job_load) pend_state <= PEND_EMPTY;
        end
        default: pend_state <= PEND_EMPTY;
      endcase
    end
  end

  always @(posedge clk) begin
    if (dec_start_valid && dec_start_ready) begin
      pend_job <= dec_start_job;
      pend_buf <= dec_start_buf;
      pend_pasid <= dec_start_pasid;
      pend_priv <= dec_start_priv;
      pend_k <= start_k;
      pend_f <= dec_start_desc[DESC_F_LSB+:F_W];
      pend_hi <= dec_start_desc[DESC_HI_LSB+:HI_W];
      pend_f1 <= dec_start_desc[DESC_F1_LSB+:K_W];
      pend_f2 <= dec_start_desc[DESC_F2_LSB+:K_W];
      pend_win <= dec_start_desc[DESC_WIN_LSB+:WIN_W];
      pend_overlap <= dec_start_desc[DESC_OVERLAP];
      pend_out_llr <= dec_start_desc[DESC_OUT_LLR];
      pend_block <= dec_start_desc[DESC_BLOCK_ON_FAULT];
      pend_stop <= dec_start_desc[DESC_STOP_LSB+:DESC_STOP_W];
      pend_addr <= dec_start_desc[DESC_OUT_ADDR_LSB+:ADDR_W];
      pend_lanes_log2 <= start_lanes_log2;
      pend_cb_crc24b <= dec_start_desc[DESC_CB_CRC24B];
      pend_tb <= dec_start_desc[DESC_TB];
      pend_tb_last <= dec_start_desc[DESC_TB_LAST];
      pend_ctx <= start_last_cb ? dec_start_ctx : {CRC_W{1'b0}};
    end
  end

  // Load the decoding job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_active <= 1'b0;
      out_buf_next <= 1'b0;
      cfg_sub_len <= {SUB_W{1'b0}};
      cfg_win <= {WIN_W{1'b0}};
      cfg_lanes_log2 <= 3'd2;
      cfg_in_buf <= 1'b0;
      cfg_out_buf <= 1'b0;
      cfg_out_llr <= 1'b0;
    end else if (job_load) begin
      dec_active <= 1'b1;
      out_buf_next <= !out_buf_next;
      cfg_sub_len <= init_sub_len;
      cfg_win <= pend_win;
      cfg_lanes_log2 <= pend_lanes_log2;
      cfg_in_buf <= pend_buf;
      cfg_out_buf <= out_buf_next;
      cfg_out_llr <= pend_out_llr;
    end else if (drained) begin
      dec_active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_load) begin
      d_job <= pend_job;
      d_pasid <= pend_pasid;
      d_priv <= pend_priv;
      d_k <= pend_k;
      d_f <= pend_f;
      d_hi <= pend_hi;
      d_overlap <= pend_overlap;
      d_stop <= pend_stop;
      d_addr <= pend_addr;
      d_block <= pend_block;
      d_tb_last_cb <= pend_tb && pend_tb_last;
      d_pairs <= init_sub_len[SUB_W-1:1];
      d_last_pair <= init_sub_len[SUB_W-1:1] - 1'b1;
      d_win_half <= pend_win[WIN_W-1:1];
      d_latency <= {1'b0, pend_win[WIN_W-1:1]} + ACQ_LEN + PIPE - {2'b00, pend_half_border};
      d_half_border <= pend_half_border;
      d_acq_row <= init_sub_len[SUB_W-1:1] - {3'b000, pend_half_border};
      d_kick_tap <= pend_win[WIN_W-1:1] + WR_START_DELAY - 2;
    end
  end

  // Start a half-iteration unless the job has stopped or is cancelled. It
  // starts with Ab/2 acquisition reads of the rows of pairs (B-Ab)/2 and on.
  assign start_allowed = !stopped && !cancel_req && (rd_started < {1'b0, d_hi});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_run <= 1'b0;
      rd_acq <= 1'b0;
      rd_k <= 5'd0;
      rd_wait_run <= 1'b0;
      rd_wait <= 7'd0;
      rd_h <= {HI_W{1'b0}};
      rd_m <= {ROW_W{1'b0}};
      rd_started <= {(HI_W + 1) {1'b0}};
    end else if (job_load) begin
      rd_run <= !(dec_cancel && dec_cancel_job == pend_job);
      rd_acq <= 1'b1;
      rd_k <= 5'd0;
      rd_wait_run <= 1'b0;
      rd_h <= {HI_W{1'b0}};
      rd_m <= {ROW_W{1'b0}};
      rd_started <= {{HI_W{1'b0}}, !(dec_cancel && dec_cancel_job == pend_job)};
    end else if (rd_run && rd_acq) begin
      rd_k <= rd_k + 1'b1;
      if (rd_k == d_half_border - 1'b1) rd_acq <= 1'b0;
    end else if (rd_run) begin
      if (rd_m == d_last_pair) begin
        rd_m   <= {ROW_W{1'b0}};
        rd_acq <= 1'b1;
        rd_k   <= 5'd0;
        if (!d_overlap) begin
          rd_run <= 1'b0;
          rd_wait_run <= 1'b1;
          rd_wait <= d_latency - 1'b1;
        end else if (start_allowed) begin
          rd_h <= rd_h + 1'b1;
          rd_started <= rd_started + 1'b1;
        end else begin
          rd_run <= 1'b0;
        end
      end else begin
        rd_m <= rd_m + 1'b1;
      end
    end else if (rd_wait_run) begin
      if (rd_wait == 7'd0) begin
        rd_wait_run <= 1'b0;
        if (start_allowed) begin
          rd_run <= 1'b1;
          rd_h <= rd_h + 1'b1;
          rd_started <= rd_started + 1'b1;
        end
      end else begin
        rd_wait <= rd_wait - 1'b1;
      end
    end
  end

  // Mark an acquisition read by rd_first_pair without rd_valid
  assign rd_valid = rd_run && !rd_acq;
  assign rd_code = rd_h[0];
  assign rd_pair = rd_acq ? d_acq_row + {3'b000, rd_k} : rd_m;
  assign rd_first_pair = rd_run && (rd_acq || (rd_m == {ROW_W{1'b0}}));
  assign rd_last_pair = !rd_acq && (rd_m == d_last_pair);
  assign rd_hi_first = (rd_h < 5'd2);
  assign rd_apr_zero = (rd_h == {HI_W{1'b0}});
  assign rd_copy = !rd_h[0];

  // Delay each read start to the start of its write tokens
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pipe <= {WR_DELAY_MAX{1'b0}};
    end else if (job_load) begin
      start_pipe <= {WR_DELAY_MAX{1'b0}};
    end else begin
      start_pipe <= {start_pipe[WR_DELAY_MAX-2:0], rd_valid && rd_first_pair};
    end
  end

  assign wr_kick = start_pipe[d_kick_tap];

  // Only starts short of the kick tap hold the drain, and a job load clears the rest
  assign kick_mask = ~({WR_DELAY_MAX{1'b1}} << d_kick_tap << 1);

  // Walk each window backwards on the write side
  assign wr_next_base = wr_win_base + {2'b00, d_win_half};
  assign wr_left = d_pairs - wr_next_base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_run <= 1'b0;
      wr_h <= 1'b0;
      wr_next_h <= 1'b0;
      wr_c <= {ROW_W{1'b0}};
      wr_win_base <= {ROW_W{1'b0}};
      wr_win_len <= {ROW_W{1'b0}};
      wr_j <= 6'd0;
      wr_rbase <= {REPLAY_AW{1'b0}};
      wr_rbase_next <= {REPLAY_AW{1'b0}};
    end else if (job_load) begin
      wr_run <= 1'b0;
      wr_next_h <= 1'b0;
      wr_rbase_next <= {REPLAY_AW{1'b0}};
    end else if (wr_kick) begin
      wr_run <= 1'b1;
      wr_h <= wr_next_h;
      wr_next_h <= !wr_next_h;
      wr_c <= {ROW_W{1'b0}};
      wr_win_base <= {ROW_W{1'b0}};
      wr_win_len <= ({2'b00, d_win_half} < d_pairs) ? {2'b00, d_win_half} : d_pairs;
      wr_j <= 6'd0;
      wr_rbase <= wr_rbase_next;
      wr_rbase_next <= wr_rbase_next + d_pairs[REPLAY_AW-1:0];
    end else if (wr_run) begin
      wr_c <= wr_c + 1'b1;
      if (wr_c == d_last_pair) wr_run <= 1'b0;
      if ({2'b00, wr_j} == wr_win_len - 1'b1) begin
        wr_j <= 6'd0;
        wr_win_base <= wr_next_base;
        wr_win_len <= ({2'b00, d_win_half} < wr_left) ? {2'b00, d_win_half} : wr_left;
      end else begin
        wr_j <= wr_j + 1'b1;
      end
    end
  end

  assign wr_valid = wr_run;
  assign wr_code = wr_h;
  assign wr_copy = wr_h;
  assign wr_pair = wr_win_base + wr_win_len - 1'b1 - {2'b00, wr_j};
  assign wr_replay_addr = wr_rbase + wr_pair[REPLAY_AW-1:0];
  assign wr_first = (wr_c == {ROW_W{1'b0}});
  assign wr_last = (wr_c == d_last_pair);

  // Take each verdict in half-iteration order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vd_h <= {(HI_W + 1) {1'b0}};
      final_done <= 1'b0;
      stopped <= 1'b0;
      cancel_req <= 1'b0;
      hi_done <= {HI_W{1'b0}};
      cb_pass <= 1'b0;
      tb_pass <= 1'b0;
      conflict <= 1'b0;
      job_cycle <= 32'd0;
      engine_cycles <= 32'd0;
    end else if (job_load) begin
      vd_h <= {(HI_W + 1) {1'b0}};
      final_done <= dec_cancel && dec_cancel_job == pend_job;
      stopped <= dec_cancel && dec_cancel_job == pend_job;
      cancel_req <= dec_cancel && dec_cancel_job == pend_job;
      hi_done <= {HI_W{1'b0}};
      cb_pass <= 1'b0;
      tb_pass <= 1'b0;
      conflict <= 1'b0;
      job_cycle <= 32'd0;
      engine_cycles <= 32'd0;
    end else if (dec_active) begin
      job_cycle <= job_cycle + 1'b1;
      if (rd_conflict) conflict <= 1'b1;
      if (dec_cancel && dec_cancel_job == d_job) cancel_req <= 1'b1;
      if (verdict_valid) begin
        vd_h <= vd_h + 1'b1;
        if (final_verdict) begin
          final_done <= 1'b1;
          stopped <= 1'b1;
          hi_done <= vd_h[HI_W-1:0] + 1'b1;
          cb_pass <= verdict_pass;
          tb_pass <= verdict_tb_pass;
          engine_cycles <= job_cycle + 1 - CRC_LAT - RD_TOKEN_LEAD;
        end
      end else if (!final_done && cancel_req && vd_h == rd_started && !rd_run && !rd_wait_run) begin
        final_done <= 1'b1;
        stopped <= 1'b1;
        hi_done <= vd_h[HI_W-1:0];
      end
    end
  end

  // Decide the last half-iteration at its verdict
  assign final_verdict = dec_active && !job_load && verdict_valid && !final_done &&
      ((d_stop == STOP_CB && verdict_pass) || (d_stop == STOP_TB && verdict_tb_pass) ||
       vd_h == {1'b0, d_hi} - 1'b1 ||
       (cancel_req && vd_h + 1'b1 == rd_started && !rd_run && !rd_wait_run));

  // Keep the payload CRC and x^len of the last half-iteration done
  always @(posedge clk) begin
    if (final_verdict) begin
      d_crc   <= verdict_crc;
      d_shift <= verdict_shift;
    end
  end

  assign out_block = stopped;

  // End the decode once every started half-iteration has drained. The lanes
  // cannot be stopped, so a half-iteration past the final verdict still runs
  // to its end with its output writes blocked.
  assign drained = dec_active && final_done && !job_load && !rd_run && !rd_wait_run && !wr_run &&
      ((start_pipe & kick_mask) == {WR_DELAY_MAX{1'b0}}) && (vd_h == rd_started) && !verdict_valid;

  assign flags[FLAG_CB_CRC_PASS] = cb_pass;
  assign flags[FLAG_TB_CRC_PASS] = d_tb_last_cb && tb_pass;
  assign flags[FLAG_STOP_FAIL] = (d_stop != STOP_NONE) && !((d_stop == STOP_CB) ? cb_pass : tb_pass);
  assign flags[FLAG_QPP_CONFLICT] = conflict;

  assign d_res = {
    d_block,
    d_shift,
    d_crc,
    d_job,
    d_pasid,
    d_priv,
    d_addr,
    d_k,
    d_f,
    cfg_sub_len,
    cfg_lanes_log2,
    cfg_out_llr,
    cfg_out_buf,
    cancel_req,
    flags,
    hi_done,
    engine_cycles
  };

  // Free the input buffer and queue the result for streaming
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_buf_free <= 1'b0;
      dec_buf_free_idx <= 1'b0;
      dd_valid <= 1'b0;
      s_valid <= 1'b0;
      s_started <= 1'b0;
    end else begin
      dec_buf_free <= drained;
      if (drained) dec_buf_free_idx <= cfg_in_buf;
      if (drained && (s_valid || dd_valid)) dd_valid <= 1'b1;
      else if (dd_valid && !s_valid) dd_valid <= 1'b0;
      if (!s_valid && dd_valid) begin
        s_valid   <= 1'b1;
        s_started <= 1'b0;
      end else if (!s_valid && drained) begin
        s_valid   <= 1'b1;
        s_started <= 1'b0;
      end else if (s_valid && (stream_done || (!s_started && s_res[R_CANCEL]))) begin
        s_valid <= 1'b0;
      end else if (stream_start) begin
        s_started <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (drained && (s_valid || dd_valid)) dd_res <= d_res;
    if (!s_valid && dd_valid) s_res <= dd_res;
    else if (!s_valid && drained) s_res <= d_res;
    else if (s_valid && !s_started && dec_cancel && dec_cancel_job == s_res[R_JOB+:JOB_W])
      s_res[R_CANCEL] <= 1'b1;
    if (dd_valid && dec_cancel && dec_cancel_job == dd_res[R_JOB+:JOB_W]) dd_res[R_CANCEL] <= 1'b1;
  end

  assign stream_start = s_valid && !s_started && !s_res[R_CANCEL];
  assign owr_cancel = s_valid && s_started && dec_cancel && (dec_cancel_job == s_res[R_JOB+:JOB_W]);

  lgz_itc_stream u_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (stream_start),
      .cfg_pasid      (s_res[R_PASID+:PASID_W]),
      .cfg_priv       (s_res[R_PRIV]),
      .cfg_addr       (s_res[R_ADDR+:ADDR_W]),
      .cfg_k          (s_res[R_K+:K_W]),
      .cfg_filler     (s_res[R_F+:F_W]),
      .cfg_sub_len    (s_res[R_SUB+:SUB_W]),
      .cfg_lanes_log2 (s_res[R_LANES+:3]),
      .cfg_out_llr    (s_res[R_OUT_LLR]),
      .cfg_buf        (s_res[R_OUT_BUF]),
      .cfg_block      (s_res[R_BLOCK]),
      .str_valid      (str_valid),
      .str_buf        (str_buf),
      .str_rows       (str_rows),
      .str_data_even  (str_data_even),
      .str_data_odd   (str_data_odd),
      .owr_cmd_valid  (owr_cmd_valid),
      .owr_cmd_ready  (owr_cmd_ready),
      .owr_cmd_pasid  (owr_cmd_pasid),
      .owr_cmd_priv   (owr_cmd_priv),
      .owr_cmd_addr   (owr_cmd_addr),
      .owr_cmd_len    (owr_cmd_len),
      .owr_cmd_block  (owr_cmd_block),
      .owr_wr_valid   (owr_wr_valid),
      .owr_wr_ready   (owr_wr_ready),
      .owr_wr_data    (owr_wr_data),
      .owr_done_valid (owr_done_valid),
      .owr_done_status(owr_done_status),
      .owr_done_bytes (owr_done_bytes),
      .owr_done_addr  (owr_done_addr),
      .owr_done_pr    (owr_done_pr),
      .done           (stream_done),
      .done_status    (stream_status),
      .done_bytes     (stream_bytes),
      .done_addr      (stream_addr),
      .done_pr        (stream_pr)
  );

  // Report the finished job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_done_valid <= 1'b0;
      dec_done_job <= {JOB_W{1'b0}};
      dec_done_status <= {DMA_STATUS_W{1'b0}};
      dec_done_flags <= 4'd0;
      dec_done_half_iters <= {HI_W{1'b0}};
      dec_done_cycles <= 32'd0;
      dec_done_bytes <= {LEN_W{1'b0}};
      dec_done_addr <= {ADDR_W{1'b0}};
      dec_done_crc <= {CRC_W{1'b0}};
      dec_done_shift <= {CRC_W{1'b0}};
      dec_done_pr <= PR_OUT_NONE;
    end else begin
      dec_done_valid <= s_valid && (stream_done || (!s_started && s_res[R_CANCEL]));
      if (s_valid && (stream_done || (!s_started && s_res[R_CANCEL]))) begin
        dec_done_job <= s_res[R_JOB+:JOB_W];
        dec_done_status <= stream_done ? stream_status : DMA_CANCELLED;
        dec_done_flags <= s_res[R_FLAGS+:4];
        dec_done_half_iters <= s_res[R_HI+:HI_W];
        dec_done_cycles <= s_res[R_CYCLES+:32];
        dec_done_bytes <= stream_done ? stream_bytes : {LEN_W{1'b0}};
        dec_done_addr <= stream_done ? stream_addr : {ADDR_W{1'b0}};
        dec_done_pr <= (stream_done && (stream_status == DMA_FAULT)) ? stream_pr : PR_OUT_NONE;
        dec_done_crc <= s_res[R_CRC+:CRC_W];
        dec_done_shift <= s_res[R_SHIFT+:CRC_W];
      end
    end
  end

endmodule

// Register file

module lgz_csr (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    cfg_wq_enable,
    cfg_wq_engine,
    cfg_wq_limit,
    cfg_wq_weight,
    cfg_wq_quantum,
    cfg_salt_period,
    cfg_wq_pr_enable,
    cfg_pr_alloc,
    cfg_pr_pool_dec,
    cfg_pr_pool_enc,
    ptab_req,
    ptab_write,
    ptab_row,
    ptab_wvalid,
    ptab_wpasid,
    ptab_wenable,
    ptab_wpriv,
    ptab_wopc,
    ptab_wwqmask,
    ptab_wquota,
    ptab_ack,
    ptab_refused,
    ptab_rvalid,
    ptab_rpasid,
    ptab_renable,
    ptab_rpriv,
    ptab_ropc,
    ptab_rwqmask,
    ptab_rquota,
    ptab_rcount,
    wq_depth,
    ev_accept,
    ev_retry,
    ev_malformed,
    ev_drop,
    plog_valid,
    plog_code,
    plog_reason,
    plog_wq,
    plog_pasid,
    ev_record,
    ev_status,
    ev_half_iters,
    stat_dec_start,
    stat_dec_busy,
    jlog_valid,
    jlog_code,
    jlog_reason,
    jlog_wq,
    jlog_pasid,
    stat_pr_sent,
    stat_pr_failed,
    prlog_valid,
    prlog_tag,
    cmd_valid,
    cmd_op,
    cmd_is_wq,
    cmd_index,
    cmd_busy,
    cmd_done,
    cfg_err_vector,
    cfg_err_enable,
    init_done
);
  `include "lgz_params.vh"
  `include "lgz_rec.vh"
  `include "lgz_regs.vh"

  parameter ENCODER = 0;
  parameter DEC_NUM = 2;

  localparam STAT_NUM = 11;
  localparam LOG_W = LOG_CODE_W + LOG_REASON_W + WQ_W + PASID_W;
  localparam POLL_W = 4;
  localparam QUIET_W = 2;
  localparam [1:0] DEC_LIMIT = DEC_NUM[1:0];

  // Page request capacity: four streams per pipeline and two of the encoder
  localparam PR_STREAMS = 4 * DEC_NUM + 2;
  localparam [PR_ALLOC_W-1:0] PR_CAPACITY = PR_STREAMS[PR_ALLOC_W-1:0];
  localparam [PR_POOL_W-1:0] POOL_MAX = PR_POOL_MAX[PR_POOL_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte lanes within a word are ignored.
  input wire [APB_ADDR_W-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // Protection attributes do not change any access.
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;
  output wire [WQ_NUM-1:0] cfg_wq_enable;
  output wire [WQ_NUM-1:0] cfg_wq_engine;
  output wire [WQ_NUM*WQ_LIMIT_W-1:0] cfg_wq_limit;
  output wire [WQ_NUM*WQ_WEIGHT_W-1:0] cfg_wq_weight;
  output wire [WQ_NUM*WQ_QUANTUM_W-1:0] cfg_wq_quantum;
  output wire [SALT_PERIOD_W-1:0] cfg_salt_period;
  output wire [WQ_NUM-1:0] cfg_wq_pr_enable;
  output wire [PR_ALLOC_W-1:0] cfg_pr_alloc;
  output wire [PR_POOL_W-1:0] cfg_pr_pool_dec;
  output wire [PR_POOL_W-1:0] cfg_pr_pool_enc;
  output wire ptab_req;
  output wire ptab_write;
  output wire [HANDLE_W-1:0] ptab_row;
  output wire ptab_wvalid;
  output wire [PASID_W-1:0] ptab_wpasid;
  output wire ptab_wenable;
  output wire ptab_wpriv;
  output wire [7:0] ptab_wopc;
  output wire [WQ_NUM-1:0] ptab_wwqmask;
  output wire [PTAB_QUOTA_W-1:0] ptab_wquota;
  input wire ptab_ack;
  input wire ptab_refused;
  input wire ptab_rvalid;
  input wire [PASID_W-1:0] ptab_rpasid;
  input wire ptab_renable;
  input wire ptab_rpriv;
  input wire [7:0] ptab_ropc;
  input wire [WQ_NUM-1:0] ptab_rwqmask;
  input wire [PTAB_QUOTA_W-1:0] ptab_rquota;
  input wire [PTAB_QUOTA_W-1:0] ptab_rcount;
  input wire [WQ_NUM*WQ_DEPTH_W-1:0] wq_depth;
  input wire ev_accept;
  input wire ev_retry;
  input wire ev_malformed;
  input wire ev_drop;
  input wire plog_valid;
  input wire [LOG_CODE_W-1:0] plog_code;
  input wire [LOG_REASON_W-1:0] plog_reason;
  input wire [WQ_W-1:0] plog_wq;
  input wire [PASID_W-1:0] plog_pasid;
  input wire ev_record;
  input wire [7:0] ev_status;
  input wire [HI_W-1:0] ev_half_iters;
  input wire [DEC_NUM-1:0] stat_dec_start;
  input wire [DEC_NUM-1:0] stat_dec_busy;
  input wire jlog_valid;
  input wire [LOG_CODE_W-1:0] jlog_code;
  input wire [LOG_REASON_W-1:0] jlog_reason;
  input wire [WQ_W-1:0] jlog_wq;
  input wire [PASID_W-1:0] jlog_pasid;
  input wire stat_pr_sent;
  input wire stat_pr_failed;
  input wire prlog_valid;
  input wire [PR_TAG_W-1:0] prlog_tag;
  output reg cmd_valid;
  output reg [1:0] cmd_op;
  output reg cmd_is_wq;
  output reg [HANDLE_W-1:0] cmd_index;
  input wire cmd_busy;
  input wire cmd_done;
  output wire [VECTOR_W-1:0] cfg_err_vector;
  output wire cfg_err_enable;
  input wire init_done;

  // Statistics order
  localparam ST_ACCEPTED = 0;
  localparam ST_RETRIED = 1;
  localparam ST_MALFORMED = 2;
  localparam ST_DROPPED = 3;
  localparam ST_COMPLETED = 4;
  localparam ST_DESC_ERRORS = 5;
  localparam ST_FAULTS = 6;
  localparam ST_ABORTS = 7;
  localparam ST_HALF_ITERS = 8;
  localparam ST_PR_SENT = 9;
  localparam ST_PR_FAILED = 10;

  // Configuration
  reg [SALT_PERIOD_W-1:0] salt_period;
  reg [VECTOR_W-1:0] err_vector;
  reg err_enable;
  reg [WQ_NUM-1:0] wq_enable;
  reg [WQ_NUM-1:0] wq_engine;
  reg [WQ_NUM-1:0] wq_pr_enable;
  reg [PR_ALLOC_W-1:0] pr_alloc;
  reg [PR_POOL_W-1:0] pr_pool_dec;
  reg [PR_POOL_W-1:0] pr_pool_enc;
  reg [WQ_WEIGHT_W-1:0] wq_weight[0:WQ_NUM-1];
  reg [WQ_LIMIT_W-1:0] wq_limit[0:WQ_NUM-1];
  reg [WQ_QUANTUM_W-1:0] wq_quantum[0:WQ_NUM-1];

  // Table staging
  reg [HANDLE_W-1:0] stage_row;
  reg stage_valid;
  reg [PASID_W-1:0] stage_pasid;
  reg stage_enable;
  reg stage_priv;
  reg [7:0] stage_opc;
  reg [WQ_NUM-1:0] stage_wqmask;
  reg [PTAB_QUOTA_W-1:0] stage_quota;
  reg [PTAB_QUOTA_W-1:0] stage_count;
  reg stage_refused;
  reg pending_write;
  reg pending_read;
  reg pending_poll;

  // Command progress
  reg run_busy;
  reg run_done;
  reg run_wait_job;
  reg run_is_wq;
  reg [HANDLE_W-1:0] run_index;
  reg [1:0] run_op;
  reg row_idle;
  reg [POLL_W-1:0] poll_timer;
  reg [QUIET_W-1:0] quiet_count;

  // Portal and job events, registered
  reg csr_accept_s1;
  reg csr_retry_s1;
  reg csr_malformed_s1;
  reg csr_drop_s1;
  reg csr_plog_valid_s1;
  reg [LOG_W-1:0] csr_plog_entry_s1;
  reg csr_jlog_valid_s1;
  reg [LOG_W-1:0] csr_jlog_entry_s1;

  // Page request events, registered
  reg csr_pr_sent_s1;
  reg csr_pr_failed_s1;
  reg csr_prlog_valid_s1;
  reg [PR_TAG_W-1:0] csr_prlog_tag_s1;
  wire [LOG_W-1:0] prlog_entry;

  // Statistics
  reg [31:0] stat[0:STAT_NUM-1];
  reg [31:0] stat_step[0:STAT_NUM-1];
  reg [31:0] stat_dec_jobs[0:DEC_NUM-1];
  reg [31:0] stat_dec_cycles[0:DEC_NUM-1];

  wire [ERRLOG_COUNT_W-1:0] log_count;
  wire log_overflow;
  wire [LOG_W-1:0] log_head;

  // Access pipeline, taken in the first access cycle and answered in the next
  reg csr_ready_s1;
  reg csr_error_s1;
  reg csr_write_s1;
  reg csr_ptab_write_s1;
  reg csr_ptab_read_s1;
  reg [APB_ADDR_W-1:2] csr_addr_s1;
  reg [31:0] csr_wdata_s1;
  reg [31:0] csr_rdata_s1;

  // Address of the access phase, for the read data and the checks
  wire take = psel && penable && !csr_ready_s1;
  wire [11:0] offset = {paddr[11:2], 2'b00};
  wire [WQ_W-1:0] wq_sel = paddr[6:4];
  wire in_wq_space = (paddr[11:7] == 5'b00010);
  wire [11:0] wq_reg = {8'd0, paddr[3:2], 2'b00};
  wire in_stat_space = (paddr[11:8] == 4'h2) && (paddr[7:2] < STAT_NUM);
  wire [3:0] stat_sel = paddr[5:2];
  wire in_dec_space = (paddr[11:4] == REG_STAT_DEC_JOBS[11:4]) && ({1'b0, paddr[3]} < DEC_LIMIT);
  wire dec_sel = paddr[3];
  wire dec_busy_sel = paddr[2];

  // Address of the registered write
  wire [11:0] write_offset = {csr_addr_s1[11:2], 2'b00};
  wire [WQ_W-1:0] write_wq_sel = csr_addr_s1[6:4];
  wire write_in_wq_space = (csr_addr_s1[11:7] == 5'b00010);
  wire [11:0] write_wq_reg = {8'd0, csr_addr_s1[3:2], 2'b00};
  wire write_in_stat_space = (csr_addr_s1[11:8] == 4'h2) && (csr_addr_s1[7:2] < STAT_NUM);
  wire [3:0] write_stat_sel = csr_addr_s1[5:2];
  wire write_in_dec_space = (csr_addr_s1[11:4] == REG_STAT_DEC_JOBS[11:4]) && ({1'b0, csr_addr_s1[3]} < DEC_LIMIT);
  wire write_dec_sel = csr_addr_s1[3];
  wire write_dec_busy_sel = csr_addr_s1[2];
  wire write_in_main_space = !write_in_wq_space && !write_in_stat_space && !write_in_dec_space;

  reg mapped;
  reg read_only;
  reg write_ok;
  reg value_ok;
  reg [31:0] read_data;
  wire write_err;
  wire write_go;
  wire ptab_cmd_go;
  wire apb_ptab_write;
  wire apb_ptab_read;
  wire poll_go;
  wire queue_idle;
  wire target_quiet;
  wire [WQ_DEPTH_W-1:0] run_depth;
  wire [WQ_DEPTH_W-1:0] depth_sel;
  integer q;
  integer r;
  integer s;
  integer p;

  // Stop elaboration at an illegal pipeline count
  // The check instances a module that does not exist, which every tool
  // refuses, because Verilog-2005 has no elaboration-time error task.
  generate
    if ((DEC_NUM < 1) || (DEC_NUM > 2)) begin : g_illegal_dec_num
      lgz_csr_illegal_dec_num u_stop ();
    end
  endgenerate

  assign depth_sel = wq_depth[wq_sel*WQ_DEPTH_W+:WQ_DEPTH_W];

  // Decode the address
  always @(*) begin
    mapped = 1'b1;
    read_only = 1'b0;
    if (in_wq_space) begin
      read_only = (wq_reg == REG_WQ_DEPTH);
    end else if (in_stat_space || in_dec_space) begin
      read_only = 1'b0;
    end else begin
      case (offset)
        REG_ID, REG_CAPS, REG_STATUS, REG_VERSION, REG_CMD_STATUS: read_only = 1'b1;
        REG_ERRLOG_COUNT, REG_ERRLOG_HEAD, REG_ERRLOG_PASID: read_only = 1'b1;
        REG_CMD, REG_SALT_PERIOD, REG_ERR_VECTOR, REG_ERRLOG_POP: read_only = 1'b0;
        REG_PTAB_ROW, REG_PTAB_PASID, REG_PTAB_CTRL, REG_PTAB_QUOTA, REG_PTAB_CMD: read_only = 1'b0;
        REG_PR_ALLOC, REG_PR_POOL: read_only = 1'b0;
        default: mapped = 1'b0;
      endcase
    end
  end

  // Check the values of the page request limits
  always @(*) begin
    value_ok = 1'b1;
    if (!in_wq_space && !in_stat_space && !in_dec_space) begin
      case (offset)
        REG_PR_ALLOC:
        value_ok = (pwdata[PR_ALLOC_W-1:0] != {PR_ALLOC_W{1'b0}}) &&
            (pwdata[PR_ALLOC_W-1:0] <= PR_CAPACITY);
        REG_PR_POOL:
        value_ok = (pwdata[PR_POOL_DEC_LSB+:PR_POOL_W] != {PR_POOL_W{1'b0}}) &&
            (pwdata[PR_POOL_DEC_LSB+:PR_POOL_W] <= POOL_MAX) &&
            (pwdata[PR_POOL_ENC_LSB+:PR_POOL_W] != {PR_POOL_W{1'b0}}) &&
            (pwdata[PR_POOL_ENC_LSB+:PR_POOL_W] <= POOL_MAX);
        default: value_ok = 1'b1;
      endcase
    end
  end

  // Refuse unmapped, read-only, partial, out-of-range and busy-command writes
  always @(*) begin
    write_ok = mapped && !read_only && (pstrb == 4'hF) && value_ok;
    if (!in_wq_space && !in_stat_space && !in_dec_space && (offset == REG_CMD) && run_busy) write_ok = 1'b0;
  end

  assign write_err = pwrite && !write_ok;
  assign ptab_cmd_go = take && pwrite && write_ok && !in_wq_space && !in_stat_space && !in_dec_space &&
      (offset == REG_PTAB_CMD);

  // Register the access
  // The access takes one wait state, so that the table write and the read
  // data start from registers rather than from paddr.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_ready_s1 <= 1'b0;
      csr_error_s1 <= 1'b0;
      csr_write_s1 <= 1'b0;
      csr_ptab_write_s1 <= 1'b0;
      csr_ptab_read_s1 <= 1'b0;
      csr_addr_s1 <= {(APB_ADDR_W - 2) {1'b0}};
      csr_wdata_s1 <= 32'd0;
      csr_rdata_s1 <= 32'd0;
    end else begin
      csr_ready_s1 <= take;
      csr_error_s1 <= take && (pwrite ? write_err : !mapped);
      csr_write_s1 <= take && pwrite && write_ok;
      csr_ptab_write_s1 <= ptab_cmd_go && (pwdata[1:0] == PTAB_CMD_WRITE);
      csr_ptab_read_s1 <= ptab_cmd_go && (pwdata[1:0] == PTAB_CMD_READ);
      if (take) begin
        csr_addr_s1  <= paddr[APB_ADDR_W-1:2];
        csr_wdata_s1 <= pwdata;
        csr_rdata_s1 <= pwrite ? 32'd0 : read_data;
      end
    end
  end

  assign pready   = csr_ready_s1;
  assign pslverr  = csr_error_s1;
  assign prdata   = csr_rdata_s1;
  assign write_go = csr_write_s1;

  // Read mux
  always @(*) begin
    read_data = 32'd0;
    if (in_wq_space) begin
      case (wq_reg)
        REG_WQ_CFG: begin
          read_data[WQ_CFG_ENABLE] = wq_enable[wq_sel];
          read_data[WQ_CFG_ENGINE] = wq_engine[wq_sel];
          read_data[WQ_CFG_PR_ENABLE] = wq_pr_enable[wq_sel];
          read_data[WQ_CFG_WEIGHT_LSB+:WQ_WEIGHT_W] = wq_weight[wq_sel];
        end
        REG_WQ_LIMIT: read_data[WQ_LIMIT_W-1:0] = wq_limit[wq_sel];
        REG_WQ_QUANTUM: read_data[WQ_QUANTUM_W-1:0] = wq_quantum[wq_sel];
        default: read_data[WQ_DEPTH_W-1:0] = depth_sel;
      endcase
    end else if (in_stat_space) begin
      for (r = 0; r < STAT_NUM; r = r + 1) begin
        if (stat_sel == r[3:0]) read_data = stat[r];
      end
    end else if (in_dec_space) begin
      for (r = 0; r < DEC_NUM; r = r + 1) begin
        if (dec_sel == r[0]) read_data = dec_busy_sel ? stat_dec_cycles[r] : stat_dec_jobs[r];
      end
    end else begin
      case (offset)
        REG_ID: read_data = ID_VALUE;
        REG_CAPS: begin
          read_data[CAPS_WQ_LSB+:4] = WQ_NUM[3:0];
          read_data[CAPS_DEC_LSB+:CAPS_DEC_W] = DEC_NUM[CAPS_DEC_W-1:0];
          read_data[CAPS_ENCODER]   = (ENCODER != 0);
          read_data[CAPS_PR_LSB+:CAPS_PR_W] = PR_CAPACITY;
        end
        REG_STATUS: begin
          read_data[STATUS_INITIALIZED] = init_done;
          read_data[STATUS_CMD_BUSY] = run_busy;
        end
        REG_VERSION: read_data = {VERSION_MAJOR, VERSION_MINOR};
        REG_CMD_STATUS: begin
          read_data[CMD_STATUS_BUSY] = run_busy;
          read_data[CMD_STATUS_DONE] = run_done;
        end
        REG_SALT_PERIOD: read_data[SALT_PERIOD_W-1:0] = salt_period;
        REG_ERR_VECTOR: begin
          read_data[ERR_VECTOR_LSB+:VECTOR_W] = err_vector;
          read_data[ERR_VECTOR_ENABLE] = err_enable;
        end
        REG_PTAB_ROW: read_data[PTAB_ROW_W-1:0] = stage_row;
        REG_PTAB_PASID: begin
          read_data[PASID_W-1:0] = stage_pasid;
          read_data[PTAB_PASID_VALID] = stage_valid;
        end
        REG_PTAB_CTRL: begin
          read_data[PTAB_CTRL_ENABLE] = stage_enable;
          read_data[PTAB_CTRL_PRIV] = stage_priv;
          read_data[PTAB_CTRL_OPC_LSB+:8] = stage_opc;
          read_data[PTAB_CTRL_WQMASK_LSB+:WQ_NUM] = stage_wqmask;
        end
        REG_PTAB_QUOTA: begin
          read_data[PTAB_QUOTA_LSB+:PTAB_QUOTA_W] = stage_quota;
          read_data[PTAB_COUNT_LSB+:PTAB_QUOTA_W] = stage_count;
        end
        REG_PTAB_CMD: read_data[PTAB_CMD_REFUSED] = stage_refused;
        REG_PR_ALLOC: read_data[PR_ALLOC_W-1:0] = pr_alloc;
        REG_PR_POOL: begin
          read_data[PR_POOL_DEC_LSB+:PR_POOL_W] = pr_pool_dec;
          read_data[PR_POOL_ENC_LSB+:PR_POOL_W] = pr_pool_enc;
        end
        REG_ERRLOG_COUNT: begin
          read_data[ERRLOG_COUNT_W-1:0] = log_count;
          read_data[ERRLOG_OVERFLOW] = log_overflow;
        end
        REG_ERRLOG_HEAD: begin
          read_data[ERRLOG_CODE_LSB+:LOG_CODE_W] = log_head[LOG_W-1-:LOG_CODE_W];
          read_data[ERRLOG_REASON_LSB+:LOG_REASON_W] = log_head[PASID_W+WQ_W+:LOG_REASON_W];
          read_data[ERRLOG_WQ_LSB+:WQ_W] = log_head[PASID_W+:WQ_W];
        end
        REG_ERRLOG_PASID: read_data[PASID_W-1:0] = log_head[PASID_W-1:0];
        default: read_data = 32'd0;
      endcase
    end
  end

  // Store configuration writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      salt_period <= {SALT_PERIOD_W{1'b0}};
      err_vector  <= {VECTOR_W{1'b0}};
      err_enable  <= 1'b0;
      wq_enable   <= {WQ_NUM{1'b0}};
      wq_engine   <= {WQ_NUM{1'b0}};
      wq_pr_enable <= {WQ_NUM{1'b0}};
      pr_alloc <= PR_ALLOC_RESET[PR_ALLOC_W-1:0];
      pr_pool_dec <= PR_POOL_RESET[PR_POOL_W-1:0];
      pr_pool_enc <= PR_POOL_RESET[PR_POOL_W-1:0];
      for (q = 0; q < WQ_NUM; q = q + 1) begin
        wq_weight[q]  <= {WQ_WEIGHT_W{1'b0}};
        wq_limit[q]   <= {WQ_LIMIT_W{1'b0}};
        wq_quantum[q] <= {WQ_QUANTUM_W{1'b0}};
      end
    end else if (write_go) begin
      if (write_in_wq_space) begin
        case (write_wq_reg)
          REG_WQ_CFG: begin
            wq_enable[write_wq_sel] <= csr_wdata_s1[WQ_CFG_ENABLE];
            wq_engine[write_wq_sel] <= (ENCODER != 0) && csr_wdata_s1[WQ_CFG_ENGINE];
            wq_pr_enable[write_wq_sel] <= csr_wdata_s1[WQ_CFG_PR_ENABLE];
            wq_weight[write_wq_sel] <= csr_wdata_s1[WQ_CFG_WEIGHT_LSB+:WQ_WEIGHT_W];
          end
          REG_WQ_LIMIT: wq_limit[write_wq_sel] <= csr_wdata_s1[WQ_LIMIT_W-1:0];
          REG_WQ_QUANTUM: wq_quantum[write_wq_sel] <= csr_wdata_s1[WQ_QUANTUM_W-1:0];
          default: ;
        endcase
      end else if (write_in_main_space) begin
        case (write_offset)
          REG_SALT_PERIOD: salt_period <= csr_wdata_s1[SALT_PERIOD_W-1:0];
          REG_ERR_VECTOR: begin
            err_vector <= csr_wdata_s1[ERR_VECTOR_LSB+:VECTOR_W];
            err_enable <= csr_wdata_s1[ERR_VECTOR_ENABLE];
          end
          REG_PR_ALLOC: pr_alloc <= csr_wdata_s1[PR_ALLOC_W-1:0];
          REG_PR_POOL: begin
            pr_pool_dec <= csr_wdata_s1[PR_POOL_DEC_LSB+:PR_POOL_W];
            pr_pool_enc <= csr_wdata_s1[PR_POOL_ENC_LSB+:PR_POOL_W];
          end
          default: ;
        endcase
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WQ_NUM; g = g + 1) begin : g_wq
      assign cfg_wq_limit[g*WQ_LIMIT_W+:WQ_LIMIT_W] = wq_limit[g];
      assign cfg_wq_weight[g*WQ_WEIGHT_W+:WQ_WEIGHT_W] = wq_weight[g];
      assign cfg_wq_quantum[g*WQ_QUANTUM_W+:WQ_QUANTUM_W] = wq_quantum[g];
    end
  endgenerate

  assign cfg_wq_enable = wq_enable;
  assign cfg_wq_engine = wq_engine;
  assign cfg_salt_period = salt_period;
  assign cfg_wq_pr_enable = wq_pr_enable;
  assign cfg_pr_alloc = pr_alloc;
  assign cfg_pr_pool_dec = pr_pool_dec;
  assign cfg_pr_pool_enc = pr_pool_enc;
  assign cfg_err_vector = err_vector;
  assign cfg_err_enable = err_enable;

  // Table requests, the register port ahead of the command poll
  assign apb_ptab_write = csr_ptab_write_s1;
  assign apb_ptab_read = csr_ptab_read_s1;
  assign poll_go = run_busy && !run_wait_job && !run_is_wq && (run_op != CMD_OP_RELEASE) &&
                   (poll_timer == {POLL_W{1'b0}}) && !pending_poll && !apb_ptab_write && !apb_ptab_read;

  assign ptab_req = apb_ptab_write || apb_ptab_read || poll_go;
  assign ptab_write = apb_ptab_write;
  assign ptab_row = (apb_ptab_write || apb_ptab_read) ? stage_row : run_index;
  assign ptab_wvalid = stage_valid;
  assign ptab_wpasid = stage_pasid;
  assign ptab_wenable = stage_enable;
  assign ptab_wpriv = stage_priv;
  assign ptab_wopc = stage_opc;
  assign ptab_wwqmask = stage_wqmask;
  assign ptab_wquota = stage_quota;

  // Keep the staging registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_row <= {HANDLE_W{1'b0}};
      stage_valid <= 1'b0;
      stage_pasid <= {PASID_W{1'b0}};
      stage_enable <= 1'b0;
      stage_priv <= 1'b0;
      stage_opc <= 8'd0;
      stage_wqmask <= {WQ_NUM{1'b0}};
      stage_quota <= {PTAB_QUOTA_W{1'b0}};
      stage_count <= {PTAB_QUOTA_W{1'b0}};
      stage_refused <= 1'b0;
      pending_write <= 1'b0;
      pending_read <= 1'b0;
      pending_poll <= 1'b0;
    end else begin
      if (write_go && write_in_main_space) begin
        case (write_offset)
          REG_PTAB_ROW: stage_row <= csr_wdata_s1[PTAB_ROW_W-1:0];
          REG_PTAB_PASID: begin
            stage_pasid <= csr_wdata_s1[PASID_W-1:0];
            stage_valid <= csr_wdata_s1[PTAB_PASID_VALID];
          end
          REG_PTAB_CTRL: begin
            stage_enable <= csr_wdata_s1[PTAB_CTRL_ENABLE];
            stage_priv <= csr_wdata_s1[PTAB_CTRL_PRIV];
            stage_opc <= csr_wdata_s1[PTAB_CTRL_OPC_LSB+:8];
            stage_wqmask <= csr_wdata_s1[PTAB_CTRL_WQMASK_LSB+:WQ_NUM];
          end
          REG_PTAB_QUOTA: stage_quota <= csr_wdata_s1[PTAB_QUOTA_LSB+:PTAB_QUOTA_W];
          default: ;
        endcase
      end

      pending_write <= apb_ptab_write;
      pending_read  <= apb_ptab_read;
      pending_poll  <= poll_go;

      if (ptab_ack && pending_write) stage_refused <= ptab_refused;
      if (ptab_ack && pending_read) begin
        stage_valid <= ptab_rvalid;
        stage_pasid <= ptab_rpasid;
        stage_enable <= ptab_renable;
        stage_priv <= ptab_rpriv;
        stage_opc <= ptab_ropc;
        stage_wqmask <= ptab_rwqmask;
        stage_quota <= ptab_rquota;
        stage_count <= ptab_rcount;
      end
    end
  end

  // Run commands until the target has nothing outstanding
  assign run_depth = wq_depth[run_index[WQ_W-1:0]*WQ_DEPTH_W+:WQ_DEPTH_W];
  assign queue_idle = run_is_wq ? (run_depth == {WQ_DEPTH_W{1'b0}}) : row_idle;
  assign target_quiet = !cmd_busy && queue_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
      cmd_op <= CMD_OP_NONE;
      cmd_is_wq <= 1'b0;
      cmd_index <= {HANDLE_W{1'b0}};
      run_busy <= 1'b0;
      run_done <= 1'b0;
      run_wait_job <= 1'b0;
      run_is_wq <= 1'b0;
      run_index <= {HANDLE_W{1'b0}};
      run_op <= CMD_OP_NONE;
      row_idle <= 1'b0;
      poll_timer <= {POLL_W{1'b0}};
      quiet_count <= {QUIET_W{1'b0}};
    end else begin
      cmd_valid <= 1'b0;
      if (write_go && write_in_main_space && (write_offset == REG_CMD)) begin
        cmd_valid <= 1'b1;
        cmd_op <= csr_wdata_s1[CMD_OP_LSB+:CMD_OP_W];
        cmd_is_wq <= csr_wdata_s1[CMD_TARGET];
        cmd_index <= csr_wdata_s1[CMD_INDEX_LSB+:CMD_INDEX_W];
        run_busy <= 1'b1;
        run_done <= 1'b0;
        run_wait_job <= 1'b1;
        run_is_wq <= csr_wdata_s1[CMD_TARGET];
        run_index <= csr_wdata_s1[CMD_INDEX_LSB+:CMD_INDEX_W];
        run_op <= csr_wdata_s1[CMD_OP_LSB+:CMD_OP_W];
        row_idle <= 1'b0;
        poll_timer <= {POLL_W{1'b0}};
        quiet_count <= {QUIET_W{1'b0}};
      end else if (run_busy) begin
        if (cmd_done) run_wait_job <= 1'b0;
        if (poll_go || (poll_timer != {POLL_W{1'b0}})) poll_timer <= poll_timer + 1'b1;
        if (ptab_ack && pending_poll) row_idle <= (ptab_rcount == {PTAB_QUOTA_W{1'b0}});

        // Ask for four quiet cycles in a row, because a job can leave the
        // queue count a cycle or two before it shows on the dispatch port.
        if (!run_wait_job && target_quiet) quiet_count <= quiet_count + 1'b1;
        else quiet_count <= {QUIET_W{1'b0}};
        if (!run_wait_job && ((run_op == CMD_OP_RELEASE) || (run_op == CMD_OP_NONE) ||
                              (target_quiet && (&quiet_count)))) begin
          run_busy <= 1'b0;
          run_done <= 1'b1;
        end
      end
    end
  end

  // Register the portal's events
  // They come late from the portal's decision, so they are counted and
  // logged one cycle after it. The job unit's log pushes take the same
  // register stage, so that a portal entry still goes ahead of a job entry
  // from the same cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_accept_s1 <= 1'b0;
      csr_retry_s1 <= 1'b0;
      csr_malformed_s1 <= 1'b0;
      csr_drop_s1 <= 1'b0;
      csr_plog_valid_s1 <= 1'b0;
      csr_jlog_valid_s1 <= 1'b0;
      csr_pr_sent_s1 <= 1'b0;
      csr_pr_failed_s1 <= 1'b0;
      csr_prlog_valid_s1 <= 1'b0;
    end else begin
      csr_accept_s1 <= ev_accept;
      csr_retry_s1 <= ev_retry;
      csr_malformed_s1 <= ev_malformed;
      csr_drop_s1 <= ev_drop;
      csr_plog_valid_s1 <= plog_valid;
      csr_jlog_valid_s1 <= jlog_valid;
      csr_pr_sent_s1 <= stat_pr_sent;
      csr_pr_failed_s1 <= stat_pr_failed;
      csr_prlog_valid_s1 <= prlog_valid;
    end
  end

  always @(posedge clk) begin
    csr_plog_entry_s1 <= {plog_code, plog_reason, plog_wq, plog_pasid};
    csr_jlog_entry_s1 <= {jlog_code, jlog_reason, jlog_wq, jlog_pasid};
    csr_prlog_tag_s1 <= prlog_tag;
  end

  // Log a stray page response by its tag, with WQ and PASID 0
  assign prlog_entry = {
    LOG_PR_STRAY, csr_prlog_tag_s1, {WQ_W{1'b0}}, {PASID_W{1'b0}}
  };

  // Count events
  always @(*) begin
    for (s = 0; s < STAT_NUM; s = s + 1) stat_step[s] = 32'd0;
    stat_step[ST_ACCEPTED][0] = csr_accept_s1;
    stat_step[ST_RETRIED][0] = csr_retry_s1;
    stat_step[ST_MALFORMED][0] = csr_malformed_s1;
    stat_step[ST_DROPPED][0] = csr_drop_s1;
    stat_step[ST_COMPLETED][0] = ev_record;
    stat_step[ST_DESC_ERRORS][0] = ev_record && (ev_status == ST_DESC_ERROR);
    stat_step[ST_FAULTS][0] = ev_record && ((ev_status == ST_FAULT) || (ev_status == ST_BUS_ERROR));
    stat_step[ST_ABORTS][0] = ev_record && (ev_status == ST_ABORTED);
    if (ev_record) stat_step[ST_HALF_ITERS][HI_W-1:0] = ev_half_iters;
    stat_step[ST_PR_SENT][0] = csr_pr_sent_s1;
    stat_step[ST_PR_FAILED][0] = csr_pr_failed_s1;
  end

  // Clear on write, keeping the same cycle's events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < STAT_NUM; s = s + 1) stat[s] <= 32'd0;
    end else begin
      for (s = 0; s < STAT_NUM; s = s + 1) begin
        if (write_go && write_in_stat_space && (write_stat_sel == s[3:0])) stat[s] <= stat_step[s];
        else stat[s] <= stat[s] + stat_step[s];
      end
    end
  end

  // Count decoder pipeline starts and busy cycles, cleared the same way
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        stat_dec_jobs[p]   <= 32'd0;
        stat_dec_cycles[p] <= 32'd0;
      end
    end else begin
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (write_go && write_in_dec_space && !write_dec_busy_sel && (write_dec_sel == p[0]))
          stat_dec_jobs[p] <= {31'd0, stat_dec_start[p]};
        else stat_dec_jobs[p] <= stat_dec_jobs[p] + {31'd0, stat_dec_start[p]};
        if (write_go && write_in_dec_space && write_dec_busy_sel && (write_dec_sel == p[0]))
          stat_dec_cycles[p] <= {31'd0, stat_dec_busy[p]};
        else stat_dec_cycles[p] <= stat_dec_cycles[p] + {31'd0, stat_dec_busy[p]};
      end
    end
  end

  lgz_csr_errlog #(
      .ENTRY_W(LOG_W)
  ) u_errlog (
      .clk         (clk),
      .rst_n       (rst_n),
      .first_valid (csr_plog_valid_s1),
      .first_entry (csr_plog_entry_s1),
      .second_valid(csr_jlog_valid_s1),
      .second_entry(csr_jlog_entry_s1),
      .third_valid (csr_prlog_valid_s1),
      .third_entry (prlog_entry),
      .pop         (write_go && write_in_main_space && (write_offset == REG_ERRLOG_POP)),
      .count       (log_count),
      .overflow    (log_overflow),
      .head_entry  (log_head)
  );

endmodule

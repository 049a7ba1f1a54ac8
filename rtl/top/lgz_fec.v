// Legazpi-FEC top level

module lgz_fec (
  clk,
  rst_n,
  s_awvalid,
  s_awready,
  s_awid,
  s_awaddr,
  s_awlen,
  s_awsize,
  s_awburst,
  s_awuser,
  s_wvalid,
  s_wready,
  s_wdata,
  s_wstrb,
  s_wlast,
  s_bvalid,
  s_bready,
  s_bid,
  s_bresp,
  s_buser,
  s_arvalid,
  s_arready,
  s_arid,
  s_araddr,
  s_arlen,
  s_arsize,
  s_arburst,
  s_rvalid,
  s_rready,
  s_rid,
  s_rdata,
  s_rresp,
  s_rlast,
  m_awvalid,
  m_awready,
  m_awid,
  m_awaddr,
  m_awlen,
  m_awsize,
  m_awburst,
  m_awuser,
  m_wvalid,
  m_wready,
  m_wdata,
  m_wstrb,
  m_wlast,
  m_bvalid,
  m_bready,
  m_bid,
  m_bresp,
  m_arvalid,
  m_arready,
  m_arid,
  m_araddr,
  m_arlen,
  m_arsize,
  m_arburst,
  m_aruser,
  m_rvalid,
  m_rready,
  m_rid,
  m_rdata,
  m_rresp,
  m_rlast,
  xreq_valid,
  xreq_ready,
  xreq_tag,
  xreq_pasid,
  xreq_priv,
  xreq_vpn,
  xcpl_valid,
  xcpl_ready,
  xcpl_tag,
  xcpl_ok,
  xcpl_ppn,
  xcpl_size2m,
  xcpl_read,
  xcpl_write,
  inv_req_valid,
  inv_req_ready,
  inv_req_tag,
  inv_req_pasid,
  inv_req_all,
  inv_req_vpn_first,
  inv_req_vpn_last,
  inv_cpl_valid,
  inv_cpl_ready,
  inv_cpl_tag,
  irq_valid,
  irq_ready,
  irq_vector,
  irq_pasid,
  psel,
  penable,
  pwrite,
  paddr,
  pwdata,
  pstrb,
  pprot,
  pready,
  prdata,
  pslverr
);
  `include "lgz_params.vh"

  // Clock and reset
  input wire clk;
  input wire rst_n;

  // Portal slave
  input wire s_awvalid;
  output wire s_awready;
  input wire [PORTAL_ID_W-1:0] s_awid;
  input wire [PORTAL_ADDR_W-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  input wire [1:0] s_awburst;
  input wire [PORTAL_AWUSER_W-1:0] s_awuser;
  input wire s_wvalid;
  output wire s_wready;
  input wire [BEAT_W-1:0] s_wdata;
  input wire [STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  output wire s_bvalid;
  input wire s_bready;
  output wire [PORTAL_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;
  output wire s_buser;
  input wire s_arvalid;
  output wire s_arready;
  input wire [PORTAL_ID_W-1:0] s_arid;
  input wire [PORTAL_ADDR_W-1:0] s_araddr;
  input wire [7:0] s_arlen;
  input wire [2:0] s_arsize;
  input wire [1:0] s_arburst;
  output wire s_rvalid;
  input wire s_rready;
  output wire [PORTAL_ID_W-1:0] s_rid;
  output wire [BEAT_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;

  // Memory master
  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [ADDR_W-1:0] m_awaddr;
  output wire [7:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire [MEM_USER_W-1:0] m_awuser;
  output wire m_wvalid;
  input wire m_wready;
  output wire [BEAT_W-1:0] m_wdata;
  output wire [STRB_W-1:0] m_wstrb;
  output wire m_wlast;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [ADDR_W-1:0] m_araddr;
  output wire [7:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  output wire [MEM_USER_W-1:0] m_aruser;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [BEAT_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;

  // Translation streams
  output wire xreq_valid;
  input wire xreq_ready;
  output wire [XTAG_W-1:0] xreq_tag;
  output wire [PASID_W-1:0] xreq_pasid;
  output wire xreq_priv;
  output wire [VPN_W-1:0] xreq_vpn;
  input wire xcpl_valid;
  output wire xcpl_ready;
  input wire [XTAG_W-1:0] xcpl_tag;
  input wire xcpl_ok;
  input wire [VPN_W-1:0] xcpl_ppn;
  input wire xcpl_size2m;
  input wire xcpl_read;
  input wire xcpl_write;
  input wire inv_req_valid;
  output wire inv_req_ready;
  input wire [ITAG_W-1:0] inv_req_tag;
  input wire [PASID_W-1:0] inv_req_pasid;
  input wire inv_req_all;
  input wire [VPN_W-1:0] inv_req_vpn_first;
  input wire [VPN_W-1:0] inv_req_vpn_last;
  output wire inv_cpl_valid;
  input wire inv_cpl_ready;
  output wire [ITAG_W-1:0] inv_cpl_tag;

  // Interrupt messages
  output wire irq_valid;
  input wire irq_ready;
  output wire [VECTOR_W-1:0] irq_vector;
  output wire [PASID_W-1:0] irq_pasid;

  // Configuration
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire pready;
  output wire [31:0] prdata;
  output wire pslverr;

  // Synchronized reset
  wire rst_sync_n;

  // Portal to scheduler
  wire enq_valid;
  wire [WQ_W-1:0] enq_wq;
  wire [HANDLE_W-1:0] enq_handle;
  wire [PASID_W-1:0] enq_pasid;
  wire enq_priv;
  wire [DESC_W-1:0] enq_desc;
  wire deq_dec_valid;
  wire [WQ_W-1:0] deq_dec_wq;
  wire deq_enc_valid;
  wire [WQ_W-1:0] deq_enc_wq;

  // Scheduler to job unit
  wire dec_disp_valid;
  wire dec_disp_ready;
  wire [DESC_W-1:0] dec_disp_desc;
  wire [HANDLE_W-1:0] dec_disp_handle;
  wire [PASID_W-1:0] dec_disp_pasid;
  wire dec_disp_priv;
  wire [WQ_W-1:0] dec_disp_wq;
  wire enc_disp_valid;
  wire enc_disp_ready;
  wire [DESC_W-1:0] enc_disp_desc;
  wire [HANDLE_W-1:0] enc_disp_handle;
  wire [PASID_W-1:0] enc_disp_pasid;
  wire enc_disp_priv;
  wire [WQ_W-1:0] enc_disp_wq;

  // Job unit to portal
  wire ret_valid;
  wire [HANDLE_W-1:0] ret_handle;
  wire blk_valid;
  wire blk_is_wq;
  wire [HANDLE_W-1:0] blk_index;

  // Register configuration
  wire [WQ_NUM-1:0] cfg_wq_enable;
  wire [WQ_NUM-1:0] cfg_wq_engine;
  wire [WQ_NUM*10-1:0] cfg_wq_limit;
  wire [WQ_NUM*8-1:0] cfg_wq_weight;
  wire [WQ_NUM*24-1:0] cfg_wq_quantum;
  wire [15:0] cfg_salt_period;
  wire [VECTOR_W-1:0] cfg_err_vector;
  wire cfg_err_enable;
  wire [WQ_NUM*10-1:0] wq_depth;

  // Permission table access
  wire ptab_req;
  wire ptab_write;
  wire [HANDLE_W-1:0] ptab_row;
  wire ptab_wvalid;
  wire [PASID_W-1:0] ptab_wpasid;
  wire ptab_wenable;
  wire ptab_wpriv;
  wire [7:0] ptab_wopc;
  wire [7:0] ptab_wwqmask;
  wire [9:0] ptab_wquota;
  wire ptab_ack;
  wire ptab_refused;
  wire ptab_rvalid;
  wire [PASID_W-1:0] ptab_rpasid;
  wire ptab_renable;
  wire ptab_rpriv;
  wire [7:0] ptab_ropc;
  wire [7:0] ptab_rwqmask;
  wire [9:0] ptab_rquota;
  wire [9:0] ptab_rcount;

  // Events and error log
  wire ev_accept;
  wire ev_retry;
  wire ev_malformed;
  wire ev_drop;
  wire plog_valid;
  wire [7:0] plog_code;
  wire [3:0] plog_reason;
  wire [WQ_W-1:0] plog_wq;
  wire [PASID_W-1:0] plog_pasid;
  wire ev_record;
  wire [7:0] ev_status;
  wire [HI_W-1:0] ev_half_iters;
  wire jlog_valid;
  wire [7:0] jlog_code;
  wire [3:0] jlog_reason;
  wire [WQ_W-1:0] jlog_wq;
  wire [PASID_W-1:0] jlog_pasid;

  // Commands
  wire cmd_valid;
  wire [1:0] cmd_op;
  wire cmd_is_wq;
  wire [HANDLE_W-1:0] cmd_index;
  wire cmd_busy;
  wire cmd_done;
  wire init_done;

  // Job unit to rate dematcher
  wire rdm_start_valid;
  wire rdm_start_ready;
  wire [JOB_W-1:0] rdm_start_job;
  wire rdm_start_buf;
  wire [DESC_W-1:0] rdm_start_desc;
  wire [PASID_W-1:0] rdm_start_pasid;
  wire rdm_start_priv;
  wire rdm_done_valid;
  wire [JOB_W-1:0] rdm_done_job;
  wire [DMA_STATUS_W-1:0] rdm_done_status;
  wire [7:0] rdm_done_stream;
  wire [LEN_W-1:0] rdm_done_bytes;
  wire [ADDR_W-1:0] rdm_done_addr;
  wire rdm_cancel;
  wire [JOB_W-1:0] rdm_cancel_job;

  // Job unit to decoder core
  wire dec_start_valid;
  wire dec_start_ready;
  wire [JOB_W-1:0] dec_start_job;
  wire dec_start_buf;
  wire [DESC_W-1:0] dec_start_desc;
  wire [PASID_W-1:0] dec_start_pasid;
  wire dec_start_priv;
  wire dec_buf_free;
  wire dec_buf_free_idx;
  wire dec_done_valid;
  wire [JOB_W-1:0] dec_done_job;
  wire [DMA_STATUS_W-1:0] dec_done_status;
  wire [3:0] dec_done_flags;
  wire [HI_W-1:0] dec_done_half_iters;
  wire [31:0] dec_done_cycles;
  wire [LEN_W-1:0] dec_done_bytes;
  wire [ADDR_W-1:0] dec_done_addr;
  wire dec_cancel;
  wire [JOB_W-1:0] dec_cancel_job;

  // Input buffer writes
  wire inw_valid;
  wire inw_buf;
  wire [1:0] inw_sel;
  wire [ROW_W-1:0] inw_row;
  wire [255:0] inw_data;
  wire tail_valid;
  wire tail_buf;
  wire [95:0] tail_data;

  // DMA client: rate dematcher input
  wire rin_cmd_valid;
  wire rin_cmd_ready;
  wire [PASID_W-1:0] rin_cmd_pasid;
  wire rin_cmd_priv;
  wire [ADDR_W-1:0] rin_cmd_addr;
  wire [LEN_W-1:0] rin_cmd_len;
  wire rin_rd_valid;
  wire rin_rd_ready;
  wire [BEAT_W-1:0] rin_rd_data;
  wire rin_rd_last;
  wire rin_done_valid;
  wire [DMA_STATUS_W-1:0] rin_done_status;
  wire [LEN_W-1:0] rin_done_bytes;
  wire [ADDR_W-1:0] rin_done_addr;
  wire rin_cancel;

  // DMA client: HARQ read
  wire hrd_cmd_valid;
  wire hrd_cmd_ready;
  wire [PASID_W-1:0] hrd_cmd_pasid;
  wire hrd_cmd_priv;
  wire [ADDR_W-1:0] hrd_cmd_addr;
  wire [LEN_W-1:0] hrd_cmd_len;
  wire hrd_rd_valid;
  wire hrd_rd_ready;
  wire [BEAT_W-1:0] hrd_rd_data;
  wire hrd_rd_last;
  wire hrd_done_valid;
  wire [DMA_STATUS_W-1:0] hrd_done_status;
  wire [LEN_W-1:0] hrd_done_bytes;
  wire [ADDR_W-1:0] hrd_done_addr;
  wire hrd_cancel;

  // DMA client: HARQ write
  wire hwr_cmd_valid;
  wire hwr_cmd_ready;
  wire [PASID_W-1:0] hwr_cmd_pasid;
  wire hwr_cmd_priv;
  wire [ADDR_W-1:0] hwr_cmd_addr;
  wire [LEN_W-1:0] hwr_cmd_len;
  wire hwr_wr_valid;
  wire hwr_wr_ready;
  wire [BEAT_W-1:0] hwr_wr_data;
  wire hwr_done_valid;
  wire [DMA_STATUS_W-1:0] hwr_done_status;
  wire [LEN_W-1:0] hwr_done_bytes;
  wire [ADDR_W-1:0] hwr_done_addr;
  wire hwr_cancel;

  // DMA client: decoder output
  wire owr_cmd_valid;
  wire owr_cmd_ready;
  wire [PASID_W-1:0] owr_cmd_pasid;
  wire owr_cmd_priv;
  wire [ADDR_W-1:0] owr_cmd_addr;
  wire [LEN_W-1:0] owr_cmd_len;
  wire owr_wr_valid;
  wire owr_wr_ready;
  wire [BEAT_W-1:0] owr_wr_data;
  wire owr_done_valid;
  wire [DMA_STATUS_W-1:0] owr_done_status;
  wire [LEN_W-1:0] owr_done_bytes;
  wire [ADDR_W-1:0] owr_done_addr;
  wire owr_cancel;

  // DMA client: completion records
  wire rec_cmd_valid;
  wire rec_cmd_ready;
  wire [PASID_W-1:0] rec_cmd_pasid;
  wire rec_cmd_priv;
  wire [ADDR_W-1:0] rec_cmd_addr;
  wire [LEN_W-1:0] rec_cmd_len;
  wire rec_wr_valid;
  wire rec_wr_ready;
  wire [BEAT_W-1:0] rec_wr_data;
  wire rec_done_valid;
  wire [DMA_STATUS_W-1:0] rec_done_status;
  wire [LEN_W-1:0] rec_done_bytes;
  wire [ADDR_W-1:0] rec_done_addr;
  wire rec_cancel;

  // Job unit to encoder
  wire enc_start_valid;
  wire enc_start_ready;
  wire [JOB_W-1:0] enc_start_job;
  wire [DESC_W-1:0] enc_start_desc;
  wire [PASID_W-1:0] enc_start_pasid;
  wire enc_start_priv;
  wire enc_done_valid;
  wire [JOB_W-1:0] enc_done_job;
  wire [DMA_STATUS_W-1:0] enc_done_status;
  wire [7:0] enc_done_stream;
  wire [31:0] enc_done_cycles;
  wire [LEN_W-1:0] enc_done_bytes;
  wire [ADDR_W-1:0] enc_done_addr;
  wire enc_cancel;
  wire [JOB_W-1:0] enc_cancel_job;

  // DMA client: encoder input
  wire erd_cmd_valid;
  wire erd_cmd_ready;
  wire [PASID_W-1:0] erd_cmd_pasid;
  wire erd_cmd_priv;
  wire [ADDR_W-1:0] erd_cmd_addr;
  wire [LEN_W-1:0] erd_cmd_len;
  wire erd_rd_valid;
  wire erd_rd_ready;
  wire [BEAT_W-1:0] erd_rd_data;
  wire erd_rd_last;
  wire erd_done_valid;
  wire [DMA_STATUS_W-1:0] erd_done_status;
  wire [LEN_W-1:0] erd_done_bytes;
  wire [ADDR_W-1:0] erd_done_addr;
  wire erd_cancel;

  // DMA client: encoder output
  wire ewr_cmd_valid;
  wire ewr_cmd_ready;
  wire [PASID_W-1:0] ewr_cmd_pasid;
  wire ewr_cmd_priv;
  wire [ADDR_W-1:0] ewr_cmd_addr;
  wire [LEN_W-1:0] ewr_cmd_len;
  wire ewr_wr_valid;
  wire ewr_wr_ready;
  wire [BEAT_W-1:0] ewr_wr_data;
  wire ewr_done_valid;
  wire [DMA_STATUS_W-1:0] ewr_done_status;
  wire [LEN_W-1:0] ewr_done_bytes;
  wire [ADDR_W-1:0] ewr_done_addr;
  wire ewr_cancel;

  // Synchronize the reset release
  lgz_rst_sync u_rst_sync (
    .clk      (clk),
    .rst_n_in (rst_n),
    .rst_n_out(rst_sync_n)
  );

  // Portal
  lgz_portal u_portal (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .s_awvalid    (s_awvalid),
    .s_awready    (s_awready),
    .s_awid       (s_awid),
    .s_awaddr     (s_awaddr),
    .s_awlen      (s_awlen),
    .s_awsize     (s_awsize),
    .s_awburst    (s_awburst),
    .s_awuser     (s_awuser),
    .s_wvalid     (s_wvalid),
    .s_wready     (s_wready),
    .s_wdata      (s_wdata),
    .s_wstrb      (s_wstrb),
    .s_wlast      (s_wlast),
    .s_bvalid     (s_bvalid),
    .s_bready     (s_bready),
    .s_bid        (s_bid),
    .s_bresp      (s_bresp),
    .s_buser      (s_buser),
    .s_arvalid    (s_arvalid),
    .s_arready    (s_arready),
    .s_arid       (s_arid),
    .s_araddr     (s_araddr),
    .s_arlen      (s_arlen),
    .s_arsize     (s_arsize),
    .s_arburst    (s_arburst),
    .s_rvalid     (s_rvalid),
    .s_rready     (s_rready),
    .s_rid        (s_rid),
    .s_rdata      (s_rdata),
    .s_rresp      (s_rresp),
    .s_rlast      (s_rlast),
    .cfg_wq_enable(cfg_wq_enable),
    .cfg_wq_engine(cfg_wq_engine),
    .cfg_wq_limit (cfg_wq_limit),
    .ptab_req     (ptab_req),
    .ptab_write   (ptab_write),
    .ptab_row     (ptab_row),
    .ptab_wvalid  (ptab_wvalid),
    .ptab_wpasid  (ptab_wpasid),
    .ptab_wenable (ptab_wenable),
    .ptab_wpriv   (ptab_wpriv),
    .ptab_wopc    (ptab_wopc),
    .ptab_wwqmask (ptab_wwqmask),
    .ptab_wquota  (ptab_wquota),
    .ptab_ack     (ptab_ack),
    .ptab_refused (ptab_refused),
    .ptab_rvalid  (ptab_rvalid),
    .ptab_rpasid  (ptab_rpasid),
    .ptab_renable (ptab_renable),
    .ptab_rpriv   (ptab_rpriv),
    .ptab_ropc    (ptab_ropc),
    .ptab_rwqmask (ptab_rwqmask),
    .ptab_rquota  (ptab_rquota),
    .ptab_rcount  (ptab_rcount),
    .wq_depth     (wq_depth),
    .enq_valid    (enq_valid),
    .enq_wq       (enq_wq),
    .enq_handle   (enq_handle),
    .enq_pasid    (enq_pasid),
    .enq_priv     (enq_priv),
    .enq_desc     (enq_desc),
    .deq_dec_valid(deq_dec_valid),
    .deq_dec_wq   (deq_dec_wq),
    .deq_enc_valid(deq_enc_valid),
    .deq_enc_wq   (deq_enc_wq),
    .ret_valid    (ret_valid),
    .ret_handle   (ret_handle),
    .blk_valid    (blk_valid),
    .blk_is_wq    (blk_is_wq),
    .blk_index    (blk_index),
    .ev_accept    (ev_accept),
    .ev_retry     (ev_retry),
    .ev_malformed (ev_malformed),
    .ev_drop      (ev_drop),
    .plog_valid   (plog_valid),
    .plog_code    (plog_code),
    .plog_reason  (plog_reason),
    .plog_wq      (plog_wq),
    .plog_pasid   (plog_pasid)
  );

  // Fair queue
  lgz_sfq u_sfq (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .enq_valid      (enq_valid),
    .enq_wq         (enq_wq),
    .enq_handle     (enq_handle),
    .enq_pasid      (enq_pasid),
    .enq_priv       (enq_priv),
    .enq_desc       (enq_desc),
    .deq_dec_valid  (deq_dec_valid),
    .deq_dec_wq     (deq_dec_wq),
    .deq_enc_valid  (deq_enc_valid),
    .deq_enc_wq     (deq_enc_wq),
    .dec_disp_valid (dec_disp_valid),
    .dec_disp_ready (dec_disp_ready),
    .dec_disp_desc  (dec_disp_desc),
    .dec_disp_handle(dec_disp_handle),
    .dec_disp_pasid (dec_disp_pasid),
    .dec_disp_priv  (dec_disp_priv),
    .dec_disp_wq    (dec_disp_wq),
    .enc_disp_valid (enc_disp_valid),
    .enc_disp_ready (enc_disp_ready),
    .enc_disp_desc  (enc_disp_desc),
    .enc_disp_handle(enc_disp_handle),
    .enc_disp_pasid (enc_disp_pasid),
    .enc_disp_priv  (enc_disp_priv),
    .enc_disp_wq    (enc_disp_wq),
    .cfg_wq_engine  (cfg_wq_engine),
    .cfg_wq_weight  (cfg_wq_weight),
    .cfg_wq_quantum (cfg_wq_quantum),
    .cfg_salt_period(cfg_salt_period)
  );

  // Job unit
  lgz_job u_job (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .dec_disp_valid     (dec_disp_valid),
    .dec_disp_ready     (dec_disp_ready),
    .dec_disp_desc      (dec_disp_desc),
    .dec_disp_handle    (dec_disp_handle),
    .dec_disp_pasid     (dec_disp_pasid),
    .dec_disp_priv      (dec_disp_priv),
    .dec_disp_wq        (dec_disp_wq),
    .enc_disp_valid     (enc_disp_valid),
    .enc_disp_ready     (enc_disp_ready),
    .enc_disp_desc      (enc_disp_desc),
    .enc_disp_handle    (enc_disp_handle),
    .enc_disp_pasid     (enc_disp_pasid),
    .enc_disp_priv      (enc_disp_priv),
    .enc_disp_wq        (enc_disp_wq),
    .ret_valid          (ret_valid),
    .ret_handle         (ret_handle),
    .blk_valid          (blk_valid),
    .blk_is_wq          (blk_is_wq),
    .blk_index          (blk_index),
    .cmd_valid          (cmd_valid),
    .cmd_op             (cmd_op),
    .cmd_is_wq          (cmd_is_wq),
    .cmd_index          (cmd_index),
    .cmd_busy           (cmd_busy),
    .cmd_done           (cmd_done),
    .cfg_err_vector     (cfg_err_vector),
    .cfg_err_enable     (cfg_err_enable),
    .ev_record          (ev_record),
    .ev_status          (ev_status),
    .ev_half_iters      (ev_half_iters),
    .jlog_valid         (jlog_valid),
    .jlog_code          (jlog_code),
    .jlog_reason        (jlog_reason),
    .jlog_wq            (jlog_wq),
    .jlog_pasid         (jlog_pasid),
    .rdm_start_valid    (rdm_start_valid),
    .rdm_start_ready    (rdm_start_ready),
    .rdm_start_job      (rdm_start_job),
    .rdm_start_buf      (rdm_start_buf),
    .rdm_start_desc     (rdm_start_desc),
    .rdm_start_pasid    (rdm_start_pasid),
    .rdm_start_priv     (rdm_start_priv),
    .rdm_done_valid     (rdm_done_valid),
    .rdm_done_job       (rdm_done_job),
    .rdm_done_status    (rdm_done_status),
    .rdm_done_stream    (rdm_done_stream),
    .rdm_done_bytes     (rdm_done_bytes),
    .rdm_done_addr      (rdm_done_addr),
    .rdm_cancel         (rdm_cancel),
    .rdm_cancel_job     (rdm_cancel_job),
    .dec_start_valid    (dec_start_valid),
    .dec_start_ready    (dec_start_ready),
    .dec_start_job      (dec_start_job),
    .dec_start_buf      (dec_start_buf),
    .dec_start_desc     (dec_start_desc),
    .dec_start_pasid    (dec_start_pasid),
    .dec_start_priv     (dec_start_priv),
    .dec_buf_free       (dec_buf_free),
    .dec_buf_free_idx   (dec_buf_free_idx),
    .dec_done_valid     (dec_done_valid),
    .dec_done_job       (dec_done_job),
    .dec_done_status    (dec_done_status),
    .dec_done_flags     (dec_done_flags),
    .dec_done_half_iters(dec_done_half_iters),
    .dec_done_cycles    (dec_done_cycles),
    .dec_done_bytes     (dec_done_bytes),
    .dec_done_addr      (dec_done_addr),
    .dec_cancel         (dec_cancel),
    .dec_cancel_job     (dec_cancel_job),
    .enc_start_valid    (enc_start_valid),
    .enc_start_ready    (enc_start_ready),
    .enc_start_job      (enc_start_job),
    .enc_start_desc     (enc_start_desc),
    .enc_start_pasid    (enc_start_pasid),
    .enc_start_priv     (enc_start_priv),
    .enc_done_valid     (enc_done_valid),
    .enc_done_job       (enc_done_job),
    .enc_done_status    (enc_done_status),
    .enc_done_stream    (enc_done_stream),
    .enc_done_cycles    (enc_done_cycles),
    .enc_done_bytes     (enc_done_bytes),
    .enc_done_addr      (enc_done_addr),
    .enc_cancel         (enc_cancel),
    .enc_cancel_job     (enc_cancel_job),
    .rec_cmd_valid      (rec_cmd_valid),
    .rec_cmd_ready      (rec_cmd_ready),
    .rec_cmd_pasid      (rec_cmd_pasid),
    .rec_cmd_priv       (rec_cmd_priv),
    .rec_cmd_addr       (rec_cmd_addr),
    .rec_cmd_len        (rec_cmd_len),
    .rec_wr_valid       (rec_wr_valid),
    .rec_wr_ready       (rec_wr_ready),
    .rec_wr_data        (rec_wr_data),
    .rec_done_valid     (rec_done_valid),
    .rec_done_status    (rec_done_status),
    .rec_done_bytes     (rec_done_bytes),
    .rec_done_addr      (rec_done_addr),
    .rec_cancel         (rec_cancel),
    .irq_valid          (irq_valid),
    .irq_ready          (irq_ready),
    .irq_vector         (irq_vector),
    .irq_pasid          (irq_pasid)
  );

  // Registers
  lgz_csr #(
    .ENCODER(1)
  ) u_csr (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pprot          (pprot),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .cfg_wq_enable  (cfg_wq_enable),
    .cfg_wq_engine  (cfg_wq_engine),
    .cfg_wq_limit   (cfg_wq_limit),
    .cfg_wq_weight  (cfg_wq_weight),
    .cfg_wq_quantum (cfg_wq_quantum),
    .cfg_salt_period(cfg_salt_period),
    .cfg_err_vector (cfg_err_vector),
    .cfg_err_enable (cfg_err_enable),
    .wq_depth       (wq_depth),
    .ptab_req       (ptab_req),
    .ptab_write     (ptab_write),
    .ptab_row       (ptab_row),
    .ptab_wvalid    (ptab_wvalid),
    .ptab_wpasid    (ptab_wpasid),
    .ptab_wenable   (ptab_wenable),
    .ptab_wpriv     (ptab_wpriv),
    .ptab_wopc      (ptab_wopc),
    .ptab_wwqmask   (ptab_wwqmask),
    .ptab_wquota    (ptab_wquota),
    .ptab_ack       (ptab_ack),
    .ptab_refused   (ptab_refused),
    .ptab_rvalid    (ptab_rvalid),
    .ptab_rpasid    (ptab_rpasid),
    .ptab_renable   (ptab_renable),
    .ptab_rpriv     (ptab_rpriv),
    .ptab_ropc      (ptab_ropc),
    .ptab_rwqmask   (ptab_rwqmask),
    .ptab_rquota    (ptab_rquota),
    .ptab_rcount    (ptab_rcount),
    .ev_accept      (ev_accept),
    .ev_retry       (ev_retry),
    .ev_malformed   (ev_malformed),
    .ev_drop        (ev_drop),
    .plog_valid     (plog_valid),
    .plog_code      (plog_code),
    .plog_reason    (plog_reason),
    .plog_wq        (plog_wq),
    .plog_pasid     (plog_pasid),
    .ev_record      (ev_record),
    .ev_status      (ev_status),
    .ev_half_iters  (ev_half_iters),
    .jlog_valid     (jlog_valid),
    .jlog_code      (jlog_code),
    .jlog_reason    (jlog_reason),
    .jlog_wq        (jlog_wq),
    .jlog_pasid     (jlog_pasid),
    .cmd_valid      (cmd_valid),
    .cmd_op         (cmd_op),
    .cmd_is_wq      (cmd_is_wq),
    .cmd_index      (cmd_index),
    .cmd_busy       (cmd_busy),
    .cmd_done       (cmd_done),
    .init_done      (init_done)
  );

  // Rate dematcher
  lgz_rdm u_rdm (
    .clk            (clk),
    .rst_n          (rst_sync_n),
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
    .rdm_done_stream(rdm_done_stream),
    .rdm_done_bytes (rdm_done_bytes),
    .rdm_done_addr  (rdm_done_addr),
    .rdm_cancel     (rdm_cancel),
    .rdm_cancel_job (rdm_cancel_job),
    .init_done      (init_done),
    .inw_valid      (inw_valid),
    .inw_buf        (inw_buf),
    .inw_sel        (inw_sel),
    .inw_row        (inw_row),
    .inw_data       (inw_data),
    .tail_valid     (tail_valid),
    .tail_buf       (tail_buf),
    .tail_data      (tail_data),
    .rin_cmd_valid  (rin_cmd_valid),
    .rin_cmd_ready  (rin_cmd_ready),
    .rin_cmd_pasid  (rin_cmd_pasid),
    .rin_cmd_priv   (rin_cmd_priv),
    .rin_cmd_addr   (rin_cmd_addr),
    .rin_cmd_len    (rin_cmd_len),
    .rin_rd_valid   (rin_rd_valid),
    .rin_rd_ready   (rin_rd_ready),
    .rin_rd_data    (rin_rd_data),
    .rin_rd_last    (rin_rd_last),
    .rin_done_valid (rin_done_valid),
    .rin_done_status(rin_done_status),
    .rin_done_bytes (rin_done_bytes),
    .rin_done_addr  (rin_done_addr),
    .rin_cancel     (rin_cancel),
    .hrd_cmd_valid  (hrd_cmd_valid),
    .hrd_cmd_ready  (hrd_cmd_ready),
    .hrd_cmd_pasid  (hrd_cmd_pasid),
    .hrd_cmd_priv   (hrd_cmd_priv),
    .hrd_cmd_addr   (hrd_cmd_addr),
    .hrd_cmd_len    (hrd_cmd_len),
    .hrd_rd_valid   (hrd_rd_valid),
    .hrd_rd_ready   (hrd_rd_ready),
    .hrd_rd_data    (hrd_rd_data),
    .hrd_rd_last    (hrd_rd_last),
    .hrd_done_valid (hrd_done_valid),
    .hrd_done_status(hrd_done_status),
    .hrd_done_bytes (hrd_done_bytes),
    .hrd_done_addr  (hrd_done_addr),
    .hrd_cancel     (hrd_cancel),
    .hwr_cmd_valid  (hwr_cmd_valid),
    .hwr_cmd_ready  (hwr_cmd_ready),
    .hwr_cmd_pasid  (hwr_cmd_pasid),
    .hwr_cmd_priv   (hwr_cmd_priv),
    .hwr_cmd_addr   (hwr_cmd_addr),
    .hwr_cmd_len    (hwr_cmd_len),
    .hwr_wr_valid   (hwr_wr_valid),
    .hwr_wr_ready   (hwr_wr_ready),
    .hwr_wr_data    (hwr_wr_data),
    .hwr_done_valid (hwr_done_valid),
    .hwr_done_status(hwr_done_status),
    .hwr_done_bytes (hwr_done_bytes),
    .hwr_done_addr  (hwr_done_addr),
    .hwr_cancel     (hwr_cancel)
  );

  // Decoder core
  lgz_dec u_dec (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .dec_start_valid    (dec_start_valid),
    .dec_start_ready    (dec_start_ready),
    .dec_start_job      (dec_start_job),
    .dec_start_buf      (dec_start_buf),
    .dec_start_desc     (dec_start_desc),
    .dec_start_pasid    (dec_start_pasid),
    .dec_start_priv     (dec_start_priv),
    .dec_buf_free       (dec_buf_free),
    .dec_buf_free_idx   (dec_buf_free_idx),
    .dec_done_valid     (dec_done_valid),
    .dec_done_job       (dec_done_job),
    .dec_done_status    (dec_done_status),
    .dec_done_flags     (dec_done_flags),
    .dec_done_half_iters(dec_done_half_iters),
    .dec_done_cycles    (dec_done_cycles),
    .dec_done_bytes     (dec_done_bytes),
    .dec_done_addr      (dec_done_addr),
    .dec_cancel         (dec_cancel),
    .dec_cancel_job     (dec_cancel_job),
    .prep_valid         (rdm_start_valid),
    .prep_ready         (rdm_start_ready),
    .prep_buf           (rdm_start_buf),
    .prep_desc          (rdm_start_desc),
    .inw_valid          (inw_valid),
    .inw_buf            (inw_buf),
    .inw_sel            (inw_sel),
    .inw_row            (inw_row),
    .inw_data           (inw_data),
    .tail_valid         (tail_valid),
    .tail_buf           (tail_buf),
    .tail_data          (tail_data),
    .owr_cmd_valid      (owr_cmd_valid),
    .owr_cmd_ready      (owr_cmd_ready),
    .owr_cmd_pasid      (owr_cmd_pasid),
    .owr_cmd_priv       (owr_cmd_priv),
    .owr_cmd_addr       (owr_cmd_addr),
    .owr_cmd_len        (owr_cmd_len),
    .owr_wr_valid       (owr_wr_valid),
    .owr_wr_ready       (owr_wr_ready),
    .owr_wr_data        (owr_wr_data),
    .owr_done_valid     (owr_done_valid),
    .owr_done_status    (owr_done_status),
    .owr_done_bytes     (owr_done_bytes),
    .owr_done_addr      (owr_done_addr),
    .owr_cancel         (owr_cancel)
  );

  // Encoder
  lgz_enc u_enc (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .enc_start_valid(enc_start_valid),
    .enc_start_ready(enc_start_ready),
    .enc_start_job  (enc_start_job),
    .enc_start_desc (enc_start_desc),
    .enc_start_pasid(enc_start_pasid),
    .enc_start_priv (enc_start_priv),
    .enc_done_valid (enc_done_valid),
    .enc_done_job   (enc_done_job),
    .enc_done_status(enc_done_status),
    .enc_done_stream(enc_done_stream),
    .enc_done_cycles(enc_done_cycles),
    .enc_done_bytes (enc_done_bytes),
    .enc_done_addr  (enc_done_addr),
    .enc_cancel     (enc_cancel),
    .enc_cancel_job (enc_cancel_job),
    .erd_cmd_valid  (erd_cmd_valid),
    .erd_cmd_ready  (erd_cmd_ready),
    .erd_cmd_pasid  (erd_cmd_pasid),
    .erd_cmd_priv   (erd_cmd_priv),
    .erd_cmd_addr   (erd_cmd_addr),
    .erd_cmd_len    (erd_cmd_len),
    .erd_rd_valid   (erd_rd_valid),
    .erd_rd_ready   (erd_rd_ready),
    .erd_rd_data    (erd_rd_data),
    .erd_rd_last    (erd_rd_last),
    .erd_done_valid (erd_done_valid),
    .erd_done_status(erd_done_status),
    .erd_done_bytes (erd_done_bytes),
    .erd_done_addr  (erd_done_addr),
    .erd_cancel     (erd_cancel),
    .ewr_cmd_valid  (ewr_cmd_valid),
    .ewr_cmd_ready  (ewr_cmd_ready),
    .ewr_cmd_pasid  (ewr_cmd_pasid),
    .ewr_cmd_priv   (ewr_cmd_priv),
    .ewr_cmd_addr   (ewr_cmd_addr),
    .ewr_cmd_len    (ewr_cmd_len),
    .ewr_wr_valid   (ewr_wr_valid),
    .ewr_wr_ready   (ewr_wr_ready),
    .ewr_wr_data    (ewr_wr_data),
    .ewr_done_valid (ewr_done_valid),
    .ewr_done_status(ewr_done_status),
    .ewr_done_bytes (ewr_done_bytes),
    .ewr_done_addr  (ewr_done_addr),
    .ewr_cancel     (ewr_cancel)
  );

  // Memory path
  lgz_dma u_dma (
    .clk              (clk),
    .rst_n            (rst_sync_n),
    .m_awvalid        (m_awvalid),
    .m_awready        (m_awready),
    .m_awid           (m_awid),
    .m_awaddr         (m_awaddr),
    .m_awlen          (m_awlen),
    .m_awsize         (m_awsize),
    .m_awburst        (m_awburst),
    .m_awuser         (m_awuser),
    .m_wvalid         (m_wvalid),
    .m_wready         (m_wready),
    .m_wdata          (m_wdata),
    .m_wstrb          (m_wstrb),
    .m_wlast          (m_wlast),
    .m_bvalid         (m_bvalid),
    .m_bready         (m_bready),
    .m_bid            (m_bid),
    .m_bresp          (m_bresp),
    .m_arvalid        (m_arvalid),
    .m_arready        (m_arready),
    .m_arid           (m_arid),
    .m_araddr         (m_araddr),
    .m_arlen          (m_arlen),
    .m_arsize         (m_arsize),
    .m_arburst        (m_arburst),
    .m_aruser         (m_aruser),
    .m_rvalid         (m_rvalid),
    .m_rready         (m_rready),
    .m_rid            (m_rid),
    .m_rdata          (m_rdata),
    .m_rresp          (m_rresp),
    .m_rlast          (m_rlast),
    .xreq_valid       (xreq_valid),
    .xreq_ready       (xreq_ready),
    .xreq_tag         (xreq_tag),
    .xreq_pasid       (xreq_pasid),
    .xreq_priv        (xreq_priv),
    .xreq_vpn         (xreq_vpn),
    .xcpl_valid       (xcpl_valid),
    .xcpl_ready       (xcpl_ready),
    .xcpl_tag         (xcpl_tag),
    .xcpl_ok          (xcpl_ok),
    .xcpl_ppn         (xcpl_ppn),
    .xcpl_size2m      (xcpl_size2m),
    .xcpl_read        (xcpl_read),
    .xcpl_write       (xcpl_write),
    .inv_req_valid    (inv_req_valid),
    .inv_req_ready    (inv_req_ready),
    .inv_req_tag      (inv_req_tag),
    .inv_req_pasid    (inv_req_pasid),
    .inv_req_all      (inv_req_all),
    .inv_req_vpn_first(inv_req_vpn_first),
    .inv_req_vpn_last (inv_req_vpn_last),
    .inv_cpl_valid    (inv_cpl_valid),
    .inv_cpl_ready    (inv_cpl_ready),
    .inv_cpl_tag      (inv_cpl_tag),
    .rin_cmd_valid    (rin_cmd_valid),
    .rin_cmd_ready    (rin_cmd_ready),
    .rin_cmd_pasid    (rin_cmd_pasid),
    .rin_cmd_priv     (rin_cmd_priv),
    .rin_cmd_addr     (rin_cmd_addr),
    .rin_cmd_len      (rin_cmd_len),
    .rin_rd_valid     (rin_rd_valid),
    .rin_rd_ready     (rin_rd_ready),
    .rin_rd_data      (rin_rd_data),
    .rin_rd_last      (rin_rd_last),
    .rin_done_valid   (rin_done_valid),
    .rin_done_status  (rin_done_status),
    .rin_done_bytes   (rin_done_bytes),
    .rin_done_addr    (rin_done_addr),
    .rin_cancel       (rin_cancel),
    .hrd_cmd_valid    (hrd_cmd_valid),
    .hrd_cmd_ready    (hrd_cmd_ready),
    .hrd_cmd_pasid    (hrd_cmd_pasid),
    .hrd_cmd_priv     (hrd_cmd_priv),
    .hrd_cmd_addr     (hrd_cmd_addr),
    .hrd_cmd_len      (hrd_cmd_len),
    .hrd_rd_valid     (hrd_rd_valid),
    .hrd_rd_ready     (hrd_rd_ready),
    .hrd_rd_data      (hrd_rd_data),
    .hrd_rd_last      (hrd_rd_last),
    .hrd_done_valid   (hrd_done_valid),
    .hrd_done_status  (hrd_done_status),
    .hrd_done_bytes   (hrd_done_bytes),
    .hrd_done_addr    (hrd_done_addr),
    .hrd_cancel       (hrd_cancel),
    .hwr_cmd_valid    (hwr_cmd_valid),
    .hwr_cmd_ready    (hwr_cmd_ready),
    .hwr_cmd_pasid    (hwr_cmd_pasid),
    .hwr_cmd_priv     (hwr_cmd_priv),
    .hwr_cmd_addr     (hwr_cmd_addr),
    .hwr_cmd_len      (hwr_cmd_len),
    .hwr_wr_valid     (hwr_wr_valid),
    .hwr_wr_ready     (hwr_wr_ready),
    .hwr_wr_data      (hwr_wr_data),
    .hwr_done_valid   (hwr_done_valid),
    .hwr_done_status  (hwr_done_status),
    .hwr_done_bytes   (hwr_done_bytes),
    .hwr_done_addr    (hwr_done_addr),
    .hwr_cancel       (hwr_cancel),
    .owr_cmd_valid    (owr_cmd_valid),
    .owr_cmd_ready    (owr_cmd_ready),
    .owr_cmd_pasid    (owr_cmd_pasid),
    .owr_cmd_priv     (owr_cmd_priv),
    .owr_cmd_addr     (owr_cmd_addr),
    .owr_cmd_len      (owr_cmd_len),
    .owr_wr_valid     (owr_wr_valid),
    .owr_wr_ready     (owr_wr_ready),
    .owr_wr_data      (owr_wr_data),
    .owr_done_valid   (owr_done_valid),
    .owr_done_status  (owr_done_status),
    .owr_done_bytes   (owr_done_bytes),
    .owr_done_addr    (owr_done_addr),
    .owr_cancel       (owr_cancel),
    .erd_cmd_valid    (erd_cmd_valid),
    .erd_cmd_ready    (erd_cmd_ready),
    .erd_cmd_pasid    (erd_cmd_pasid),
    .erd_cmd_priv     (erd_cmd_priv),
    .erd_cmd_addr     (erd_cmd_addr),
    .erd_cmd_len      (erd_cmd_len),
    .erd_rd_valid     (erd_rd_valid),
    .erd_rd_ready     (erd_rd_ready),
    .erd_rd_data      (erd_rd_data),
    .erd_rd_last      (erd_rd_last),
    .erd_done_valid   (erd_done_valid),
    .erd_done_status  (erd_done_status),
    .erd_done_bytes   (erd_done_bytes),
    .erd_done_addr    (erd_done_addr),
    .erd_cancel       (erd_cancel),
    .ewr_cmd_valid    (ewr_cmd_valid),
    .ewr_cmd_ready    (ewr_cmd_ready),
    .ewr_cmd_pasid    (ewr_cmd_pasid),
    .ewr_cmd_priv     (ewr_cmd_priv),
    .ewr_cmd_addr     (ewr_cmd_addr),
    .ewr_cmd_len      (ewr_cmd_len),
    .ewr_wr_valid     (ewr_wr_valid),
    .ewr_wr_ready     (ewr_wr_ready),
    .ewr_wr_data      (ewr_wr_data),
    .ewr_done_valid   (ewr_done_valid),
    .ewr_done_status  (ewr_done_status),
    .ewr_done_bytes   (ewr_done_bytes),
    .ewr_done_addr    (ewr_done_addr),
    .ewr_cancel       (ewr_cancel),
    .rec_cmd_valid    (rec_cmd_valid),
    .rec_cmd_ready    (rec_cmd_ready),
    .rec_cmd_pasid    (rec_cmd_pasid),
    .rec_cmd_priv     (rec_cmd_priv),
    .rec_cmd_addr     (rec_cmd_addr),
    .rec_cmd_len      (rec_cmd_len),
    .rec_wr_valid     (rec_wr_valid),
    .rec_wr_ready     (rec_wr_ready),
    .rec_wr_data      (rec_wr_data),
    .rec_done_valid   (rec_done_valid),
    .rec_done_status  (rec_done_status),
    .rec_done_bytes   (rec_done_bytes),
    .rec_done_addr    (rec_done_addr),
    .rec_cancel       (rec_cancel)
  );

endmodule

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
  preq_valid,
  preq_ready,
  preq_tag,
  preq_pasid,
  preq_priv,
  preq_vpn,
  preq_write,
  prsp_valid,
  prsp_ready,
  prsp_tag,
  prsp_code,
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
  parameter DEC_NUM = 2;

  `include "lgz_params.vh"

  localparam CRC_W = 24;
  localparam SFQ_BUCKET_NUM = 64;

  genvar p;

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

  // Page request streams
  output wire preq_valid;
  input wire preq_ready;
  output wire [PR_TAG_W-1:0] preq_tag;
  output wire [PASID_W-1:0] preq_pasid;
  output wire preq_priv;
  output wire [VPN_W-1:0] preq_vpn;
  output wire preq_write;
  input wire prsp_valid;
  output wire prsp_ready;
  input wire [PR_TAG_W-1:0] prsp_tag;
  input wire [PR_CODE_W-1:0] prsp_code;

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
  wire portal_enq_valid;
  wire [WQ_W-1:0] portal_enq_wq;
  wire [HANDLE_W-1:0] portal_enq_handle;
  wire [PASID_W-1:0] portal_enq_pasid;
  wire portal_enq_priv;
  wire [DESC_W-1:0] portal_enq_desc;
  wire sfq_deq_dec_valid;
  wire [WQ_W-1:0] sfq_deq_dec_wq;
  wire sfq_deq_enc_valid;
  wire [WQ_W-1:0] sfq_deq_enc_wq;

  // Scheduler to job unit
  wire sfq_dec_disp_valid;
  wire job_dec_disp_ready;
  wire [DESC_W-1:0] sfq_dec_disp_desc;
  wire [HANDLE_W-1:0] sfq_dec_disp_handle;
  wire [PASID_W-1:0] sfq_dec_disp_pasid;
  wire sfq_dec_disp_priv;
  wire [WQ_W-1:0] sfq_dec_disp_wq;
  wire sfq_enc_disp_valid;
  wire job_enc_disp_ready;
  wire [DESC_W-1:0] sfq_enc_disp_desc;
  wire [HANDLE_W-1:0] sfq_enc_disp_handle;
  wire [PASID_W-1:0] sfq_enc_disp_pasid;
  wire sfq_enc_disp_priv;
  wire [WQ_W-1:0] sfq_enc_disp_wq;

  // Job unit to portal
  wire job_ret_valid;
  wire [HANDLE_W-1:0] job_ret_handle;
  wire job_hold_ret_valid;
  wire [WQ_W-1:0] job_hold_ret_wq;
  wire [HANDLE_W-1:0] job_hold_ret_handle;
  wire job_blk_valid;
  wire job_blk_is_wq;
  wire [HANDLE_W-1:0] job_blk_index;

  // Register configuration
  wire [WQ_NUM-1:0] csr_cfg_wq_enable;
  wire [WQ_NUM-1:0] csr_cfg_wq_engine;
  wire [WQ_NUM*10-1:0] csr_cfg_wq_limit;
  wire [WQ_NUM*8-1:0] csr_cfg_wq_weight;
  wire [WQ_NUM*24-1:0] csr_cfg_wq_quantum;
  wire [15:0] csr_cfg_salt_period;
  wire [VECTOR_W-1:0] csr_cfg_err_vector;
  wire csr_cfg_err_enable;
  wire [WQ_NUM-1:0] csr_cfg_wq_pr_enable;
  wire [PR_ALLOC_W-1:0] csr_cfg_pr_alloc;
  wire [PR_POOL_W-1:0] csr_cfg_pr_pool_dec;
  wire [PR_POOL_W-1:0] csr_cfg_pr_pool_enc;

  // Page request pools, events and waits
  wire job_dec_pr_full;
  wire job_enc_pr_full;
  wire dma_stat_pr_sent;
  wire dma_stat_pr_failed;
  wire dma_prlog_valid;
  wire [PR_TAG_W-1:0] dma_prlog_tag;
  wire [DEC_NUM*PR_OUT_W-1:0] rdm_done_pr;
  wire [DEC_NUM-1:0] rdm_pr_wait;
  wire [DEC_NUM*PR_OUT_W-1:0] dec_done_pr;
  wire [DEC_NUM-1:0] dec_pr_wait;
  wire [PR_OUT_W-1:0] enc_done_pr;
  wire enc_pr_wait;
  wire [WQ_NUM*10-1:0] portal_wq_depth;

  // Permission table access
  wire csr_ptab_req;
  wire csr_ptab_write;
  wire [HANDLE_W-1:0] csr_ptab_row;
  wire csr_ptab_wvalid;
  wire [PASID_W-1:0] csr_ptab_wpasid;
  wire csr_ptab_wenable;
  wire csr_ptab_wpriv;
  wire [7:0] csr_ptab_wopc;
  wire [7:0] csr_ptab_wwqmask;
  wire [9:0] csr_ptab_wquota;
  wire portal_ptab_ack;
  wire portal_ptab_refused;
  wire portal_ptab_rvalid;
  wire [PASID_W-1:0] portal_ptab_rpasid;
  wire portal_ptab_renable;
  wire portal_ptab_rpriv;
  wire [7:0] portal_ptab_ropc;
  wire [7:0] portal_ptab_rwqmask;
  wire [9:0] portal_ptab_rquota;
  wire [9:0] portal_ptab_rcount;

  // Events and error log
  wire portal_ev_accept;
  wire portal_ev_retry;
  wire portal_ev_malformed;
  wire portal_ev_drop;
  wire portal_plog_valid;
  wire [7:0] portal_plog_code;
  wire [3:0] portal_plog_reason;
  wire [WQ_W-1:0] portal_plog_wq;
  wire [PASID_W-1:0] portal_plog_pasid;
  wire job_ev_record;
  wire [7:0] job_ev_status;
  wire [HI_W-1:0] job_ev_half_iters;
  wire job_jlog_valid;
  wire [7:0] job_jlog_code;
  wire [3:0] job_jlog_reason;
  wire [WQ_W-1:0] job_jlog_wq;
  wire [PASID_W-1:0] job_jlog_pasid;

  // Commands
  wire csr_cmd_valid;
  wire [1:0] csr_cmd_op;
  wire csr_cmd_is_wq;
  wire [HANDLE_W-1:0] csr_cmd_index;
  wire job_cmd_busy;
  wire job_cmd_done;
  wire [DEC_NUM-1:0] rdm_init_done;

  // Job unit to rate dematchers, pipeline p in [p*w +: w]
  wire [DEC_NUM-1:0] job_rdm_start_valid;
  wire [DEC_NUM-1:0] rdm_start_ready;
  wire [DEC_NUM*JOB_W-1:0] job_rdm_start_job;
  wire [DEC_NUM-1:0] job_rdm_start_buf;
  wire [DEC_NUM*DESC_W-1:0] job_rdm_start_desc;
  wire [DEC_NUM*PASID_W-1:0] job_rdm_start_pasid;
  wire [DEC_NUM-1:0] job_rdm_start_priv;
  wire [DEC_NUM-1:0] rdm_done_valid;
  wire [DEC_NUM*JOB_W-1:0] rdm_done_job;
  wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_done_status;
  wire [DEC_NUM*8-1:0] rdm_done_stream;
  wire [DEC_NUM*LEN_W-1:0] rdm_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] rdm_done_addr;
  wire [DEC_NUM-1:0] job_rdm_cancel;
  wire [DEC_NUM*JOB_W-1:0] job_rdm_cancel_job;

  // Job unit to decoder cores
  wire [DEC_NUM-1:0] job_dec_start_valid;
  wire [DEC_NUM-1:0] dec_start_ready;
  wire [DEC_NUM*JOB_W-1:0] job_dec_start_job;
  wire [DEC_NUM-1:0] job_dec_start_buf;
  wire [DEC_NUM*DESC_W-1:0] job_dec_start_desc;
  wire [DEC_NUM*PASID_W-1:0] job_dec_start_pasid;
  wire [DEC_NUM-1:0] job_dec_start_priv;
  wire [DEC_NUM*CRC_W-1:0] job_dec_start_ctx;
  wire [DEC_NUM-1:0] dec_buf_free;
  wire [DEC_NUM-1:0] dec_buf_free_idx;
  wire [DEC_NUM-1:0] dec_done_valid;
  wire [DEC_NUM*JOB_W-1:0] dec_done_job;
  wire [DEC_NUM*DMA_STATUS_W-1:0] dec_done_status;
  wire [DEC_NUM*4-1:0] dec_done_flags;
  wire [DEC_NUM*HI_W-1:0] dec_done_half_iters;
  wire [DEC_NUM*32-1:0] dec_done_cycles;
  wire [DEC_NUM*LEN_W-1:0] dec_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] dec_done_addr;
  wire [DEC_NUM*CRC_W-1:0] dec_done_crc;
  wire [DEC_NUM*CRC_W-1:0] dec_done_shift;
  wire [DEC_NUM-1:0] job_dec_cancel;
  wire [DEC_NUM*JOB_W-1:0] job_dec_cancel_job;

  // Decoder statistics
  wire [DEC_NUM-1:0] job_stat_dec_start;
  wire [DEC_NUM-1:0] job_stat_dec_busy;

  // DMA client: rate dematcher input, per pipeline
  wire [DEC_NUM-1:0] rdm_in_cmd_valid;
  wire [DEC_NUM-1:0] rdm_in_cmd_ready;
  wire [DEC_NUM*PASID_W-1:0] rdm_in_cmd_pasid;
  wire [DEC_NUM-1:0] rdm_in_cmd_priv;
  wire [DEC_NUM*ADDR_W-1:0] rdm_in_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] rdm_in_cmd_len;
  wire [DEC_NUM-1:0] rdm_in_cmd_block;
  wire [DEC_NUM-1:0] rdm_in_rd_valid;
  wire [DEC_NUM-1:0] rdm_in_rd_ready;
  wire [DEC_NUM*BEAT_W-1:0] rdm_in_rd_data;
  wire [DEC_NUM-1:0] rdm_in_rd_last;
  wire [DEC_NUM-1:0] rdm_in_done_valid;
  wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_in_done_status;
  wire [DEC_NUM*LEN_W-1:0] rdm_in_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] rdm_in_done_addr;
  wire [DEC_NUM*PR_OUT_W-1:0] rdm_in_done_pr;
  wire [DEC_NUM-1:0] rdm_in_pr_wait;
  wire [DEC_NUM-1:0] rdm_in_cancel;

  // DMA client: HARQ read, per pipeline
  wire [DEC_NUM-1:0] rdm_hrd_cmd_valid;
  wire [DEC_NUM-1:0] rdm_hrd_cmd_ready;
  wire [DEC_NUM*PASID_W-1:0] rdm_hrd_cmd_pasid;
  wire [DEC_NUM-1:0] rdm_hrd_cmd_priv;
  wire [DEC_NUM*ADDR_W-1:0] rdm_hrd_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] rdm_hrd_cmd_len;
  wire [DEC_NUM-1:0] rdm_hrd_cmd_block;
  wire [DEC_NUM-1:0] rdm_hrd_rd_valid;
  wire [DEC_NUM-1:0] rdm_hrd_rd_ready;
  wire [DEC_NUM*BEAT_W-1:0] rdm_hrd_rd_data;
  wire [DEC_NUM-1:0] rdm_hrd_rd_last;
  wire [DEC_NUM-1:0] rdm_hrd_done_valid;
  wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_hrd_done_status;
  wire [DEC_NUM*LEN_W-1:0] rdm_hrd_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] rdm_hrd_done_addr;
  wire [DEC_NUM*PR_OUT_W-1:0] rdm_hrd_done_pr;
  wire [DEC_NUM-1:0] rdm_hrd_pr_wait;
  wire [DEC_NUM-1:0] rdm_hrd_cancel;

  // DMA client: HARQ write, per pipeline
  wire [DEC_NUM-1:0] rdm_hwr_cmd_valid;
  wire [DEC_NUM-1:0] rdm_hwr_cmd_ready;
  wire [DEC_NUM*PASID_W-1:0] rdm_hwr_cmd_pasid;
  wire [DEC_NUM-1:0] rdm_hwr_cmd_priv;
  wire [DEC_NUM*ADDR_W-1:0] rdm_hwr_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] rdm_hwr_cmd_len;
  wire [DEC_NUM-1:0] rdm_hwr_cmd_block;
  wire [DEC_NUM-1:0] rdm_hwr_wr_valid;
  wire [DEC_NUM-1:0] rdm_hwr_wr_ready;
  wire [DEC_NUM*BEAT_W-1:0] rdm_hwr_wr_data;
  wire [DEC_NUM-1:0] rdm_hwr_done_valid;
  wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_hwr_done_status;
  wire [DEC_NUM*LEN_W-1:0] rdm_hwr_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] rdm_hwr_done_addr;
  wire [DEC_NUM*PR_OUT_W-1:0] rdm_hwr_done_pr;
  wire [DEC_NUM-1:0] rdm_hwr_pr_wait;
  wire [DEC_NUM-1:0] rdm_hwr_cancel;

  // DMA client: decoder output, per pipeline
  wire [DEC_NUM-1:0] dec_owr_cmd_valid;
  wire [DEC_NUM-1:0] dec_owr_cmd_ready;
  wire [DEC_NUM*PASID_W-1:0] dec_owr_cmd_pasid;
  wire [DEC_NUM-1:0] dec_owr_cmd_priv;
  wire [DEC_NUM*ADDR_W-1:0] dec_owr_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] dec_owr_cmd_len;
  wire [DEC_NUM-1:0] dec_owr_cmd_block;
  wire [DEC_NUM-1:0] dec_owr_wr_valid;
  wire [DEC_NUM-1:0] dec_owr_wr_ready;
  wire [DEC_NUM*BEAT_W-1:0] dec_owr_wr_data;
  wire [DEC_NUM-1:0] dec_owr_done_valid;
  wire [DEC_NUM*DMA_STATUS_W-1:0] dec_owr_done_status;
  wire [DEC_NUM*LEN_W-1:0] dec_owr_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] dec_owr_done_addr;
  wire [DEC_NUM*PR_OUT_W-1:0] dec_owr_done_pr;
  wire [DEC_NUM-1:0] dec_owr_pr_wait;
  wire [DEC_NUM-1:0] dec_owr_cancel;

  // DMA client: completion records
  wire job_rec_cmd_valid;
  wire job_rec_cmd_ready;
  wire [PASID_W-1:0] job_rec_cmd_pasid;
  wire job_rec_cmd_priv;
  wire [ADDR_W-1:0] job_rec_cmd_addr;
  wire [LEN_W-1:0] job_rec_cmd_len;
  wire job_rec_wr_valid;
  wire job_rec_wr_ready;
  wire [BEAT_W-1:0] job_rec_wr_data;
  wire job_rec_done_valid;
  wire [DMA_STATUS_W-1:0] job_rec_done_status;
  wire [LEN_W-1:0] job_rec_done_bytes;
  wire [ADDR_W-1:0] job_rec_done_addr;
  wire job_rec_cancel;

  // Job unit to encoder
  wire job_enc_start_valid;
  wire enc_start_ready;
  wire [JOB_W-1:0] job_enc_start_job;
  wire [DESC_W-1:0] job_enc_start_desc;
  wire [PASID_W-1:0] job_enc_start_pasid;
  wire job_enc_start_priv;
  wire enc_done_valid;
  wire [JOB_W-1:0] enc_done_job;
  wire [DMA_STATUS_W-1:0] enc_done_status;
  wire [7:0] enc_done_stream;
  wire [31:0] enc_done_cycles;
  wire [LEN_W-1:0] enc_done_bytes;
  wire [ADDR_W-1:0] enc_done_addr;
  wire job_enc_cancel;
  wire [JOB_W-1:0] job_enc_cancel_job;

  // DMA client: encoder input
  wire enc_erd_cmd_valid;
  wire enc_erd_cmd_ready;
  wire [PASID_W-1:0] enc_erd_cmd_pasid;
  wire enc_erd_cmd_priv;
  wire [ADDR_W-1:0] enc_erd_cmd_addr;
  wire [LEN_W-1:0] enc_erd_cmd_len;
  wire enc_erd_cmd_block;
  wire enc_erd_rd_valid;
  wire enc_erd_rd_ready;
  wire [BEAT_W-1:0] enc_erd_rd_data;
  wire enc_erd_rd_last;
  wire enc_erd_done_valid;
  wire [DMA_STATUS_W-1:0] enc_erd_done_status;
  wire [LEN_W-1:0] enc_erd_done_bytes;
  wire [ADDR_W-1:0] enc_erd_done_addr;
  wire [PR_OUT_W-1:0] enc_erd_done_pr;
  wire enc_erd_pr_wait;
  wire enc_erd_cancel;

  // DMA client: encoder output
  wire enc_ewr_cmd_valid;
  wire enc_ewr_cmd_ready;
  wire [PASID_W-1:0] enc_ewr_cmd_pasid;
  wire enc_ewr_cmd_priv;
  wire [ADDR_W-1:0] enc_ewr_cmd_addr;
  wire [LEN_W-1:0] enc_ewr_cmd_len;
  wire enc_ewr_cmd_block;
  wire enc_ewr_wr_valid;
  wire enc_ewr_wr_ready;
  wire [BEAT_W-1:0] enc_ewr_wr_data;
  wire enc_ewr_done_valid;
  wire [DMA_STATUS_W-1:0] enc_ewr_done_status;
  wire [LEN_W-1:0] enc_ewr_done_bytes;
  wire [ADDR_W-1:0] enc_ewr_done_addr;
  wire [PR_OUT_W-1:0] enc_ewr_done_pr;
  wire enc_ewr_pr_wait;
  wire enc_ewr_cancel;

  // Refuse a pipeline count other than 1 or 2 at elaboration
  // Verilog-2005 has no elaboration-time error task, so an illegal DEC_NUM
  // instances a module that does not exist, which stops every simulator,
  // lint tool and synthesis run with the name below in its message.
  generate
    if ((DEC_NUM < 1) || (DEC_NUM > DEC_NUM_MAX)) begin : g_dec_num_check
      lgz_fec_dec_num_must_be_1_or_2 u_dec_num_check ();
    end
  endgenerate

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
    .cfg_wq_enable(csr_cfg_wq_enable),
    .cfg_wq_engine(csr_cfg_wq_engine),
    .cfg_wq_limit (csr_cfg_wq_limit),
    .ptab_req     (csr_ptab_req),
    .ptab_write   (csr_ptab_write),
    .ptab_row     (csr_ptab_row),
    .ptab_wvalid  (csr_ptab_wvalid),
    .ptab_wpasid  (csr_ptab_wpasid),
    .ptab_wenable (csr_ptab_wenable),
    .ptab_wpriv   (csr_ptab_wpriv),
    .ptab_wopc    (csr_ptab_wopc),
    .ptab_wwqmask (csr_ptab_wwqmask),
    .ptab_wquota  (csr_ptab_wquota),
    .ptab_ack     (portal_ptab_ack),
    .ptab_refused (portal_ptab_refused),
    .ptab_rvalid  (portal_ptab_rvalid),
    .ptab_rpasid  (portal_ptab_rpasid),
    .ptab_renable (portal_ptab_renable),
    .ptab_rpriv   (portal_ptab_rpriv),
    .ptab_ropc    (portal_ptab_ropc),
    .ptab_rwqmask (portal_ptab_rwqmask),
    .ptab_rquota  (portal_ptab_rquota),
    .ptab_rcount  (portal_ptab_rcount),
    .wq_depth     (portal_wq_depth),
    .enq_valid    (portal_enq_valid),
    .enq_wq       (portal_enq_wq),
    .enq_handle   (portal_enq_handle),
    .enq_pasid    (portal_enq_pasid),
    .enq_priv     (portal_enq_priv),
    .enq_desc     (portal_enq_desc),
    .deq_dec_valid(sfq_deq_dec_valid),
    .deq_dec_wq   (sfq_deq_dec_wq),
    .deq_enc_valid(sfq_deq_enc_valid),
    .deq_enc_wq   (sfq_deq_enc_wq),
    .ret_valid    (job_ret_valid),
    .ret_handle   (job_ret_handle),
    .blk_valid    (job_blk_valid),
    .blk_is_wq    (job_blk_is_wq),
    .blk_index    (job_blk_index),
    .ev_accept    (portal_ev_accept),
    .ev_retry     (portal_ev_retry),
    .ev_malformed (portal_ev_malformed),
    .ev_drop      (portal_ev_drop),
    .plog_valid   (portal_plog_valid),
    .plog_code    (portal_plog_code),
    .plog_reason  (portal_plog_reason),
    .plog_wq      (portal_plog_wq),
    .plog_pasid   (portal_plog_pasid)
  );

  // Fair queue
  lgz_sfq #(
    .BUCKET_NUM(SFQ_BUCKET_NUM)
  ) u_sfq (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .enq_valid      (portal_enq_valid),
    .enq_wq         (portal_enq_wq),
    .enq_handle     (portal_enq_handle),
    .enq_pasid      (portal_enq_pasid),
    .enq_priv       (portal_enq_priv),
    .enq_desc       (portal_enq_desc),
    .deq_dec_valid  (sfq_deq_dec_valid),
    .deq_dec_wq     (sfq_deq_dec_wq),
    .deq_enc_valid  (sfq_deq_enc_valid),
    .deq_enc_wq     (sfq_deq_enc_wq),
    .dec_disp_valid (sfq_dec_disp_valid),
    .dec_disp_ready (job_dec_disp_ready),
    .dec_disp_desc  (sfq_dec_disp_desc),
    .dec_disp_handle(sfq_dec_disp_handle),
    .dec_disp_pasid (sfq_dec_disp_pasid),
    .dec_disp_priv  (sfq_dec_disp_priv),
    .dec_disp_wq    (sfq_dec_disp_wq),
    .enc_disp_valid (sfq_enc_disp_valid),
    .enc_disp_ready (job_enc_disp_ready),
    .enc_disp_desc  (sfq_enc_disp_desc),
    .enc_disp_handle(sfq_enc_disp_handle),
    .enc_disp_pasid (sfq_enc_disp_pasid),
    .enc_disp_priv  (sfq_enc_disp_priv),
    .enc_disp_wq    (sfq_enc_disp_wq),
    .hold_ret_valid (job_hold_ret_valid),
    .hold_ret_wq    (job_hold_ret_wq),
    .hold_ret_handle(job_hold_ret_handle),
    .cfg_wq_engine  (csr_cfg_wq_engine),
    .cfg_wq_weight  (csr_cfg_wq_weight),
    .cfg_wq_quantum (csr_cfg_wq_quantum),
    .cfg_salt_period(csr_cfg_salt_period),
    .cfg_wq_pr_enable(csr_cfg_wq_pr_enable),
    .dec_pr_full    (job_dec_pr_full),
    .enc_pr_full    (job_enc_pr_full)
  );

  // Job unit
  lgz_job #(
    .DEC_NUM(DEC_NUM)
  ) u_job (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .dec_disp_valid     (sfq_dec_disp_valid),
    .dec_disp_ready     (job_dec_disp_ready),
    .dec_disp_desc      (sfq_dec_disp_desc),
    .dec_disp_handle    (sfq_dec_disp_handle),
    .dec_disp_pasid     (sfq_dec_disp_pasid),
    .dec_disp_priv      (sfq_dec_disp_priv),
    .dec_disp_wq        (sfq_dec_disp_wq),
    .enc_disp_valid     (sfq_enc_disp_valid),
    .enc_disp_ready     (job_enc_disp_ready),
    .enc_disp_desc      (sfq_enc_disp_desc),
    .enc_disp_handle    (sfq_enc_disp_handle),
    .enc_disp_pasid     (sfq_enc_disp_pasid),
    .enc_disp_priv      (sfq_enc_disp_priv),
    .enc_disp_wq        (sfq_enc_disp_wq),
    .ret_valid          (job_ret_valid),
    .ret_handle         (job_ret_handle),
    .hold_ret_valid     (job_hold_ret_valid),
    .hold_ret_wq        (job_hold_ret_wq),
    .hold_ret_handle    (job_hold_ret_handle),
    .blk_valid          (job_blk_valid),
    .blk_is_wq          (job_blk_is_wq),
    .blk_index          (job_blk_index),
    .cmd_valid          (csr_cmd_valid),
    .cmd_op             (csr_cmd_op),
    .cmd_is_wq          (csr_cmd_is_wq),
    .cmd_index          (csr_cmd_index),
    .cmd_busy           (job_cmd_busy),
    .cmd_done           (job_cmd_done),
    .cfg_err_vector     (csr_cfg_err_vector),
    .cfg_err_enable     (csr_cfg_err_enable),
    .cfg_wq_pr_enable   (csr_cfg_wq_pr_enable),
    .cfg_pr_pool_dec    (csr_cfg_pr_pool_dec),
    .cfg_pr_pool_enc    (csr_cfg_pr_pool_enc),
    .dec_pr_full        (job_dec_pr_full),
    .enc_pr_full        (job_enc_pr_full),
    .ev_record          (job_ev_record),
    .ev_status          (job_ev_status),
    .ev_half_iters      (job_ev_half_iters),
    .jlog_valid         (job_jlog_valid),
    .jlog_code          (job_jlog_code),
    .jlog_reason        (job_jlog_reason),
    .jlog_wq            (job_jlog_wq),
    .jlog_pasid         (job_jlog_pasid),
    .rdm_start_valid    (job_rdm_start_valid),
    .rdm_start_ready    (rdm_start_ready),
    .rdm_start_job      (job_rdm_start_job),
    .rdm_start_buf      (job_rdm_start_buf),
    .rdm_start_desc     (job_rdm_start_desc),
    .rdm_start_pasid    (job_rdm_start_pasid),
    .rdm_start_priv     (job_rdm_start_priv),
    .rdm_done_valid     (rdm_done_valid),
    .rdm_done_job       (rdm_done_job),
    .rdm_done_status    (rdm_done_status),
    .rdm_done_stream    (rdm_done_stream),
    .rdm_done_bytes     (rdm_done_bytes),
    .rdm_done_addr      (rdm_done_addr),
    .rdm_done_pr        (rdm_done_pr),
    .rdm_pr_wait        (rdm_pr_wait),
    .rdm_cancel         (job_rdm_cancel),
    .rdm_cancel_job     (job_rdm_cancel_job),
    .dec_start_valid    (job_dec_start_valid),
    .dec_start_ready    (dec_start_ready),
    .dec_start_job      (job_dec_start_job),
    .dec_start_buf      (job_dec_start_buf),
    .dec_start_desc     (job_dec_start_desc),
    .dec_start_pasid    (job_dec_start_pasid),
    .dec_start_priv     (job_dec_start_priv),
    .dec_start_ctx      (job_dec_start_ctx),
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
    .dec_done_crc       (dec_done_crc),
    .dec_done_shift     (dec_done_shift),
    .dec_done_pr        (dec_done_pr),
    .dec_pr_wait        (dec_pr_wait),
    .dec_cancel         (job_dec_cancel),
    .dec_cancel_job     (job_dec_cancel_job),
    .enc_start_valid    (job_enc_start_valid),
    .enc_start_ready    (enc_start_ready),
    .enc_start_job      (job_enc_start_job),
    .enc_start_desc     (job_enc_start_desc),
    .enc_start_pasid    (job_enc_start_pasid),
    .enc_start_priv     (job_enc_start_priv),
    .enc_done_valid     (enc_done_valid),
    .enc_done_job       (enc_done_job),
    .enc_done_status    (enc_done_status),
    .enc_done_stream    (enc_done_stream),
    .enc_done_cycles    (enc_done_cycles),
    .enc_done_bytes     (enc_done_bytes),
    .enc_done_addr      (enc_done_addr),
    .enc_done_pr        (enc_done_pr),
    .enc_pr_wait        (enc_pr_wait),
    .enc_cancel         (job_enc_cancel),
    .enc_cancel_job     (job_enc_cancel_job),
    .rec_cmd_valid      (job_rec_cmd_valid),
    .rec_cmd_ready      (job_rec_cmd_ready),
    .rec_cmd_pasid      (job_rec_cmd_pasid),
    .rec_cmd_priv       (job_rec_cmd_priv),
    .rec_cmd_addr       (job_rec_cmd_addr),
    .rec_cmd_len        (job_rec_cmd_len),
    .rec_wr_valid       (job_rec_wr_valid),
    .rec_wr_ready       (job_rec_wr_ready),
    .rec_wr_data        (job_rec_wr_data),
    .rec_done_valid     (job_rec_done_valid),
    .rec_done_status    (job_rec_done_status),
    .rec_done_bytes     (job_rec_done_bytes),
    .rec_done_addr      (job_rec_done_addr),
    .rec_cancel         (job_rec_cancel),
    .irq_valid          (irq_valid),
    .irq_ready          (irq_ready),
    .irq_vector         (irq_vector),
    .irq_pasid          (irq_pasid),
    .stat_dec_start     (job_stat_dec_start),
    .stat_dec_busy      (job_stat_dec_busy)
  );

  // Registers
  lgz_csr #(
    .ENCODER(1),
    .DEC_NUM(DEC_NUM)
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
    .cfg_wq_enable  (csr_cfg_wq_enable),
    .cfg_wq_engine  (csr_cfg_wq_engine),
    .cfg_wq_limit   (csr_cfg_wq_limit),
    .cfg_wq_weight  (csr_cfg_wq_weight),
    .cfg_wq_quantum (csr_cfg_wq_quantum),
    .cfg_salt_period(csr_cfg_salt_period),
    .cfg_wq_pr_enable(csr_cfg_wq_pr_enable),
    .cfg_pr_alloc   (csr_cfg_pr_alloc),
    .cfg_pr_pool_dec(csr_cfg_pr_pool_dec),
    .cfg_pr_pool_enc(csr_cfg_pr_pool_enc),
    .cfg_err_vector (csr_cfg_err_vector),
    .cfg_err_enable (csr_cfg_err_enable),
    .wq_depth       (portal_wq_depth),
    .ptab_req       (csr_ptab_req),
    .ptab_write     (csr_ptab_write),
    .ptab_row       (csr_ptab_row),
    .ptab_wvalid    (csr_ptab_wvalid),
    .ptab_wpasid    (csr_ptab_wpasid),
    .ptab_wenable   (csr_ptab_wenable),
    .ptab_wpriv     (csr_ptab_wpriv),
    .ptab_wopc      (csr_ptab_wopc),
    .ptab_wwqmask   (csr_ptab_wwqmask),
    .ptab_wquota    (csr_ptab_wquota),
    .ptab_ack       (portal_ptab_ack),
    .ptab_refused   (portal_ptab_refused),
    .ptab_rvalid    (portal_ptab_rvalid),
    .ptab_rpasid    (portal_ptab_rpasid),
    .ptab_renable   (portal_ptab_renable),
    .ptab_rpriv     (portal_ptab_rpriv),
    .ptab_ropc      (portal_ptab_ropc),
    .ptab_rwqmask   (portal_ptab_rwqmask),
    .ptab_rquota    (portal_ptab_rquota),
    .ptab_rcount    (portal_ptab_rcount),
    .ev_accept      (portal_ev_accept),
    .ev_retry       (portal_ev_retry),
    .ev_malformed   (portal_ev_malformed),
    .ev_drop        (portal_ev_drop),
    .plog_valid     (portal_plog_valid),
    .plog_code      (portal_plog_code),
    .plog_reason    (portal_plog_reason),
    .plog_wq        (portal_plog_wq),
    .plog_pasid     (portal_plog_pasid),
    .ev_record      (job_ev_record),
    .ev_status      (job_ev_status),
    .ev_half_iters  (job_ev_half_iters),
    .jlog_valid     (job_jlog_valid),
    .jlog_code      (job_jlog_code),
    .jlog_reason    (job_jlog_reason),
    .jlog_wq        (job_jlog_wq),
    .jlog_pasid     (job_jlog_pasid),
    .stat_pr_sent   (dma_stat_pr_sent),
    .stat_pr_failed (dma_stat_pr_failed),
    .prlog_valid    (dma_prlog_valid),
    .prlog_tag      (dma_prlog_tag),
    .cmd_valid      (csr_cmd_valid),
    .cmd_op         (csr_cmd_op),
    .cmd_is_wq      (csr_cmd_is_wq),
    .cmd_index      (csr_cmd_index),
    .cmd_busy       (job_cmd_busy),
    .cmd_done       (job_cmd_done),
    .stat_dec_start (job_stat_dec_start),
    .stat_dec_busy  (job_stat_dec_busy),
    .init_done      (&rdm_init_done)
  );

  // Decoder pipelines
  generate
    for (p = 0; p < DEC_NUM; p = p + 1) begin : g_pipe
      wire inw_valid;
      wire inw_buf;
      wire [1:0] inw_sel;
      wire [ROW_W-1:0] inw_row;
      wire [255:0] inw_data;
      wire tail_valid;
      wire tail_buf;
      wire [95:0] tail_data;
      lgz_rdm u_rdm (
        .clk            (clk),
        .rst_n          (rst_sync_n),
        .rdm_start_valid(job_rdm_start_valid[p]),
        .rdm_start_ready(rdm_start_ready[p]),
        .rdm_start_job  (job_rdm_start_job[p*JOB_W+:JOB_W]),
        .rdm_start_buf  (job_rdm_start_buf[p]),
        .rdm_start_desc (job_rdm_start_desc[p*DESC_W+:DESC_W]),
        .rdm_start_pasid(job_rdm_start_pasid[p*PASID_W+:PASID_W]),
        .rdm_start_priv (job_rdm_start_priv[p]),
        .rdm_done_valid (rdm_done_valid[p]),
        .rdm_done_job   (rdm_done_job[p*JOB_W+:JOB_W]),
        .rdm_done_status(rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .rdm_done_stream(rdm_done_stream[p*8+:8]),
        .rdm_done_bytes (rdm_done_bytes[p*LEN_W+:LEN_W]),
        .rdm_done_addr  (rdm_done_addr[p*ADDR_W+:ADDR_W]),
        .rdm_done_pr    (rdm_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .rdm_pr_wait    (rdm_pr_wait[p]),
        .rdm_cancel     (job_rdm_cancel[p]),
        .rdm_cancel_job (job_rdm_cancel_job[p*JOB_W+:JOB_W]),
        .init_done      (rdm_init_done[p]),
        .inw_valid      (inw_valid),
        .inw_buf        (inw_buf),
        .inw_sel        (inw_sel),
        .inw_row        (inw_row),
        .inw_data       (inw_data),
        .tail_valid     (tail_valid),
        .tail_buf       (tail_buf),
        .tail_data      (tail_data),
        .rin_cmd_valid  (rdm_in_cmd_valid[p]),
        .rin_cmd_ready  (rdm_in_cmd_ready[p]),
        .rin_cmd_pasid  (rdm_in_cmd_pasid[p*PASID_W+:PASID_W]),
        .rin_cmd_priv   (rdm_in_cmd_priv[p]),
        .rin_cmd_addr   (rdm_in_cmd_addr[p*ADDR_W+:ADDR_W]),
        .rin_cmd_len    (rdm_in_cmd_len[p*LEN_W+:LEN_W]),
        .rin_cmd_block  (rdm_in_cmd_block[p]),
        .rin_rd_valid   (rdm_in_rd_valid[p]),
        .rin_rd_ready   (rdm_in_rd_ready[p]),
        .rin_rd_data    (rdm_in_rd_data[p*BEAT_W+:BEAT_W]),
        .rin_rd_last    (rdm_in_rd_last[p]),
        .rin_done_valid (rdm_in_done_valid[p]),
        .rin_done_status(rdm_in_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .rin_done_bytes (rdm_in_done_bytes[p*LEN_W+:LEN_W]),
        .rin_done_addr  (rdm_in_done_addr[p*ADDR_W+:ADDR_W]),
        .rin_done_pr    (rdm_in_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .rin_pr_wait    (rdm_in_pr_wait[p]),
        .rin_cancel     (rdm_in_cancel[p]),
        .hrd_cmd_valid  (rdm_hrd_cmd_valid[p]),
        .hrd_cmd_ready  (rdm_hrd_cmd_ready[p]),
        .hrd_cmd_pasid  (rdm_hrd_cmd_pasid[p*PASID_W+:PASID_W]),
        .hrd_cmd_priv   (rdm_hrd_cmd_priv[p]),
        .hrd_cmd_addr   (rdm_hrd_cmd_addr[p*ADDR_W+:ADDR_W]),
        .hrd_cmd_len    (rdm_hrd_cmd_len[p*LEN_W+:LEN_W]),
        .hrd_cmd_block  (rdm_hrd_cmd_block[p]),
        .hrd_rd_valid   (rdm_hrd_rd_valid[p]),
        .hrd_rd_ready   (rdm_hrd_rd_ready[p]),
        .hrd_rd_data    (rdm_hrd_rd_data[p*BEAT_W+:BEAT_W]),
        .hrd_rd_last    (rdm_hrd_rd_last[p]),
        .hrd_done_valid (rdm_hrd_done_valid[p]),
        .hrd_done_status(rdm_hrd_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .hrd_done_bytes (rdm_hrd_done_bytes[p*LEN_W+:LEN_W]),
        .hrd_done_addr  (rdm_hrd_done_addr[p*ADDR_W+:ADDR_W]),
        .hrd_done_pr    (rdm_hrd_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .hrd_pr_wait    (rdm_hrd_pr_wait[p]),
        .hrd_cancel     (rdm_hrd_cancel[p]),
        .hwr_cmd_valid  (rdm_hwr_cmd_valid[p]),
        .hwr_cmd_ready  (rdm_hwr_cmd_ready[p]),
        .hwr_cmd_pasid  (rdm_hwr_cmd_pasid[p*PASID_W+:PASID_W]),
        .hwr_cmd_priv   (rdm_hwr_cmd_priv[p]),
        .hwr_cmd_addr   (rdm_hwr_cmd_addr[p*ADDR_W+:ADDR_W]),
        .hwr_cmd_len    (rdm_hwr_cmd_len[p*LEN_W+:LEN_W]),
        .hwr_cmd_block  (rdm_hwr_cmd_block[p]),
        .hwr_wr_valid   (rdm_hwr_wr_valid[p]),
        .hwr_wr_ready   (rdm_hwr_wr_ready[p]),
        .hwr_wr_data    (rdm_hwr_wr_data[p*BEAT_W+:BEAT_W]),
        .hwr_done_valid (rdm_hwr_done_valid[p]),
        .hwr_done_status(rdm_hwr_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .hwr_done_bytes (rdm_hwr_done_bytes[p*LEN_W+:LEN_W]),
        .hwr_done_addr  (rdm_hwr_done_addr[p*ADDR_W+:ADDR_W]),
        .hwr_done_pr    (rdm_hwr_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .hwr_pr_wait    (rdm_hwr_pr_wait[p]),
        .hwr_cancel     (rdm_hwr_cancel[p])
      );

      lgz_dec u_dec (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .dec_start_valid    (job_dec_start_valid[p]),
        .dec_start_ready    (dec_start_ready[p]),
        .dec_start_job      (job_dec_start_job[p*JOB_W+:JOB_W]),
        .dec_start_buf      (job_dec_start_buf[p]),
        .dec_start_desc     (job_dec_start_desc[p*DESC_W+:DESC_W]),
        .dec_start_pasid    (job_dec_start_pasid[p*PASID_W+:PASID_W]),
        .dec_start_priv     (job_dec_start_priv[p]),
        .dec_start_ctx      (job_dec_start_ctx[p*CRC_W+:CRC_W]),
        .dec_buf_free       (dec_buf_free[p]),
        .dec_buf_free_idx   (dec_buf_free_idx[p]),
        .dec_done_valid     (dec_done_valid[p]),
        .dec_done_job       (dec_done_job[p*JOB_W+:JOB_W]),
        .dec_done_status    (dec_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .dec_done_flags     (dec_done_flags[p*4+:4]),
        .dec_done_half_iters(dec_done_half_iters[p*HI_W+:HI_W]),
        .dec_done_cycles    (dec_done_cycles[p*32+:32]),
        .dec_done_bytes     (dec_done_bytes[p*LEN_W+:LEN_W]),
        .dec_done_addr      (dec_done_addr[p*ADDR_W+:ADDR_W]),
        .dec_done_crc       (dec_done_crc[p*CRC_W+:CRC_W]),
        .dec_done_shift     (dec_done_shift[p*CRC_W+:CRC_W]),
        .dec_done_pr        (dec_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .dec_pr_wait        (dec_pr_wait[p]),
        .dec_cancel         (job_dec_cancel[p]),
        .dec_cancel_job     (job_dec_cancel_job[p*JOB_W+:JOB_W]),
        .prep_valid         (job_rdm_start_valid[p]),
        .prep_ready         (rdm_start_ready[p]),
        .prep_buf           (job_rdm_start_buf[p]),
        .prep_desc          (job_rdm_start_desc[p*DESC_W+:DESC_W]),
        .inw_valid          (inw_valid),
        .inw_buf            (inw_buf),
        .inw_sel            (inw_sel),
        .inw_row            (inw_row),
        .inw_data           (inw_data),
        .tail_valid         (tail_valid),
        .tail_buf           (tail_buf),
        .tail_data          (tail_data),
        .owr_cmd_valid      (dec_owr_cmd_valid[p]),
        .owr_cmd_ready      (dec_owr_cmd_ready[p]),
        .owr_cmd_pasid      (dec_owr_cmd_pasid[p*PASID_W+:PASID_W]),
        .owr_cmd_priv       (dec_owr_cmd_priv[p]),
        .owr_cmd_addr       (dec_owr_cmd_addr[p*ADDR_W+:ADDR_W]),
        .owr_cmd_len        (dec_owr_cmd_len[p*LEN_W+:LEN_W]),
        .owr_cmd_block      (dec_owr_cmd_block[p]),
        .owr_wr_valid       (dec_owr_wr_valid[p]),
        .owr_wr_ready       (dec_owr_wr_ready[p]),
        .owr_wr_data        (dec_owr_wr_data[p*BEAT_W+:BEAT_W]),
        .owr_done_valid     (dec_owr_done_valid[p]),
        .owr_done_status    (dec_owr_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
        .owr_done_bytes     (dec_owr_done_bytes[p*LEN_W+:LEN_W]),
        .owr_done_addr      (dec_owr_done_addr[p*ADDR_W+:ADDR_W]),
        .owr_done_pr        (dec_owr_done_pr[p*PR_OUT_W+:PR_OUT_W]),
        .owr_pr_wait        (dec_owr_pr_wait[p]),
        .owr_cancel         (dec_owr_cancel[p])
      );
    end
  endgenerate

  // Encoder
  lgz_enc u_enc (
    .clk            (clk),
    .rst_n          (rst_sync_n),
    .enc_start_valid(job_enc_start_valid),
    .enc_start_ready(enc_start_ready),
    .enc_start_job  (job_enc_start_job),
    .enc_start_desc (job_enc_start_desc),
    .enc_start_pasid(job_enc_start_pasid),
    .enc_start_priv (job_enc_start_priv),
    .enc_done_valid (enc_done_valid),
    .enc_done_job   (enc_done_job),
    .enc_done_status(enc_done_status),
    .enc_done_stream(enc_done_stream),
    .enc_done_cycles(enc_done_cycles),
    .enc_done_bytes (enc_done_bytes),
    .enc_done_addr  (enc_done_addr),
    .enc_done_pr    (enc_done_pr),
    .enc_pr_wait    (enc_pr_wait),
    .enc_cancel     (job_enc_cancel),
    .enc_cancel_job (job_enc_cancel_job),
    .erd_cmd_valid  (enc_erd_cmd_valid),
    .erd_cmd_ready  (enc_erd_cmd_ready),
    .erd_cmd_pasid  (enc_erd_cmd_pasid),
    .erd_cmd_priv   (enc_erd_cmd_priv),
    .erd_cmd_addr   (enc_erd_cmd_addr),
    .erd_cmd_len    (enc_erd_cmd_len),
    .erd_cmd_block  (enc_erd_cmd_block),
    .erd_rd_valid   (enc_erd_rd_valid),
    .erd_rd_ready   (enc_erd_rd_ready),
    .erd_rd_data    (enc_erd_rd_data),
    .erd_rd_last    (enc_erd_rd_last),
    .erd_done_valid (enc_erd_done_valid),
    .erd_done_status(enc_erd_done_status),
    .erd_done_bytes (enc_erd_done_bytes),
    .erd_done_addr  (enc_erd_done_addr),
    .erd_done_pr    (enc_erd_done_pr),
    .erd_pr_wait    (enc_erd_pr_wait),
    .erd_cancel     (enc_erd_cancel),
    .ewr_cmd_valid  (enc_ewr_cmd_valid),
    .ewr_cmd_ready  (enc_ewr_cmd_ready),
    .ewr_cmd_pasid  (enc_ewr_cmd_pasid),
    .ewr_cmd_priv   (enc_ewr_cmd_priv),
    .ewr_cmd_addr   (enc_ewr_cmd_addr),
    .ewr_cmd_len    (enc_ewr_cmd_len),
    .ewr_cmd_block  (enc_ewr_cmd_block),
    .ewr_wr_valid   (enc_ewr_wr_valid),
    .ewr_wr_ready   (enc_ewr_wr_ready),
    .ewr_wr_data    (enc_ewr_wr_data),
    .ewr_done_valid (enc_ewr_done_valid),
    .ewr_done_status(enc_ewr_done_status),
    .ewr_done_bytes (enc_ewr_done_bytes),
    .ewr_done_addr  (enc_ewr_done_addr),
    .ewr_done_pr    (enc_ewr_done_pr),
    .ewr_pr_wait    (enc_ewr_pr_wait),
    .ewr_cancel     (enc_ewr_cancel)
  );

  // Memory path
  lgz_dma #(
    .DEC_NUM(DEC_NUM)
  ) u_dma (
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
    .preq_valid       (preq_valid),
    .preq_ready       (preq_ready),
    .preq_tag         (preq_tag),
    .preq_pasid       (preq_pasid),
    .preq_priv        (preq_priv),
    .preq_vpn         (preq_vpn),
    .preq_write       (preq_write),
    .prsp_valid       (prsp_valid),
    .prsp_ready       (prsp_ready),
    .prsp_tag         (prsp_tag),
    .prsp_code        (prsp_code),
    .cfg_pr_alloc     (csr_cfg_pr_alloc),
    .stat_pr_sent     (dma_stat_pr_sent),
    .stat_pr_failed   (dma_stat_pr_failed),
    .prlog_valid      (dma_prlog_valid),
    .prlog_tag        (dma_prlog_tag),
    .rin_cmd_valid    (rdm_in_cmd_valid),
    .rin_cmd_ready    (rdm_in_cmd_ready),
    .rin_cmd_pasid    (rdm_in_cmd_pasid),
    .rin_cmd_priv     (rdm_in_cmd_priv),
    .rin_cmd_addr     (rdm_in_cmd_addr),
    .rin_cmd_len      (rdm_in_cmd_len),
    .rin_cmd_block    (rdm_in_cmd_block),
    .rin_rd_valid     (rdm_in_rd_valid),
    .rin_rd_ready     (rdm_in_rd_ready),
    .rin_rd_data      (rdm_in_rd_data),
    .rin_rd_last      (rdm_in_rd_last),
    .rin_done_valid   (rdm_in_done_valid),
    .rin_done_status  (rdm_in_done_status),
    .rin_done_bytes   (rdm_in_done_bytes),
    .rin_done_addr    (rdm_in_done_addr),
    .rin_done_pr      (rdm_in_done_pr),
    .rin_pr_wait      (rdm_in_pr_wait),
    .rin_cancel       (rdm_in_cancel),
    .hrd_cmd_valid    (rdm_hrd_cmd_valid),
    .hrd_cmd_ready    (rdm_hrd_cmd_ready),
    .hrd_cmd_pasid    (rdm_hrd_cmd_pasid),
    .hrd_cmd_priv     (rdm_hrd_cmd_priv),
    .hrd_cmd_addr     (rdm_hrd_cmd_addr),
    .hrd_cmd_len      (rdm_hrd_cmd_len),
    .hrd_cmd_block    (rdm_hrd_cmd_block),
    .hrd_rd_valid     (rdm_hrd_rd_valid),
    .hrd_rd_ready     (rdm_hrd_rd_ready),
    .hrd_rd_data      (rdm_hrd_rd_data),
    .hrd_rd_last      (rdm_hrd_rd_last),
    .hrd_done_valid   (rdm_hrd_done_valid),
    .hrd_done_status  (rdm_hrd_done_status),
    .hrd_done_bytes   (rdm_hrd_done_bytes),
    .hrd_done_addr    (rdm_hrd_done_addr),
    .hrd_done_pr      (rdm_hrd_done_pr),
    .hrd_pr_wait      (rdm_hrd_pr_wait),
    .hrd_cancel       (rdm_hrd_cancel),
    .hwr_cmd_valid    (rdm_hwr_cmd_valid),
    .hwr_cmd_ready    (rdm_hwr_cmd_ready),
    .hwr_cmd_pasid    (rdm_hwr_cmd_pasid),
    .hwr_cmd_priv     (rdm_hwr_cmd_priv),
    .hwr_cmd_addr     (rdm_hwr_cmd_addr),
    .hwr_cmd_len      (rdm_hwr_cmd_len),
    .hwr_cmd_block    (rdm_hwr_cmd_block),
    .hwr_wr_valid     (rdm_hwr_wr_valid),
    .hwr_wr_ready     (rdm_hwr_wr_ready),
    .hwr_wr_data      (rdm_hwr_wr_data),
    .hwr_done_valid   (rdm_hwr_done_valid),
    .hwr_done_status  (rdm_hwr_done_status),
    .hwr_done_bytes   (rdm_hwr_done_bytes),
    .hwr_done_addr    (rdm_hwr_done_addr),
    .hwr_done_pr      (rdm_hwr_done_pr),
    .hwr_pr_wait      (rdm_hwr_pr_wait),
    .hwr_cancel       (rdm_hwr_cancel),
    .owr_cmd_valid    (dec_owr_cmd_valid),
    .owr_cmd_ready    (dec_owr_cmd_ready),
    .owr_cmd_pasid    (dec_owr_cmd_pasid),
    .owr_cmd_priv     (dec_owr_cmd_priv),
    .owr_cmd_addr     (dec_owr_cmd_addr),
    .owr_cmd_len      (dec_owr_cmd_len),
    .owr_cmd_block    (dec_owr_cmd_block),
    .owr_wr_valid     (dec_owr_wr_valid),
    .owr_wr_ready     (dec_owr_wr_ready),
    .owr_wr_data      (dec_owr_wr_data),
    .owr_done_valid   (dec_owr_done_valid),
    .owr_done_status  (dec_owr_done_status),
    .owr_done_bytes   (dec_owr_done_bytes),
    .owr_done_addr    (dec_owr_done_addr),
    .owr_done_pr      (dec_owr_done_pr),
    .owr_pr_wait      (dec_owr_pr_wait),
    .owr_cancel       (dec_owr_cancel),
    .erd_cmd_valid    (enc_erd_cmd_valid),
    .erd_cmd_ready    (enc_erd_cmd_ready),
    .erd_cmd_pasid    (enc_erd_cmd_pasid),
    .erd_cmd_priv     (enc_erd_cmd_priv),
    .erd_cmd_addr     (enc_erd_cmd_addr),
    .erd_cmd_len      (enc_erd_cmd_len),
    .erd_cmd_block    (enc_erd_cmd_block),
    .erd_rd_valid     (enc_erd_rd_valid),
    .erd_rd_ready     (enc_erd_rd_ready),
    .erd_rd_data      (enc_erd_rd_data),
    .erd_rd_last      (enc_erd_rd_last),
    .erd_done_valid   (enc_erd_done_valid),
    .erd_done_status  (enc_erd_done_status),
    .erd_done_bytes   (enc_erd_done_bytes),
    .erd_done_addr    (enc_erd_done_addr),
    .erd_done_pr      (enc_erd_done_pr),
    .erd_pr_wait      (enc_erd_pr_wait),
    .erd_cancel       (enc_erd_cancel),
    .ewr_cmd_valid    (enc_ewr_cmd_valid),
    .ewr_cmd_ready    (enc_ewr_cmd_ready),
    .ewr_cmd_pasid    (enc_ewr_cmd_pasid),
    .ewr_cmd_priv     (enc_ewr_cmd_priv),
    .ewr_cmd_addr     (enc_ewr_cmd_addr),
    .ewr_cmd_len      (enc_ewr_cmd_len),
    .ewr_cmd_block    (enc_ewr_cmd_block),
    .ewr_wr_valid     (enc_ewr_wr_valid),
    .ewr_wr_ready     (enc_ewr_wr_ready),
    .ewr_wr_data      (enc_ewr_wr_data),
    .ewr_done_valid   (enc_ewr_done_valid),
    .ewr_done_status  (enc_ewr_done_status),
    .ewr_done_bytes   (enc_ewr_done_bytes),
    .ewr_done_addr    (enc_ewr_done_addr),
    .ewr_done_pr      (enc_ewr_done_pr),
    .ewr_pr_wait      (enc_ewr_pr_wait),
    .ewr_cancel       (enc_ewr_cancel),
    .rec_cmd_valid    (job_rec_cmd_valid),
    .rec_cmd_ready    (job_rec_cmd_ready),
    .rec_cmd_pasid    (job_rec_cmd_pasid),
    .rec_cmd_priv     (job_rec_cmd_priv),
    .rec_cmd_addr     (job_rec_cmd_addr),
    .rec_cmd_len      (job_rec_cmd_len),
    .rec_wr_valid     (job_rec_wr_valid),
    .rec_wr_ready     (job_rec_wr_ready),
    .rec_wr_data      (job_rec_wr_data),
    .rec_done_valid   (job_rec_done_valid),
    .rec_done_status  (job_rec_done_status),
    .rec_done_bytes   (job_rec_done_bytes),
    .rec_done_addr    (job_rec_done_addr),
    .rec_cancel       (job_rec_cancel)
  );

endmodule

// DMA engine with translation cache

module lgz_dma (
    clk,
    rst_n,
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
    rin_cmd_valid,
    rin_cmd_ready,
    rin_cmd_pasid,
    rin_cmd_priv,
    rin_cmd_addr,
    rin_cmd_len,
    rin_rd_valid,
    rin_rd_ready,
    rin_rd_data,
    rin_rd_last,
    rin_done_valid,
    rin_done_status,
    rin_done_bytes,
    rin_done_addr,
    rin_cancel,
    rin_cmd_block,
    rin_pr_wait,
    rin_done_pr,
    hrd_cmd_valid,
    hrd_cmd_ready,
    hrd_cmd_pasid,
    hrd_cmd_priv,
    hrd_cmd_addr,
    hrd_cmd_len,
    hrd_rd_valid,
    hrd_rd_ready,
    hrd_rd_data,
    hrd_rd_last,
    hrd_done_valid,
    hrd_done_status,
    hrd_done_bytes,
    hrd_done_addr,
    hrd_cancel,
    hrd_cmd_block,
    hrd_pr_wait,
    hrd_done_pr,
    hwr_cmd_valid,
    hwr_cmd_ready,
    hwr_cmd_pasid,
    hwr_cmd_priv,
    hwr_cmd_addr,
    hwr_cmd_len,
    hwr_wr_valid,
    hwr_wr_ready,
    hwr_wr_data,
    hwr_done_valid,
    hwr_done_status,
    hwr_done_bytes,
    hwr_done_addr,
    hwr_cancel,
    hwr_cmd_block,
    hwr_pr_wait,
    hwr_done_pr,
    owr_cmd_valid,
    owr_cmd_ready,
    owr_cmd_pasid,
    owr_cmd_priv,
    owr_cmd_addr,
    owr_cmd_len,
    owr_wr_valid,
    owr_wr_ready,
    owr_wr_data,
    owr_done_valid,
    owr_done_status,
    owr_done_bytes,
    owr_done_addr,
    owr_cancel,
    owr_cmd_block,
    owr_pr_wait,
    owr_done_pr,
    erd_cmd_valid,
    erd_cmd_ready,
    erd_cmd_pasid,
    erd_cmd_priv,
    erd_cmd_addr,
    erd_cmd_len,
    erd_rd_valid,
    erd_rd_ready,
    erd_rd_data,
    erd_rd_last,
    erd_done_valid,
    erd_done_status,
    erd_done_bytes,
    erd_done_addr,
    erd_cancel,
    erd_cmd_block,
    erd_pr_wait,
    erd_done_pr,
    ewr_cmd_valid,
    ewr_cmd_ready,
    ewr_cmd_pasid,
    ewr_cmd_priv,
    ewr_cmd_addr,
    ewr_cmd_len,
    ewr_wr_valid,
    ewr_wr_ready,
    ewr_wr_data,
    ewr_done_valid,
    ewr_done_status,
    ewr_done_bytes,
    ewr_done_addr,
    ewr_cancel,
    ewr_cmd_block,
    ewr_pr_wait,
    ewr_done_pr,
    rec_cmd_valid,
    rec_cmd_ready,
    rec_cmd_pasid,
    rec_cmd_priv,
    rec_cmd_addr,
    rec_cmd_len,
    rec_wr_valid,
    rec_wr_ready,
    rec_wr_data,
    rec_done_valid,
    rec_done_status,
    rec_done_bytes,
    rec_done_addr,
    rec_cancel,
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
    cfg_pr_alloc,
    stat_pr_sent,
    stat_pr_failed,
    prlog_valid,
    prlog_tag
);
  parameter DEC_NUM = 2;

  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;

  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [ADDR_W-1:0] m_awaddr;
  output wire [AXI_LEN_W-1:0] m_awlen;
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
  // Only bit 1 of a response is used, since SLVERR and DECERR end a stream
  // alike
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_RESP_W-1:0] m_bresp;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [ADDR_W-1:0] m_araddr;
  output wire [AXI_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  output wire [MEM_USER_W-1:0] m_aruser;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [BEAT_W-1:0] m_rdata;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AXI_RESP_W-1:0] m_rresp;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_rlast;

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

  // Streams of each decoder pipeline, pipeline p in [p*w +: w]
  input wire [DEC_NUM-1:0] rin_cmd_valid;
  output wire [DEC_NUM-1:0] rin_cmd_ready;
  input wire [DEC_NUM*PASID_W-1:0] rin_cmd_pasid;
  input wire [DEC_NUM-1:0] rin_cmd_priv;
  input wire [DEC_NUM*ADDR_W-1:0] rin_cmd_addr;
  input wire [DEC_NUM*LEN_W-1:0] rin_cmd_len;
  output wire [DEC_NUM-1:0] rin_rd_valid;
  input wire [DEC_NUM-1:0] rin_rd_ready;
  output wire [DEC_NUM*BEAT_W-1:0] rin_rd_data;
  output wire [DEC_NUM-1:0] rin_rd_last;
  output wire [DEC_NUM-1:0] rin_done_valid;
  output wire [DEC_NUM*DMA_STATUS_W-1:0] rin_done_status;
  output wire [DEC_NUM*LEN_W-1:0] rin_done_bytes;
  output wire [DEC_NUM*ADDR_W-1:0] rin_done_addr;
  input wire [DEC_NUM-1:0] rin_cancel;
  input wire [DEC_NUM-1:0] rin_cmd_block;
  output wire [DEC_NUM-1:0] rin_pr_wait;
  output wire [DEC_NUM*PR_OUT_W-1:0] rin_done_pr;

  input wire [DEC_NUM-1:0] hrd_cmd_valid;
  output wire [DEC_NUM-1:0] hrd_cmd_ready;
  input wire [DEC_NUM*PASID_W-1:0] hrd_cmd_pasid;
  input wire [DEC_NUM-1:0] hrd_cmd_priv;
  input wire [DEC_NUM*ADDR_W-1:0] hrd_cmd_addr;
  input wire [DEC_NUM*LEN_W-1:0] hrd_cmd_len;
  output wire [DEC_NUM-1:0] hrd_rd_valid;
  input wire [DEC_NUM-1:0] hrd_rd_ready;
  output wire [DEC_NUM*BEAT_W-1:0] hrd_rd_data;
  output wire [DEC_NUM-1:0] hrd_rd_last;
  output wire [DEC_NUM-1:0] hrd_done_valid;
  output wire [DEC_NUM*DMA_STATUS_W-1:0] hrd_done_status;
  output wire [DEC_NUM*LEN_W-1:0] hrd_done_bytes;
  output wire [DEC_NUM*ADDR_W-1:0] hrd_done_addr;
  input wire [DEC_NUM-1:0] hrd_cancel;
  input wire [DEC_NUM-1:0] hrd_cmd_block;
  output wire [DEC_NUM-1:0] hrd_pr_wait;
  output wire [DEC_NUM*PR_OUT_W-1:0] hrd_done_pr;

  input wire [DEC_NUM-1:0] hwr_cmd_valid;
  output wire [DEC_NUM-1:0] hwr_cmd_ready;
  input wire [DEC_NUM*PASID_W-1:0] hwr_cmd_pasid;
  input wire [DEC_NUM-1:0] hwr_cmd_priv;
  input wire [DEC_NUM*ADDR_W-1:0] hwr_cmd_addr;
  input wire [DEC_NUM*LEN_W-1:0] hwr_cmd_len;
  input wire [DEC_NUM-1:0] hwr_wr_valid;
  output wire [DEC_NUM-1:0] hwr_wr_ready;
  input wire [DEC_NUM*BEAT_W-1:0] hwr_wr_data;
  output wire [DEC_NUM-1:0] hwr_done_valid;
  output wire [DEC_NUM*DMA_STATUS_W-1:0] hwr_done_status;
  output wire [DEC_NUM*LEN_W-1:0] hwr_done_bytes;
  output wire [DEC_NUM*ADDR_W-1:0] hwr_done_addr;
  input wire [DEC_NUM-1:0] hwr_cancel;
  input wire [DEC_NUM-1:0] hwr_cmd_block;
  output wire [DEC_NUM-1:0] hwr_pr_wait;
  output wire [DEC_NUM*PR_OUT_W-1:0] hwr_done_pr;

  input wire [DEC_NUM-1:0] owr_cmd_valid;
  output wire [DEC_NUM-1:0] owr_cmd_ready;
  input wire [DEC_NUM*PASID_W-1:0] owr_cmd_pasid;
  input wire [DEC_NUM-1:0] owr_cmd_priv;
  input wire [DEC_NUM*ADDR_W-1:0] owr_cmd_addr;
  input wire [DEC_NUM*LEN_W-1:0] owr_cmd_len;
  input wire [DEC_NUM-1:0] owr_wr_valid;
  output wire [DEC_NUM-1:0] owr_wr_ready;
  input wire [DEC_NUM*BEAT_W-1:0] owr_wr_data;
  output wire [DEC_NUM-1:0] owr_done_valid;
  output wire [DEC_NUM*DMA_STATUS_W-1:0] owr_done_status;
  output wire [DEC_NUM*LEN_W-1:0] owr_done_bytes;
  output wire [DEC_NUM*ADDR_W-1:0] owr_done_addr;
  input wire [DEC_NUM-1:0] owr_cancel;
  input wire [DEC_NUM-1:0] owr_cmd_block;
  output wire [DEC_NUM-1:0] owr_pr_wait;
  output wire [DEC_NUM*PR_OUT_W-1:0] owr_done_pr;

  // Shared streams
  input wire erd_cmd_valid;
  output wire erd_cmd_ready;
  input wire [PASID_W-1:0] erd_cmd_pasid;
  input wire erd_cmd_priv;
  input wire [ADDR_W-1:0] erd_cmd_addr;
  input wire [LEN_W-1:0] erd_cmd_len;
  output wire erd_rd_valid;
  input wire erd_rd_ready;
  output wire [BEAT_W-1:0] erd_rd_data;
  output wire erd_rd_last;
  output wire erd_done_valid;
  output wire [DMA_STATUS_W-1:0] erd_done_status;
  output wire [LEN_W-1:0] erd_done_bytes;
  output wire [ADDR_W-1:0] erd_done_addr;
  input wire erd_cancel;
  input wire erd_cmd_block;
  output wire erd_pr_wait;
  output wire [PR_OUT_W-1:0] erd_done_pr;

  input wire ewr_cmd_valid;
  output wire ewr_cmd_ready;
  input wire [PASID_W-1:0] ewr_cmd_pasid;
  input wire ewr_cmd_priv;
  input wire [ADDR_W-1:0] ewr_cmd_addr;
  input wire [LEN_W-1:0] ewr_cmd_len;
  input wire ewr_wr_valid;
  output wire ewr_wr_ready;
  input wire [BEAT_W-1:0] ewr_wr_data;
  output wire ewr_done_valid;
  output wire [DMA_STATUS_W-1:0] ewr_done_status;
  output wire [LEN_W-1:0] ewr_done_bytes;
  output wire [ADDR_W-1:0] ewr_done_addr;
  input wire ewr_cancel;
  input wire ewr_cmd_block;
  output wire ewr_pr_wait;
  output wire [PR_OUT_W-1:0] ewr_done_pr;

  input wire rec_cmd_valid;
  output wire rec_cmd_ready;
  input wire [PASID_W-1:0] rec_cmd_pasid;
  input wire rec_cmd_priv;
  input wire [ADDR_W-1:0] rec_cmd_addr;
  input wire [LEN_W-1:0] rec_cmd_len;
  input wire rec_wr_valid;
  output wire rec_wr_ready;
  input wire [BEAT_W-1:0] rec_wr_data;
  output wire rec_done_valid;
  output wire [DMA_STATUS_W-1:0] rec_done_status;
  output wire [LEN_W-1:0] rec_done_bytes;
  output wire [ADDR_W-1:0] rec_done_addr;
  input wire rec_cancel;

  // Page request streams, configuration and events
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
  input wire [PR_ALLOC_W-1:0] cfg_pr_alloc;
  output wire stat_pr_sent;
  output wire stat_pr_failed;
  output wire prlog_valid;
  output wire [PR_TAG_W-1:0] prlog_tag;

  localparam CLIENTS = PIPE_STREAMS * DEC_NUM + SHARED_STREAMS;
  localparam READS = PIPE_READS * DEC_NUM + SHARED_READS;
  localparam WRITES = PIPE_WRITES * DEC_NUM + SHARED_WRITES;
  localparam ERD_CLIENT = CLIENT_ENC_RD;
  localparam EWR_CLIENT = CLIENT_ENC_WR;
  localparam REC_CLIENT = CLIENT_REC_WR;
  localparam ERD_PORT = READS - 1;
  localparam EWR_PORT = WRITES - 2;
  localparam REC_PORT = WRITES - 1;
  localparam [MEM_ID_W-1:0] ERD_ID = CLIENT_ENC_RD;
  localparam [MEM_ID_W-1:0] EWR_ID = CLIENT_ENC_WR;
  localparam [MEM_ID_W-1:0] REC_ID = CLIENT_REC_WR;
  localparam integer ERD_TAG = CLIENT_ENC_RD;
  localparam integer EWR_TAG = CLIENT_ENC_WR;
  localparam TAGS = (DEC_NUM > 1) ? CLIENT_PIPE1 * (DEC_NUM - 1) + PIPE_STREAMS : PIPE_STREAMS + 2;

  reg live;

  // Lookup requests of every stream
  wire [CLIENTS-1:0] lk_req;
  wire [CLIENTS*PASID_W-1:0] lk_pasid;
  wire [CLIENTS-1:0] lk_priv;
  wire [CLIENTS*VPN_W-1:0] lk_vpn;
  wire [CLIENTS-1:0] lk_force;
  wire [CLIENTS-1:0] lk_grant;
  wire [CLIENTS-1:0] client_write;
  wire [CLIENTS-1:0] res_mine;
  wire lk_valid_q;
  wire [CLIENT_W-1:0] lk_client_q;
  wire [PASID_W-1:0] lk_pasid_q;
  wire lk_priv_q;
  wire [VPN_W-1:0] lk_vpn_q;
  wire lk_write_q;
  wire lk_force_q;

  // Page requests by tag
  wire [TAGS-1:0] pr_req;
  wire [TAGS*PASID_W-1:0] pr_pasid;
  wire [TAGS-1:0] pr_priv;
  wire [TAGS*VPN_W-1:0] pr_vpn;
  wire [TAGS-1:0] pr_grant;
  wire [TAGS-1:0] pr_rsp_valid;
  wire [PR_CODE_W-1:0] pr_rsp_code;

  // Translation cache answers
  wire res_valid;
  wire [CLIENT_W-1:0] res_client;
  wire [XL_KIND_W-1:0] res_kind;
  wire [VPN_W-1:0] res_ppn;
  wire [ATC_ENTRY_W-1:0] res_entry;
  wire [XTAG_W-1:0] res_slot;
  wire wake_cpl_valid;
  wire [XTAG_W-1:0] wake_cpl_slot;
  wire wake_cpl_fault;
  wire wake_inst_valid;
  wire [XTAG_W-1:0] wake_inst_slot;
  wire ret_rd_valid;
  wire [ATC_ENTRY_W-1:0] ret_rd_entry;
  wire ret_wr_valid;
  wire [ATC_ENTRY_W-1:0] ret_wr_entry;

  // Read issue
  wire [READS-1:0] ar_req;
  wire [READS*ADDR_W-1:0] ar_addr;
  wire [READS*AXI_LEN_W-1:0] ar_len;
  wire [READS*PASID_W-1:0] ar_pasid;
  wire [READS-1:0] ar_priv;
  wire [READS-1:0] ar_grant;
  wire [READS*MEM_ID_W-1:0] read_id;
  wire [READS-1:0] r_mine;
  wire [READS*ATC_ENTRY_W-1:0] rd_ret_entry;

  // Write issue
  wire [WRITES-1:0] aw_req;
  wire [WRITES*ADDR_W-1:0] aw_addr;
  wire [WRITES*AXI_LEN_W-1:0] aw_len;
  wire [WRITES*PASID_W-1:0] aw_pasid;
  wire [WRITES-1:0] aw_priv;
  wire [WRITES-1:0] aw_grant;
  wire [WRITES*MEM_ID_W-1:0] write_id;
  wire [WRITES-1:0] w_valid;
  wire [WRITES*BEAT_W-1:0] w_data;
  wire [WRITES*STRB_W-1:0] w_strb;
  wire [WRITES-1:0] w_pop;
  wire [WRITES-1:0] b_mine;
  wire [WRITES*ATC_ENTRY_W-1:0] wr_ret_entry;

  genvar p;

  // Refuse a pipeline count that the AXI IDs do not cover
  // An illegal DEC_NUM instances a module that does not exist, the one
  // elaboration-time stop that Verilog-2005 gives every tool.
  generate
    if ((DEC_NUM < 1) || (DEC_NUM > DEC_NUM_MAX)) begin : g_dec_num_check
      lgz_dma_dec_num_must_be_1_or_2 u_dec_num_check ();
    end
  endgenerate

  // Hold every ready low until the cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Arbitrate lookups
  lgz_dma_lookup #(
      .CLIENTS(CLIENTS)
  ) u_lookup (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (lk_req),
      .req_pasid(lk_pasid),
      .req_priv (lk_priv),
      .req_vpn  (lk_vpn),
      .req_write(client_write),
      .req_force(lk_force),
      .grant    (lk_grant),
      .lk_valid (lk_valid_q),
      .lk_client(lk_client_q),
      .lk_pasid (lk_pasid_q),
      .lk_priv  (lk_priv_q),
      .lk_vpn   (lk_vpn_q),
      .lk_write (lk_write_q),
      .lk_force (lk_force_q)
  );

  assign res_mine = res_valid ? {{(CLIENTS - 1) {1'b0}}, 1'b1} << res_client : {CLIENTS{1'b0}};

  lgz_atc u_atc (
      .clk              (clk),
      .rst_n            (rst_n),
      .lk_valid         (lk_valid_q),
      .lk_client        (lk_client_q),
      .lk_pasid         (lk_pasid_q),
      .lk_priv          (lk_priv_q),
      .lk_vpn           (lk_vpn_q),
      .lk_write         (lk_write_q),
      .lk_force         (lk_force_q),
      .res_valid        (res_valid),
      .res_client       (res_client),
      .res_kind         (res_kind),
      .res_ppn          (res_ppn),
      .res_entry        (res_entry),
      .res_slot         (res_slot),
      .wake_cpl_valid   (wake_cpl_valid),
      .wake_cpl_slot    (wake_cpl_slot),
      .wake_cpl_fault   (wake_cpl_fault),
      .wake_inst_valid  (wake_inst_valid),
      .wake_inst_slot   (wake_inst_slot),
      .ret_rd_valid     (ret_rd_valid),
      .ret_rd_entry     (ret_rd_entry),
      .ret_wr_valid     (ret_wr_valid),
      .ret_wr_entry     (ret_wr_entry),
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
      .inv_cpl_tag      (inv_cpl_tag)
  );

  // Serve the four streams of each decoder pipeline
  generate
    for (p = 0; p < DEC_NUM; p = p + 1) begin : g_pipe
      localparam integer FIRST_CLIENT = (p == 0) ? 0 : PIPE_STREAMS * p + SHARED_STREAMS;
      localparam integer RIN_CLIENT = FIRST_CLIENT + CLIENT_RDM_IN;
      localparam integer HRD_CLIENT = FIRST_CLIENT + CLIENT_HARQ_RD;
      localparam integer HWR_CLIENT = FIRST_CLIENT + CLIENT_HARQ_WR;
      localparam integer OWR_CLIENT = FIRST_CLIENT + CLIENT_OUT_WR;
      localparam integer RIN_PORT = PIPE_READS * p;
      localparam integer HRD_PORT = PIPE_READS * p + 1;
      localparam integer HWR_PORT = PIPE_WRITES * p;
      localparam integer OWR_PORT = PIPE_WRITES * p + 1;
      localparam [MEM_ID_W-1:0] RIN_ID = CLIENT_PIPE1 * p + CLIENT_RDM_IN;
      localparam [MEM_ID_W-1:0] HRD_ID = CLIENT_PIPE1 * p + CLIENT_HARQ_RD;
      localparam [MEM_ID_W-1:0] HWR_ID = CLIENT_PIPE1 * p + CLIENT_HARQ_WR;
      localparam [MEM_ID_W-1:0] OWR_ID = CLIENT_PIPE1 * p + CLIENT_OUT_WR;
      localparam integer RIN_TAG = CLIENT_PIPE1 * p + CLIENT_RDM_IN;
      localparam integer HRD_TAG = CLIENT_PIPE1 * p + CLIENT_HARQ_RD;
      localparam integer HWR_TAG = CLIENT_PIPE1 * p + CLIENT_HARQ_WR;
      localparam integer OWR_TAG = CLIENT_PIPE1 * p + CLIENT_OUT_WR;

      assign client_write[RIN_CLIENT] = 1'b0;
      assign client_write[HRD_CLIENT] = 1'b0;
      assign client_write[HWR_CLIENT] = 1'b1;
      assign client_write[OWR_CLIENT] = 1'b1;
      assign read_id[RIN_PORT*MEM_ID_W+:MEM_ID_W] = RIN_ID;
      assign read_id[HRD_PORT*MEM_ID_W+:MEM_ID_W] = HRD_ID;
      assign write_id[HWR_PORT*MEM_ID_W+:MEM_ID_W] = HWR_ID;
      assign write_id[OWR_PORT*MEM_ID_W+:MEM_ID_W] = OWR_ID;
      assign pr_pasid[RIN_TAG*PASID_W+:PASID_W] = lk_pasid[RIN_CLIENT*PASID_W+:PASID_W];
      assign pr_pasid[HRD_TAG*PASID_W+:PASID_W] = lk_pasid[HRD_CLIENT*PASID_W+:PASID_W];
      assign pr_pasid[HWR_TAG*PASID_W+:PASID_W] = lk_pasid[HWR_CLIENT*PASID_W+:PASID_W];
      assign pr_pasid[OWR_TAG*PASID_W+:PASID_W] = lk_pasid[OWR_CLIENT*PASID_W+:PASID_W];
      assign pr_priv[RIN_TAG] = lk_priv[RIN_CLIENT];
      assign pr_priv[HRD_TAG] = lk_priv[HRD_CLIENT];
      assign pr_priv[HWR_TAG] = lk_priv[HWR_CLIENT];
      assign pr_priv[OWR_TAG] = lk_priv[OWR_CLIENT];
      assign pr_vpn[RIN_TAG*VPN_W+:VPN_W] = lk_vpn[RIN_CLIENT*VPN_W+:VPN_W];
      assign pr_vpn[HRD_TAG*VPN_W+:VPN_W] = lk_vpn[HRD_CLIENT*VPN_W+:VPN_W];
      assign pr_vpn[HWR_TAG*VPN_W+:VPN_W] = lk_vpn[HWR_CLIENT*VPN_W+:VPN_W];
      assign pr_vpn[OWR_TAG*VPN_W+:VPN_W] = lk_vpn[OWR_CLIENT*VPN_W+:VPN_W];

      lgz_dma_rd u_rin (
          .clk            (clk),
          .rst_n          (rst_n),
          .live           (live),
          .cmd_valid      (rin_cmd_valid[p]),
          .cmd_ready      (rin_cmd_ready[p]),
          .cmd_pasid      (rin_cmd_pasid[p*PASID_W+:PASID_W]),
          .cmd_priv       (rin_cmd_priv[p]),
          .cmd_addr       (rin_cmd_addr[p*ADDR_W+:ADDR_W]),
          .cmd_len        (rin_cmd_len[p*LEN_W+:LEN_W]),
          .rd_valid       (rin_rd_valid[p]),
          .rd_ready       (rin_rd_ready[p]),
          .rd_data        (rin_rd_data[p*BEAT_W+:BEAT_W]),
          .rd_last        (rin_rd_last[p]),
          .done_valid     (rin_done_valid[p]),
          .done_status    (rin_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
          .done_bytes     (rin_done_bytes[p*LEN_W+:LEN_W]),
          .done_addr      (rin_done_addr[p*ADDR_W+:ADDR_W]),
          .cancel         (rin_cancel[p]),
          .cmd_block      (rin_cmd_block[p]),
          .pr_wait        (rin_pr_wait[p]),
          .done_pr        (rin_done_pr[p*PR_OUT_W+:PR_OUT_W]),
          .lk_req         (lk_req[RIN_CLIENT]),
          .lk_pasid       (lk_pasid[RIN_CLIENT*PASID_W+:PASID_W]),
          .lk_priv        (lk_priv[RIN_CLIENT]),
          .lk_vpn         (lk_vpn[RIN_CLIENT*VPN_W+:VPN_W]),
          .lk_force       (lk_force[RIN_CLIENT]),
          .lk_grant       (lk_grant[RIN_CLIENT]),
          .res_valid      (res_mine[RIN_CLIENT]),
          .res_kind       (res_kind),
          .res_ppn        (res_ppn),
          .res_entry      (res_entry),
          .res_slot       (res_slot),
          .wake_cpl_valid (wake_cpl_valid),
          .wake_cpl_slot  (wake_cpl_slot),
          .wake_cpl_fault (wake_cpl_fault),
          .wake_inst_valid(wake_inst_valid),
          .wake_inst_slot (wake_inst_slot),
          .ar_req         (ar_req[RIN_PORT]),
          .ar_addr        (ar_addr[RIN_PORT*ADDR_W+:ADDR_W]),
          .ar_len         (ar_len[RIN_PORT*AXI_LEN_W+:AXI_LEN_W]),
          .ar_pasid       (ar_pasid[RIN_PORT*PASID_W+:PASID_W]),
          .ar_priv        (ar_priv[RIN_PORT]),
          .ar_grant       (ar_grant[RIN_PORT]),
          .r_valid        (r_mine[RIN_PORT]),
          .r_data         (m_rdata),
          .r_error        (m_rresp[1]),
          .r_last         (m_rlast),
          .ret_entry      (rd_ret_entry[RIN_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
          .pr_req         (pr_req[RIN_TAG]),
          .pr_grant       (pr_grant[RIN_TAG]),
          .pr_rsp_valid   (pr_rsp_valid[RIN_TAG]),
          .pr_rsp_code    (pr_rsp_code)
      );

      lgz_dma_rd u_hrd (
          .clk            (clk),
          .rst_n          (rst_n),
          .live           (live),
          .cmd_valid      (hrd_cmd_valid[p]),
          .cmd_ready      (hrd_cmd_ready[p]),
          .cmd_pasid      (hrd_cmd_pasid[p*PASID_W+:PASID_W]),
          .cmd_priv       (hrd_cmd_priv[p]),
          .cmd_addr       (hrd_cmd_addr[p*ADDR_W+:ADDR_W]),
          .cmd_len        (hrd_cmd_len[p*LEN_W+:LEN_W]),
          .rd_valid       (hrd_rd_valid[p]),
          .rd_ready       (hrd_rd_ready[p]),
          .rd_data        (hrd_rd_data[p*BEAT_W+:BEAT_W]),
          .rd_last        (hrd_rd_last[p]),
          .done_valid     (hrd_done_valid[p]),
          .done_status    (hrd_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
          .done_bytes     (hrd_done_bytes[p*LEN_W+:LEN_W]),
          .done_addr      (hrd_done_addr[p*ADDR_W+:ADDR_W]),
          .cancel         (hrd_cancel[p]),
          .cmd_block      (hrd_cmd_block[p]),
          .pr_wait        (hrd_pr_wait[p]),
          .done_pr        (hrd_done_pr[p*PR_OUT_W+:PR_OUT_W]),
          .lk_req         (lk_req[HRD_CLIENT]),
          .lk_pasid       (lk_pasid[HRD_CLIENT*PASID_W+:PASID_W]),
          .lk_priv        (lk_priv[HRD_CLIENT]),
          .lk_vpn         (lk_vpn[HRD_CLIENT*VPN_W+:VPN_W]),
          .lk_force       (lk_force[HRD_CLIENT]),
          .lk_grant       (lk_grant[HRD_CLIENT]),
          .res_valid      (res_mine[HRD_CLIENT]),
          .res_kind       (res_kind),
          .res_ppn        (res_ppn),
          .res_entry      (res_entry),
          .res_slot       (res_slot),
          .wake_cpl_valid (wake_cpl_valid),
          .wake_cpl_slot  (wake_cpl_slot),
          .wake_cpl_fault (wake_cpl_fault),
          .wake_inst_valid(wake_inst_valid),
          .wake_inst_slot (wake_inst_slot),
          .ar_req         (ar_req[HRD_PORT]),
          .ar_addr        (ar_addr[HRD_PORT*ADDR_W+:ADDR_W]),
          .ar_len         (ar_len[HRD_PORT*AXI_LEN_W+:AXI_LEN_W]),
          .ar_pasid       (ar_pasid[HRD_PORT*PASID_W+:PASID_W]),
          .ar_priv        (ar_priv[HRD_PORT]),
          .ar_grant       (ar_grant[HRD_PORT]),
          .r_valid        (r_mine[HRD_PORT]),
          .r_data         (m_rdata),
          .r_error        (m_rresp[1]),
          .r_last         (m_rlast),
          .ret_entry      (rd_ret_entry[HRD_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
          .pr_req         (pr_req[HRD_TAG]),
          .pr_grant       (pr_grant[HRD_TAG]),
          .pr_rsp_valid   (pr_rsp_valid[HRD_TAG]),
          .pr_rsp_code    (pr_rsp_code)
      );

      lgz_dma_wr u_hwr (
          .clk            (clk),
          .rst_n          (rst_n),
          .live           (live),
          .cmd_valid      (hwr_cmd_valid[p]),
          .cmd_ready      (hwr_cmd_ready[p]),
          .cmd_pasid      (hwr_cmd_pasid[p*PASID_W+:PASID_W]),
          .cmd_priv       (hwr_cmd_priv[p]),
          .cmd_addr       (hwr_cmd_addr[p*ADDR_W+:ADDR_W]),
          .cmd_len        (hwr_cmd_len[p*LEN_W+:LEN_W]),
          .wr_valid       (hwr_wr_valid[p]),
          .wr_ready       (hwr_wr_ready[p]),
          .wr_data        (hwr_wr_data[p*BEAT_W+:BEAT_W]),
          .done_valid     (hwr_done_valid[p]),
          .done_status    (hwr_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
          .done_bytes     (hwr_done_bytes[p*LEN_W+:LEN_W]),
          .done_addr      (hwr_done_addr[p*ADDR_W+:ADDR_W]),
          .cancel         (hwr_cancel[p]),
          .cmd_block      (hwr_cmd_block[p]),
          .pr_wait        (hwr_pr_wait[p]),
          .done_pr        (hwr_done_pr[p*PR_OUT_W+:PR_OUT_W]),
          .lk_req         (lk_req[HWR_CLIENT]),
          .lk_pasid       (lk_pasid[HWR_CLIENT*PASID_W+:PASID_W]),
          .lk_priv        (lk_priv[HWR_CLIENT]),
          .lk_vpn         (lk_vpn[HWR_CLIENT*VPN_W+:VPN_W]),
          .lk_force       (lk_force[HWR_CLIENT]),
          .lk_grant       (lk_grant[HWR_CLIENT]),
          .res_valid      (res_mine[HWR_CLIENT]),
          .res_kind       (res_kind),
          .res_ppn        (res_ppn),
          .res_entry      (res_entry),
          .res_slot       (res_slot),
          .wake_cpl_valid (wake_cpl_valid),
          .wake_cpl_slot  (wake_cpl_slot),
          .wake_cpl_fault (wake_cpl_fault),
          .wake_inst_valid(wake_inst_valid),
          .wake_inst_slot (wake_inst_slot),
          .aw_req         (aw_req[HWR_PORT]),
          .aw_addr        (aw_addr[HWR_PORT*ADDR_W+:ADDR_W]),
          .aw_len         (aw_len[HWR_PORT*AXI_LEN_W+:AXI_LEN_W]),
          .aw_pasid       (aw_pasid[HWR_PORT*PASID_W+:PASID_W]),
          .aw_priv        (aw_priv[HWR_PORT]),
          .aw_grant       (aw_grant[HWR_PORT]),
          .w_valid        (w_valid[HWR_PORT]),
          .w_data         (w_data[HWR_PORT*BEAT_W+:BEAT_W]),
          .w_strb         (w_strb[HWR_PORT*STRB_W+:STRB_W]),
          .w_pop          (w_pop[HWR_PORT]),
          .b_valid        (b_mine[HWR_PORT]),
          .b_error        (m_bresp[1]),
          .ret_entry      (wr_ret_entry[HWR_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
          .pr_req         (pr_req[HWR_TAG]),
          .pr_grant       (pr_grant[HWR_TAG]),
          .pr_rsp_valid   (pr_rsp_valid[HWR_TAG]),
          .pr_rsp_code    (pr_rsp_code)
      );

      lgz_dma_wr u_owr (
          .clk            (clk),
          .rst_n          (rst_n),
          .live           (live),
          .cmd_valid      (owr_cmd_valid[p]),
          .cmd_ready      (owr_cmd_ready[p]),
          .cmd_pasid      (owr_cmd_pasid[p*PASID_W+:PASID_W]),
          .cmd_priv       (owr_cmd_priv[p]),
          .cmd_addr       (owr_cmd_addr[p*ADDR_W+:ADDR_W]),
          .cmd_len        (owr_cmd_len[p*LEN_W+:LEN_W]),
          .wr_valid       (owr_wr_valid[p]),
          .wr_ready       (owr_wr_ready[p]),
          .wr_data        (owr_wr_data[p*BEAT_W+:BEAT_W]),
          .done_valid     (owr_done_valid[p]),
          .done_status    (owr_done_status[p*DMA_STATUS_W+:DMA_STATUS_W]),
          .done_bytes     (owr_done_bytes[p*LEN_W+:LEN_W]),
          .done_addr      (owr_done_addr[p*ADDR_W+:ADDR_W]),
          .cancel         (owr_cancel[p]),
          .cmd_block      (owr_cmd_block[p]),
          .pr_wait        (owr_pr_wait[p]),
          .done_pr        (owr_done_pr[p*PR_OUT_W+:PR_OUT_W]),
          .lk_req         (lk_req[OWR_CLIENT]),
          .lk_pasid       (lk_pasid[OWR_CLIENT*PASID_W+:PASID_W]),
          .lk_priv        (lk_priv[OWR_CLIENT]),
          .lk_vpn         (lk_vpn[OWR_CLIENT*VPN_W+:VPN_W]),
          .lk_force       (lk_force[OWR_CLIENT]),
          .lk_grant       (lk_grant[OWR_CLIENT]),
          .res_valid      (res_mine[OWR_CLIENT]),
          .res_kind       (res_kind),
          .res_ppn        (res_ppn),
          .res_entry      (res_entry),
          .res_slot       (res_slot),
          .wake_cpl_valid (wake_cpl_valid),
          .wake_cpl_slot  (wake_cpl_slot),
          .wake_cpl_fault (wake_cpl_fault),
          .wake_inst_valid(wake_inst_valid),
          .wake_inst_slot (wake_inst_slot),
          .aw_req         (aw_req[OWR_PORT]),
          .aw_addr        (aw_addr[OWR_PORT*ADDR_W+:ADDR_W]),
          .aw_len         (aw_len[OWR_PORT*AXI_LEN_W+:AXI_LEN_W]),
          .aw_pasid       (aw_pasid[OWR_PORT*PASID_W+:PASID_W]),
          .aw_priv        (aw_priv[OWR_PORT]),
          .aw_grant       (aw_grant[OWR_PORT]),
          .w_valid        (w_valid[OWR_PORT]),
          .w_data         (w_data[OWR_PORT*BEAT_W+:BEAT_W]),
          .w_strb         (w_strb[OWR_PORT*STRB_W+:STRB_W]),
          .w_pop          (w_pop[OWR_PORT]),
          .b_valid        (b_mine[OWR_PORT]),
          .b_error        (m_bresp[1]),
          .ret_entry      (wr_ret_entry[OWR_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
          .pr_req         (pr_req[OWR_TAG]),
          .pr_grant       (pr_grant[OWR_TAG]),
          .pr_rsp_valid   (pr_rsp_valid[OWR_TAG]),
          .pr_rsp_code    (pr_rsp_code)
      );
    end
  endgenerate

  // Serve the encoder and record streams
  assign client_write[ERD_CLIENT] = 1'b0;
  assign client_write[EWR_CLIENT] = 1'b1;
  assign client_write[REC_CLIENT] = 1'b1;
  assign read_id[ERD_PORT*MEM_ID_W+:MEM_ID_W] = ERD_ID;
  assign write_id[EWR_PORT*MEM_ID_W+:MEM_ID_W] = EWR_ID;
  assign write_id[REC_PORT*MEM_ID_W+:MEM_ID_W] = REC_ID;
  assign pr_pasid[ERD_TAG*PASID_W+:PASID_W] = lk_pasid[ERD_CLIENT*PASID_W+:PASID_W];
  assign pr_pasid[EWR_TAG*PASID_W+:PASID_W] = lk_pasid[EWR_CLIENT*PASID_W+:PASID_W];
  assign pr_priv[ERD_TAG] = lk_priv[ERD_CLIENT];
  assign pr_priv[EWR_TAG] = lk_priv[EWR_CLIENT];
  assign pr_vpn[ERD_TAG*VPN_W+:VPN_W] = lk_vpn[ERD_CLIENT*VPN_W+:VPN_W];
  assign pr_vpn[EWR_TAG*VPN_W+:VPN_W] = lk_vpn[EWR_CLIENT*VPN_W+:VPN_W];

  // Tie off the record's tag and tag 7, which no stream uses
  generate
    if (TAGS > CLIENT_PIPE1) begin : g_idle_tags
      assign pr_req[CLIENT_PIPE1-1:CLIENT_REC_WR] = {(CLIENT_PIPE1 - CLIENT_REC_WR) {1'b0}};
      assign pr_pasid[CLIENT_PIPE1*PASID_W-1:CLIENT_REC_WR*PASID_W] =
          {((CLIENT_PIPE1 - CLIENT_REC_WR) * PASID_W) {1'b0}};
      assign pr_priv[CLIENT_PIPE1-1:CLIENT_REC_WR] = {(CLIENT_PIPE1 - CLIENT_REC_WR) {1'b0}};
      assign pr_vpn[CLIENT_PIPE1*VPN_W-1:CLIENT_REC_WR*VPN_W] =
          {((CLIENT_PIPE1 - CLIENT_REC_WR) * VPN_W) {1'b0}};
    end
  endgenerate

  // Send page requests and route their responses
  lgz_dma_page #(
      .DEC_NUM(DEC_NUM)
  ) u_page (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live),
      .cfg_pr_alloc  (cfg_pr_alloc),
      .req           (pr_req),
      .req_pasid     (pr_pasid),
      .req_priv      (pr_priv),
      .req_vpn       (pr_vpn),
      .grant         (pr_grant),
      .rsp_valid     (pr_rsp_valid),
      .rsp_code      (pr_rsp_code),
      .preq_valid    (preq_valid),
      .preq_ready    (preq_ready),
      .preq_tag      (preq_tag),
      .preq_pasid    (preq_pasid),
      .preq_priv     (preq_priv),
      .preq_vpn      (preq_vpn),
      .preq_write    (preq_write),
      .prsp_valid    (prsp_valid),
      .prsp_ready    (prsp_ready),
      .prsp_tag      (prsp_tag),
      .prsp_code     (prsp_code),
      .stat_pr_sent  (stat_pr_sent),
      .stat_pr_failed(stat_pr_failed),
      .prlog_valid   (prlog_valid),
      .prlog_tag     (prlog_tag)
  );

  lgz_dma_rd u_erd (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (erd_cmd_valid),
      .cmd_ready      (erd_cmd_ready),
      .cmd_pasid      (erd_cmd_pasid),
      .cmd_priv       (erd_cmd_priv),
      .cmd_addr       (erd_cmd_addr),
      .cmd_len        (erd_cmd_len),
      .rd_valid       (erd_rd_valid),
      .rd_ready       (erd_rd_ready),
      .rd_data        (erd_rd_data),
      .rd_last        (erd_rd_last),
      .done_valid     (erd_done_valid),
      .done_status    (erd_done_status),
      .done_bytes     (erd_done_bytes),
      .done_addr      (erd_done_addr),
      .cancel         (erd_cancel),
      .cmd_block      (erd_cmd_block),
      .pr_wait        (erd_pr_wait),
      .done_pr        (erd_done_pr),
      .lk_req         (lk_req[ERD_CLIENT]),
      .lk_pasid       (lk_pasid[ERD_CLIENT*PASID_W+:PASID_W]),
      .lk_priv        (lk_priv[ERD_CLIENT]),
      .lk_vpn         (lk_vpn[ERD_CLIENT*VPN_W+:VPN_W]),
      .lk_force       (lk_force[ERD_CLIENT]),
      .lk_grant       (lk_grant[ERD_CLIENT]),
      .res_valid      (res_mine[ERD_CLIENT]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ar_req         (ar_req[ERD_PORT]),
      .ar_addr        (ar_addr[ERD_PORT*ADDR_W+:ADDR_W]),
      .ar_len         (ar_len[ERD_PORT*AXI_LEN_W+:AXI_LEN_W]),
      .ar_pasid       (ar_pasid[ERD_PORT*PASID_W+:PASID_W]),
      .ar_priv        (ar_priv[ERD_PORT]),
      .ar_grant       (ar_grant[ERD_PORT]),
      .r_valid        (r_mine[ERD_PORT]),
      .r_data         (m_rdata),
      .r_error        (m_rresp[1]),
      .r_last         (m_rlast),
      .ret_entry      (rd_ret_entry[ERD_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
      .pr_req         (pr_req[ERD_TAG]),
      .pr_grant       (pr_grant[ERD_TAG]),
      .pr_rsp_valid   (pr_rsp_valid[ERD_TAG]),
      .pr_rsp_code    (pr_rsp_code)
  );

  lgz_dma_wr u_ewr (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (ewr_cmd_valid),
      .cmd_ready      (ewr_cmd_ready),
      .cmd_pasid      (ewr_cmd_pasid),
      .cmd_priv       (ewr_cmd_priv),
      .cmd_addr       (ewr_cmd_addr),
      .cmd_len        (ewr_cmd_len),
      .wr_valid       (ewr_wr_valid),
      .wr_ready       (ewr_wr_ready),
      .wr_data        (ewr_wr_data),
      .done_valid     (ewr_done_valid),
      .done_status    (ewr_done_status),
      .done_bytes     (ewr_done_bytes),
      .done_addr      (ewr_done_addr),
      .cancel         (ewr_cancel),
      .cmd_block      (ewr_cmd_block),
      .pr_wait        (ewr_pr_wait),
      .done_pr        (ewr_done_pr),
      .lk_req         (lk_req[EWR_CLIENT]),
      .lk_pasid       (lk_pasid[EWR_CLIENT*PASID_W+:PASID_W]),
      .lk_priv        (lk_priv[EWR_CLIENT]),
      .lk_vpn         (lk_vpn[EWR_CLIENT*VPN_W+:VPN_W]),
      .lk_force       (lk_force[EWR_CLIENT]),
      .lk_grant       (lk_grant[EWR_CLIENT]),
      .res_valid      (res_mine[EWR_CLIENT]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[EWR_PORT]),
      .aw_addr        (aw_addr[EWR_PORT*ADDR_W+:ADDR_W]),
      .aw_len         (aw_len[EWR_PORT*AXI_LEN_W+:AXI_LEN_W]),
      .aw_pasid       (aw_pasid[EWR_PORT*PASID_W+:PASID_W]),
      .aw_priv        (aw_priv[EWR_PORT]),
      .aw_grant       (aw_grant[EWR_PORT]),
      .w_valid        (w_valid[EWR_PORT]),
      .w_data         (w_data[EWR_PORT*BEAT_W+:BEAT_W]),
      .w_strb         (w_strb[EWR_PORT*STRB_W+:STRB_W]),
      .w_pop          (w_pop[EWR_PORT]),
      .b_valid        (b_mine[EWR_PORT]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[EWR_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
      .pr_req         (pr_req[EWR_TAG]),
      .pr_grant       (pr_grant[EWR_TAG]),
      .pr_rsp_valid   (pr_rsp_valid[EWR_TAG]),
      .pr_rsp_code    (pr_rsp_code)
  );

  // Records never wait for a page, so their page request pins stay open
  /* verilator lint_off PINCONNECTEMPTY */
  lgz_dma_wr u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (rec_cmd_valid),
      .cmd_ready      (rec_cmd_ready),
      .cmd_pasid      (rec_cmd_pasid),
      .cmd_priv       (rec_cmd_priv),
      .cmd_addr       (rec_cmd_addr),
      .cmd_len        (rec_cmd_len),
      .wr_valid       (rec_wr_valid),
      .wr_ready       (rec_wr_ready),
      .wr_data        (rec_wr_data),
      .done_valid     (rec_done_valid),
      .done_status    (rec_done_status),
      .done_bytes     (rec_done_bytes),
      .done_addr      (rec_done_addr),
      .cancel         (rec_cancel),
      .cmd_block      (1'b0),
      .pr_wait        (),
      .done_pr        (),
      .lk_req         (lk_req[REC_CLIENT]),
      .lk_pasid       (lk_pasid[REC_CLIENT*PASID_W+:PASID_W]),
      .lk_priv        (lk_priv[REC_CLIENT]),
      .lk_vpn         (lk_vpn[REC_CLIENT*VPN_W+:VPN_W]),
      .lk_force       (lk_force[REC_CLIENT]),
      .lk_grant       (lk_grant[REC_CLIENT]),
      .res_valid      (res_mine[REC_CLIENT]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[REC_PORT]),
      .aw_addr        (aw_addr[REC_PORT*ADDR_W+:ADDR_W]),
      .aw_len         (aw_len[REC_PORT*AXI_LEN_W+:AXI_LEN_W]),
      .aw_pasid       (aw_pasid[REC_PORT*PASID_W+:PASID_W]),
      .aw_priv        (aw_priv[REC_PORT]),
      .aw_grant       (aw_grant[REC_PORT]),
      .w_valid        (w_valid[REC_PORT]),
      .w_data         (w_data[REC_PORT*BEAT_W+:BEAT_W]),
      .w_strb         (w_strb[REC_PORT*STRB_W+:STRB_W]),
      .w_pop          (w_pop[REC_PORT]),
      .b_valid        (b_mine[REC_PORT]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[REC_PORT*ATC_ENTRY_W+:ATC_ENTRY_W]),
      .pr_req         (),
      .pr_grant       (1'b0),
      .pr_rsp_valid   (1'b0),
      .pr_rsp_code    (pr_rsp_code)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue reads and route their data
  lgz_dma_read_issue #(
      .READS(READS)
  ) u_read_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .live       (live),
      .ar_req     (ar_req),
      .ar_addr    (ar_addr),
      .ar_len     (ar_len),
      .ar_pasid   (ar_pasid),
      .ar_priv    (ar_priv),
      .ar_grant   (ar_grant),
      .read_id    (read_id),
      .r_mine     (r_mine),
      .track_entry(rd_ret_entry),
      .ret_valid  (ret_rd_valid),
      .ret_entry  (ret_rd_entry),
      .m_arvalid  (m_arvalid),
      .m_arready  (m_arready),
      .m_arid     (m_arid),
      .m_araddr   (m_araddr),
      .m_arlen    (m_arlen),
      .m_arsize   (m_arsize),
      .m_arburst  (m_arburst),
      .m_aruser   (m_aruser),
      .m_rvalid   (m_rvalid),
      .m_rready   (m_rready),
      .m_rid      (m_rid),
      .m_rlast    (m_rlast)
  );

  // Issue writes, order their data and route their responses
  lgz_dma_write_issue #(
      .WRITES(WRITES)
  ) u_write_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .live       (live),
      .aw_req     (aw_req),
      .aw_addr    (aw_addr),
      .aw_len     (aw_len),
      .aw_pasid   (aw_pasid),
      .aw_priv    (aw_priv),
      .aw_grant   (aw_grant),
      .write_id   (write_id),
      .w_valid    (w_valid),
      .w_data     (w_data),
      .w_strb     (w_strb),
      .w_pop      (w_pop),
      .b_mine     (b_mine),
      .track_entry(wr_ret_entry),
      .ret_valid  (ret_wr_valid),
      .ret_entry  (ret_wr_entry),
      .m_awvalid  (m_awvalid),
      .m_awready  (m_awready),
      .m_awid     (m_awid),
      .m_awaddr   (m_awaddr),
      .m_awlen    (m_awlen),
      .m_awsize   (m_awsize),
      .m_awburst  (m_awburst),
      .m_awuser   (m_awuser),
      .m_wvalid   (m_wvalid),
      .m_wready   (m_wready),
      .m_wdata    (m_wdata),
      .m_wstrb    (m_wstrb),
      .m_wlast    (m_wlast),
      .m_bvalid   (m_bvalid),
      .m_bready   (m_bready),
      .m_bid      (m_bid)
  );

endmodule

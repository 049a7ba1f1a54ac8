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
    rec_cancel
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;

  output reg m_awvalid;
  input wire m_awready;
  output reg [MEM_ID_W-1:0] m_awid;
  output reg [ADDR_W-1:0] m_awaddr;
  output reg [AXI_LEN_W-1:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output reg [MEM_USER_W-1:0] m_awuser;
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
  output reg m_arvalid;
  input wire m_arready;
  output reg [MEM_ID_W-1:0] m_arid;
  output reg [ADDR_W-1:0] m_araddr;
  output reg [AXI_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  output reg [MEM_USER_W-1:0] m_aruser;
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

  input wire rin_cmd_valid;
  output wire rin_cmd_ready;
  input wire [PASID_W-1:0] rin_cmd_pasid;
  input wire rin_cmd_priv;
  input wire [ADDR_W-1:0] rin_cmd_addr;
  input wire [LEN_W-1:0] rin_cmd_len;
  output wire rin_rd_valid;
  input wire rin_rd_ready;
  output wire [BEAT_W-1:0] rin_rd_data;
  output wire rin_rd_last;
  output wire rin_done_valid;
  output wire [DMA_STATUS_W-1:0] rin_done_status;
  output wire [LEN_W-1:0] rin_done_bytes;
  output wire [ADDR_W-1:0] rin_done_addr;
  input wire rin_cancel;

  input wire hrd_cmd_valid;
  output wire hrd_cmd_ready;
  input wire [PASID_W-1:0] hrd_cmd_pasid;
  input wire hrd_cmd_priv;
  input wire [ADDR_W-1:0] hrd_cmd_addr;
  input wire [LEN_W-1:0] hrd_cmd_len;
  output wire hrd_rd_valid;
  input wire hrd_rd_ready;
  output wire [BEAT_W-1:0] hrd_rd_data;
  output wire hrd_rd_last;
  output wire hrd_done_valid;
  output wire [DMA_STATUS_W-1:0] hrd_done_status;
  output wire [LEN_W-1:0] hrd_done_bytes;
  output wire [ADDR_W-1:0] hrd_done_addr;
  input wire hrd_cancel;

  input wire hwr_cmd_valid;
  output wire hwr_cmd_ready;
  input wire [PASID_W-1:0] hwr_cmd_pasid;
  input wire hwr_cmd_priv;
  input wire [ADDR_W-1:0] hwr_cmd_addr;
  input wire [LEN_W-1:0] hwr_cmd_len;
  input wire hwr_wr_valid;
  output wire hwr_wr_ready;
  input wire [BEAT_W-1:0] hwr_wr_data;
  output wire hwr_done_valid;
  output wire [DMA_STATUS_W-1:0] hwr_done_status;
  output wire [LEN_W-1:0] hwr_done_bytes;
  output wire [ADDR_W-1:0] hwr_done_addr;
  input wire hwr_cancel;

  input wire owr_cmd_valid;
  output wire owr_cmd_ready;
  input wire [PASID_W-1:0] owr_cmd_pasid;
  input wire owr_cmd_priv;
  input wire [ADDR_W-1:0] owr_cmd_addr;
  input wire [LEN_W-1:0] owr_cmd_len;
  input wire owr_wr_valid;
  output wire owr_wr_ready;
  input wire [BEAT_W-1:0] owr_wr_data;
  output wire owr_done_valid;
  output wire [DMA_STATUS_W-1:0] owr_done_status;
  output wire [LEN_W-1:0] owr_done_bytes;
  output wire [ADDR_W-1:0] owr_done_addr;
  input wire owr_cancel;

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


  localparam [DMA_CLIENTS-1:0] WRITE_CLIENTS = 7'b1101100;
  localparam [MEM_ID_W-1:0] ID_RIN = CLIENT_RDM_IN;
  localparam [MEM_ID_W-1:0] ID_HRD = CLIENT_HARQ_RD;
  localparam [MEM_ID_W-1:0] ID_ERD = CLIENT_ENC_RD;
  localparam [MEM_ID_W-1:0] ID_HWR = CLIENT_HARQ_WR;
  localparam [MEM_ID_W-1:0] ID_OWR = CLIENT_OUT_WR;
  localparam [MEM_ID_W-1:0] ID_EWR = CLIENT_ENC_WR;
  localparam [MEM_ID_W-1:0] ID_REC = CLIENT_REC_WR;
  localparam [DMA_OUT_W-1:0] READS_MAX = DMA_READS_MAX[DMA_OUT_W-1:0];
  localparam [DMA_OUT_W-1:0] WRITES_MAX = DMA_WRITES_MAX[DMA_OUT_W-1:0];
  localparam WQ_ENTRY_W = 2 + BEATS_W;

  reg live;

  // Lookup requests of the seven streams
  wire [DMA_CLIENTS-1:0] lk_req;
  wire [PASID_W-1:0] lk_pasid[0:DMA_CLIENTS-1];
  wire [DMA_CLIENTS-1:0] lk_priv;
  wire [VPN_W-1:0] lk_vpn[0:DMA_CLIENTS-1];
  wire [DMA_CLIENTS-1:0] lk_grant;
  wire [DMA_CLIENTS-1:0] res_mine;
  reg lk_valid_q;
  reg [CLIENT_W-1:0] lk_client_q;
  reg [PASID_W-1:0] lk_pasid_q;
  reg lk_priv_q;
  reg [VPN_W-1:0] lk_vpn_q;
  reg lk_write_q;
  reg [CLIENT_W-1:0] sel_client;
  reg [PASID_W-1:0] sel_pasid;
  reg sel_priv;
  reg [VPN_W-1:0] sel_vpn;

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
  reg [ATC_ENTRY_W-1:0] ret_rd_entry;
  wire ret_wr_valid;
  reg [ATC_ENTRY_W-1:0] ret_wr_entry;

  // Read issue
  wire [DMA_READ_CLIENTS-1:0] ar_req;
  wire [ADDR_W-1:0] ar_addr[0:DMA_READ_CLIENTS-1];
  wire [AXI_LEN_W-1:0] ar_len[0:DMA_READ_CLIENTS-1];
  wire [PASID_W-1:0] ar_pasid[0:DMA_READ_CLIENTS-1];
  wire [DMA_READ_CLIENTS-1:0] ar_priv;
  wire [DMA_READ_CLIENTS-1:0] ar_grant;
  wire ar_open;
  wire [DMA_READ_CLIENTS-1:0] r_mine;
  wire [ATC_ENTRY_W-1:0] rd_ret_entry[0:DMA_READ_CLIENTS-1];
  wire r_take;
  reg [DMA_OUT_W-1:0] reads_out;

  // Write issue
  wire [DMA_WRITE_CLIENTS-1:0] aw_req;
  wire [ADDR_W-1:0] aw_addr[0:DMA_WRITE_CLIENTS-1];
  wire [AXI_LEN_W-1:0] aw_len[0:DMA_WRITE_CLIENTS-1];
  wire [PASID_W-1:0] aw_pasid[0:DMA_WRITE_CLIENTS-1];
  wire [DMA_WRITE_CLIENTS-1:0] aw_priv;
  wire [DMA_WRITE_CLIENTS-1:0] aw_grant;
  wire aw_open;
  wire [DMA_WRITE_CLIENTS-1:0] w_valid;
  wire [BEAT_W-1:0] w_data[0:DMA_WRITE_CLIENTS-1];
  wire [STRB_W-1:0] w_strb[0:DMA_WRITE_CLIENTS-1];
  wire [DMA_WRITE_CLIENTS-1:0] w_pop;
  wire [DMA_WRITE_CLIENTS-1:0] b_mine;
  wire [ATC_ENTRY_W-1:0] wr_ret_entry[0:DMA_WRITE_CLIENTS-1];
  wire b_take;
  reg [DMA_OUT_W-1:0] writes_out;

  // Write data order
  wire wq_in_ready;
  wire wq_valid;
  wire [WQ_ENTRY_W-1:0] wq_data;
  wire [1:0] wq_index;
  wire [BEATS_W-1:0] wq_last;
  wire w_take;
  wire w_next_valid;
  wire w_next_last;
  reg [BEATS_W-1:0] w_beat;

  // Write data output register and its skid register
  reg dma_wout_valid_s1;
  reg [BEAT_W-1:0] dma_wout_data_s1;
  reg [STRB_W-1:0] dma_wout_strb_s1;
  reg dma_wout_last_s1;
  reg dma_wskid_valid_s1;
  reg [BEAT_W-1:0] dma_wskid_data_s1;
  reg [STRB_W-1:0] dma_wskid_strb_s1;
  reg dma_wskid_last_s1;
  wire dma_wout_free;
  reg [1:0] aw_index;
  reg [BEATS_W-1:0] aw_last;

  integer i;

  // Hold every ready low until the cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Arbitrate lookups
  lgz_rr_arb #(
      .N(DMA_CLIENTS)
  ) u_lk_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (lk_req),
      .grant (lk_grant),
      .accept(|lk_req)
  );

  always @(*) begin
    sel_client = {CLIENT_W{1'b0}};
    sel_pasid = {PASID_W{1'b0}};
    sel_priv = 1'b0;
    sel_vpn = {VPN_W{1'b0}};
    for (i = 0; i < DMA_CLIENTS; i = i + 1) begin
      if (lk_grant[i]) begin
        sel_client = i[CLIENT_W-1:0];
        sel_pasid = lk_pasid[i];
        sel_priv = lk_priv[i];
        sel_vpn = lk_vpn[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lk_valid_q <= 1'b0;
    else lk_valid_q <= |lk_req;
  end

  always @(posedge clk) begin
    lk_client_q <= sel_client;
    lk_pasid_q <= sel_pasid;
    lk_priv_q <= sel_priv;
    lk_vpn_q <= sel_vpn;
    lk_write_q <= |(lk_grant & WRITE_CLIENTS);
  end

  assign res_mine = res_valid ? {{(DMA_CLIENTS - 1) {1'b0}}, 1'b1} << res_client : {DMA_CLIENTS{1'b0}};

  lgz_atc u_atc (
      .clk              (clk),
      .rst_n            (rst_n),
      .lk_valid         (lk_valid_q),
      .lk_client        (lk_client_q),
      .lk_pasid         (lk_pasid_q),
      .lk_priv          (lk_priv_q),
      .lk_vpn           (lk_vpn_q),
      .lk_write         (lk_write_q),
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

  // Serve the seven streams
  lgz_dma_rd u_rin (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (rin_cmd_valid),
      .cmd_ready      (rin_cmd_ready),
      .cmd_pasid      (rin_cmd_pasid),
      .cmd_priv       (rin_cmd_priv),
      .cmd_addr       (rin_cmd_addr),
      .cmd_len        (rin_cmd_len),
      .rd_valid       (rin_rd_valid),
      .rd_ready       (rin_rd_ready),
      .rd_data        (rin_rd_data),
      .rd_last        (rin_rd_last),
      .done_valid     (rin_done_valid),
      .done_status    (rin_done_status),
      .done_bytes     (rin_done_bytes),
      .done_addr      (rin_done_addr),
      .cancel         (rin_cancel),
      .lk_req         (lk_req[CLIENT_RDM_IN]),
      .lk_pasid       (lk_pasid[CLIENT_RDM_IN]),
      .lk_priv        (lk_priv[CLIENT_RDM_IN]),
      .lk_vpn         (lk_vpn[CLIENT_RDM_IN]),
      .lk_grant       (lk_grant[CLIENT_RDM_IN]),
      .res_valid      (res_mine[CLIENT_RDM_IN]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ar_req         (ar_req[0]),
      .ar_addr        (ar_addr[0]),
      .ar_len         (ar_len[0]),
      .ar_pasid       (ar_pasid[0]),
      .ar_priv        (ar_priv[0]),
      .ar_grant       (ar_grant[0]),
      .r_valid        (r_mine[0]),
      .r_data         (m_rdata),
      .r_error        (m_rresp[1]),
      .r_last         (m_rlast),
      .ret_entry      (rd_ret_entry[0])
  );

  lgz_dma_rd u_hrd (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (hrd_cmd_valid),
      .cmd_ready      (hrd_cmd_ready),
      .cmd_pasid      (hrd_cmd_pasid),
      .cmd_priv       (hrd_cmd_priv),
      .cmd_addr       (hrd_cmd_addr),
      .cmd_len        (hrd_cmd_len),
      .rd_valid       (hrd_rd_valid),
      .rd_ready       (hrd_rd_ready),
      .rd_data        (hrd_rd_data),
      .rd_last        (hrd_rd_last),
      .done_valid     (hrd_done_valid),
      .done_status    (hrd_done_status),
      .done_bytes     (hrd_done_bytes),
      .done_addr      (hrd_done_addr),
      .cancel         (hrd_cancel),
      .lk_req         (lk_req[CLIENT_HARQ_RD]),
      .lk_pasid       (lk_pasid[CLIENT_HARQ_RD]),
      .lk_priv        (lk_priv[CLIENT_HARQ_RD]),
      .lk_vpn         (lk_vpn[CLIENT_HARQ_RD]),
      .lk_grant       (lk_grant[CLIENT_HARQ_RD]),
      .res_valid      (res_mine[CLIENT_HARQ_RD]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ar_req         (ar_req[1]),
      .ar_addr        (ar_addr[1]),
      .ar_len         (ar_len[1]),
      .ar_pasid       (ar_pasid[1]),
      .ar_priv        (ar_priv[1]),
      .ar_grant       (ar_grant[1]),
      .r_valid        (r_mine[1]),
      .r_data         (m_rdata),
      .r_error        (m_rresp[1]),
      .r_last         (m_rlast),
      .ret_entry      (rd_ret_entry[1])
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
      .lk_req         (lk_req[CLIENT_ENC_RD]),
      .lk_pasid       (lk_pasid[CLIENT_ENC_RD]),
      .lk_priv        (lk_priv[CLIENT_ENC_RD]),
      .lk_vpn         (lk_vpn[CLIENT_ENC_RD]),
      .lk_grant       (lk_grant[CLIENT_ENC_RD]),
      .res_valid      (res_mine[CLIENT_ENC_RD]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ar_req         (ar_req[2]),
      .ar_addr        (ar_addr[2]),
      .ar_len         (ar_len[2]),
      .ar_pasid       (ar_pasid[2]),
      .ar_priv        (ar_priv[2]),
      .ar_grant       (ar_grant[2]),
      .r_valid        (r_mine[2]),
      .r_data         (m_rdata),
      .r_error        (m_rresp[1]),
      .r_last         (m_rlast),
      .ret_entry      (rd_ret_entry[2])
  );

  lgz_dma_wr u_hwr (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (hwr_cmd_valid),
      .cmd_ready      (hwr_cmd_ready),
      .cmd_pasid      (hwr_cmd_pasid),
      .cmd_priv       (hwr_cmd_priv),
      .cmd_addr       (hwr_cmd_addr),
      .cmd_len        (hwr_cmd_len),
      .wr_valid       (hwr_wr_valid),
      .wr_ready       (hwr_wr_ready),
      .wr_data        (hwr_wr_data),
      .done_valid     (hwr_done_valid),
      .done_status    (hwr_done_status),
      .done_bytes     (hwr_done_bytes),
      .done_addr      (hwr_done_addr),
      .cancel         (hwr_cancel),
      .lk_req         (lk_req[CLIENT_HARQ_WR]),
      .lk_pasid       (lk_pasid[CLIENT_HARQ_WR]),
      .lk_priv        (lk_priv[CLIENT_HARQ_WR]),
      .lk_vpn         (lk_vpn[CLIENT_HARQ_WR]),
      .lk_grant       (lk_grant[CLIENT_HARQ_WR]),
      .res_valid      (res_mine[CLIENT_HARQ_WR]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[0]),
      .aw_addr        (aw_addr[0]),
      .aw_len         (aw_len[0]),
      .aw_pasid       (aw_pasid[0]),
      .aw_priv        (aw_priv[0]),
      .aw_grant       (aw_grant[0]),
      .w_valid        (w_valid[0]),
      .w_data         (w_data[0]),
      .w_strb         (w_strb[0]),
      .w_pop          (w_pop[0]),
      .b_valid        (b_mine[0]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[0])
  );

  lgz_dma_wr u_owr (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .cmd_valid      (owr_cmd_valid),
      .cmd_ready      (owr_cmd_ready),
      .cmd_pasid      (owr_cmd_pasid),
      .cmd_priv       (owr_cmd_priv),
      .cmd_addr       (owr_cmd_addr),
      .cmd_len        (owr_cmd_len),
      .wr_valid       (owr_wr_valid),
      .wr_ready       (owr_wr_ready),
      .wr_data        (owr_wr_data),
      .done_valid     (owr_done_valid),
      .done_status    (owr_done_status),
      .done_bytes     (owr_done_bytes),
      .done_addr      (owr_done_addr),
      .cancel         (owr_cancel),
      .lk_req         (lk_req[CLIENT_OUT_WR]),
      .lk_pasid       (lk_pasid[CLIENT_OUT_WR]),
      .lk_priv        (lk_priv[CLIENT_OUT_WR]),
      .lk_vpn         (lk_vpn[CLIENT_OUT_WR]),
      .lk_grant       (lk_grant[CLIENT_OUT_WR]),
      .res_valid      (res_mine[CLIENT_OUT_WR]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[1]),
      .aw_addr        (aw_addr[1]),
      .aw_len         (aw_len[1]),
      .aw_pasid       (aw_pasid[1]),
      .aw_priv        (aw_priv[1]),
      .aw_grant       (aw_grant[1]),
      .w_valid        (w_valid[1]),
      .w_data         (w_data[1]),
      .w_strb         (w_strb[1]),
      .w_pop          (w_pop[1]),
      .b_valid        (b_mine[1]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[1])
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
      .lk_req         (lk_req[CLIENT_ENC_WR]),
      .lk_pasid       (lk_pasid[CLIENT_ENC_WR]),
      .lk_priv        (lk_priv[CLIENT_ENC_WR]),
      .lk_vpn         (lk_vpn[CLIENT_ENC_WR]),
      .lk_grant       (lk_grant[CLIENT_ENC_WR]),
      .res_valid      (res_mine[CLIENT_ENC_WR]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[2]),
      .aw_addr        (aw_addr[2]),
      .aw_len         (aw_len[2]),
      .aw_pasid       (aw_pasid[2]),
      .aw_priv        (aw_priv[2]),
      .aw_grant       (aw_grant[2]),
      .w_valid        (w_valid[2]),
      .w_data         (w_data[2]),
      .w_strb         (w_strb[2]),
      .w_pop          (w_pop[2]),
      .b_valid        (b_mine[2]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[2])
  );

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
      .lk_req         (lk_req[CLIENT_REC_WR]),
      .lk_pasid       (lk_pasid[CLIENT_REC_WR]),
      .lk_priv        (lk_priv[CLIENT_REC_WR]),
      .lk_vpn         (lk_vpn[CLIENT_REC_WR]),
      .lk_grant       (lk_grant[CLIENT_REC_WR]),
      .res_valid      (res_mine[CLIENT_REC_WR]),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .aw_req         (aw_req[3]),
      .aw_addr        (aw_addr[3]),
      .aw_len         (aw_len[3]),
      .aw_pasid       (aw_pasid[3]),
      .aw_priv        (aw_priv[3]),
      .aw_grant       (aw_grant[3]),
      .w_valid        (w_valid[3]),
      .w_data         (w_data[3]),
      .w_strb         (w_strb[3]),
      .w_pop          (w_pop[3]),
      .b_valid        (b_mine[3]),
      .b_error        (m_bresp[1]),
      .ret_entry      (wr_ret_entry[3])
  );

  // Issue reads within the outstanding limit
  assign ar_open   = live && (!m_arvalid || m_arready) && (reads_out < READS_MAX);
  assign m_arsize  = AXI_SIZE_64;
  assign m_arburst = AXI_BURST_INCR;

  lgz_rr_arb #(
      .N(DMA_READ_CLIENTS)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ar_req & {DMA_READ_CLIENTS{ar_open}}),
      .grant (ar_grant),
      .accept(ar_open)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arvalid <= 1'b0;
      m_arid <= {MEM_ID_W{1'b0}};
      m_araddr <= {ADDR_W{1'b0}};
      m_arlen <= {AXI_LEN_W{1'b0}};
      m_aruser <= {MEM_USER_W{1'b0}};
    end else if (|ar_grant) begin
      m_arvalid <= 1'b1;
      for (i = 0; i < DMA_READ_CLIENTS; i = i + 1) begin
        if (ar_grant[i]) begin
          m_araddr <= ar_addr[i];
          m_arlen  <= ar_len[i];
          m_aruser <= {ar_priv[i], ar_pasid[i]};
        end
      end
      m_arid <= ar_grant[0] ? ID_RIN : ar_grant[1] ? ID_HRD : ID_ERD;
    end else if (m_arready) begin
      m_arvalid <= 1'b0;
    end
  end

  // Route read data by ID
  assign m_rready = live;
  assign r_take = m_rvalid && m_rready;
  assign r_mine[0] = r_take && (m_rid == ID_RIN);
  assign r_mine[1] = r_take && (m_rid == ID_HRD);
  assign r_mine[2] = r_take && (m_rid == ID_ERD);
  assign ret_rd_valid = (|r_mine) && m_rlast;

  always @(*) begin
    ret_rd_entry = rd_ret_entry[0];
    if (r_mine[1]) ret_rd_entry = rd_ret_entry[1];
    if (r_mine[2]) ret_rd_entry = rd_ret_entry[2];
  end

  // Issue writes whose data is buffered
  assign aw_open   = live && (!m_awvalid || m_awready) && (writes_out < WRITES_MAX) && wq_in_ready;
  assign m_awsize  = AXI_SIZE_64;
  assign m_awburst = AXI_BURST_INCR;

  lgz_rr_arb #(
      .N(DMA_WRITE_CLIENTS)
  ) u_aw_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (aw_req & {DMA_WRITE_CLIENTS{aw_open}}),
      .grant (aw_grant),
      .accept(aw_open)
  );

  always @(*) begin
    aw_index = 2'd0;
    aw_last  = aw_len[0][BEATS_W-1:0];
    for (i = 0; i < DMA_WRITE_CLIENTS; i = i + 1) begin
      if (aw_grant[i]) begin
        aw_index = i[1:0];
        aw_last  = aw_len[i][BEATS_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_awvalid <= 1'b0;
      m_awid <= {MEM_ID_W{1'b0}};
      m_awaddr <= {ADDR_W{1'b0}};
      m_awlen <= {AXI_LEN_W{1'b0}};
      m_awuser <= {MEM_USER_W{1'b0}};
    end else if (|aw_grant) begin
      m_awvalid <= 1'b1;
      m_awaddr  <= aw_addr[aw_index];
      m_awlen   <= aw_len[aw_index];
      m_awuser  <= {aw_priv[aw_index], aw_pasid[aw_index]};
      case (aw_index)
        2'd0: m_awid <= ID_HWR;
        2'd1: m_awid <= ID_OWR;
        2'd2: m_awid <= ID_EWR;
        default: m_awid <= ID_REC;
      endcase
    end else if (m_awready) begin
      m_awvalid <= 1'b0;
    end
  end

  // Keep write data in address order
  /* verilator lint_off PINCONNECTEMPTY */
  // The queue's fill count is not needed here
  lgz_fifo #(
      .WIDTH (WQ_ENTRY_W),
      .DEPTH (WQUEUE_DEPTH),
      .ADDR_W(WQUEUE_ADDR_W)
  ) u_wqueue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|aw_grant),
      .in_ready (wq_in_ready),
      .in_data  ({aw_index, aw_last}),
      .out_valid(wq_valid),
      .out_ready(w_take && w_next_last),
      .out_data (wq_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wq_index = wq_data[WQ_ENTRY_W-1:BEATS_W];
  assign wq_last = wq_data[BEATS_W-1:0];
  assign w_next_valid = wq_valid && w_valid[wq_index];
  assign w_next_last = (w_beat == wq_last);
  assign w_take = w_next_valid && !dma_wskid_valid_s1;

  // Drive W from registers
  // The skid register takes the beat that arrives while the output waits,
  // so the buffers see a registered ready and a burst still moves one beat
  // per cycle.
  assign dma_wout_free = !dma_wout_valid_s1 || m_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wout_valid_s1  <= 1'b0;
      dma_wskid_valid_s1 <= 1'b0;
    end else if (dma_wout_free) begin
      dma_wout_valid_s1  <= dma_wskid_valid_s1 || w_take;
      dma_wskid_valid_s1 <= 1'b0;
    end else if (w_take) begin
      dma_wskid_valid_s1 <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_wout_data_s1 <= {BEAT_W{1'b0}};
      dma_wout_strb_s1 <= {STRB_W{1'b0}};
      dma_wout_last_s1 <= 1'b0;
    end else if (dma_wout_free && dma_wskid_valid_s1) begin
      dma_wout_data_s1 <= dma_wskid_data_s1;
      dma_wout_strb_s1 <= dma_wskid_strb_s1;
      dma_wout_last_s1 <= dma_wskid_last_s1;
    end else if (dma_wout_free && w_take) begin
      dma_wout_data_s1 <= w_data[wq_index];
      dma_wout_strb_s1 <= w_strb[wq_index];
      dma_wout_last_s1 <= w_next_last;
    end
  end

  always @(posedge clk) begin
    if (!dma_wout_free && w_take) begin
      dma_wskid_data_s1 <= w_data[wq_index];
      dma_wskid_strb_s1 <= w_strb[wq_index];
      dma_wskid_last_s1 <= w_next_last;
    end
  end

  assign m_wvalid = dma_wout_valid_s1;
  assign m_wdata  = dma_wout_data_s1;
  assign m_wstrb  = dma_wout_strb_s1;
  assign m_wlast  = dma_wout_last_s1;
  assign w_pop = w_take ? {{(DMA_WRITE_CLIENTS - 1) {1'b0}}, 1'b1} << wq_index :
      {DMA_WRITE_CLIENTS{1'b0}};

  // Route write responses by ID
  assign m_bready = live;
  assign b_take = m_bvalid && m_bready;
  assign b_mine[0] = b_take && (m_bid == ID_HWR);
  assign b_mine[1] = b_take && (m_bid == ID_OWR);
  assign b_mine[2] = b_take && (m_bid == ID_EWR);
  assign b_mine[3] = b_take && (m_bid == ID_REC);
  assign ret_wr_valid = |b_mine;

  always @(*) begin
    ret_wr_entry = wr_ret_entry[0];
    for (i = 1; i < DMA_WRITE_CLIENTS; i = i + 1) begin
      if (b_mine[i]) ret_wr_entry = wr_ret_entry[i];
    end
  end

  // Count outstanding bursts and write beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= {DMA_OUT_W{1'b0}};
      writes_out <= {DMA_OUT_W{1'b0}};
      w_beat <= {BEATS_W{1'b0}};
    end else begin
      reads_out <= reads_out + {{(DMA_OUT_W - 1) {1'b0}}, (|ar_grant)} -
          {{(DMA_OUT_W - 1) {1'b0}}, ret_rd_valid};
      writes_out <= writes_out + {{(DMA_OUT_W - 1) {1'b0}}, (|aw_grant)} -
          {{(DMA_OUT_W - 1) {1'b0}}, ret_wr_valid};
      if (w_take) w_beat <= w_next_last ? {BEATS_W{1'b0}} : w_beat + 1'b1;
    end
  end

endmodule

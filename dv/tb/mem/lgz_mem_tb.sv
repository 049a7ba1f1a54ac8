// Memory path testbench

module lgz_mem_tb;
  `include "lgz_params.vh"
  import lgz_bfm_pkg::*;

  localparam int DEC_NUM = 2;
  localparam longint WATCHDOG = 400000;
  localparam int unsigned PASID_A = 20'h00011;
  localparam int unsigned PASID_B = 20'h00ABC;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  string test_name;
  longint cycle = 0;
  int unsigned checks = 0;
  int unsigned failures = 0;

  // Memory master
  logic m_awvalid, m_awready, m_wvalid, m_wready, m_wlast, m_bvalid, m_bready;
  logic [MEM_ID_W-1:0] m_awid, m_bid, m_arid, m_rid;
  logic [ADDR_W-1:0] m_awaddr, m_araddr;
  logic [7:0] m_awlen, m_arlen;
  logic [2:0] m_awsize, m_arsize;
  logic [1:0] m_awburst, m_arburst, m_bresp, m_rresp;
  logic [MEM_USER_W-1:0] m_awuser, m_aruser;
  logic [BEAT_W-1:0] m_wdata, m_rdata;
  logic [STRB_W-1:0] m_wstrb;
  logic m_arvalid, m_arready, m_rvalid, m_rready, m_rlast;

  // Translation streams
  logic xreq_valid, xreq_ready, xreq_priv;
  logic [XTAG_W-1:0] xreq_tag, xcpl_tag;
  logic [PASID_W-1:0] xreq_pasid, inv_req_pasid;
  logic [VPN_W-1:0] xreq_vpn, xcpl_ppn, inv_req_vpn_first, inv_req_vpn_last;
  logic xcpl_valid, xcpl_ready, xcpl_ok, xcpl_size2m, xcpl_read, xcpl_write;
  logic inv_req_valid, inv_req_ready, inv_req_all, inv_cpl_valid, inv_cpl_ready;
  logic [ITAG_W-1:0] inv_req_tag, inv_cpl_tag;
  logic agent_xcpl_valid, agent_xcpl_ready, agent_xcpl_ok, agent_xcpl_size2m;
  logic agent_xcpl_read, agent_xcpl_write;
  logic [XTAG_W-1:0] agent_xcpl_tag;
  logic [VPN_W-1:0] agent_xcpl_ppn;

  // Page request streams and their registers
  logic preq_valid, preq_ready, preq_priv, preq_write, prsp_valid, prsp_ready;
  logic [PR_TAG_W-1:0] preq_tag, prsp_tag, prlog_tag;
  logic [PASID_W-1:0] preq_pasid;
  logic [VPN_W-1:0] preq_vpn;
  logic [PR_CODE_W-1:0] prsp_code;
  logic [PR_ALLOC_W-1:0] cfg_pr_alloc;
  logic stat_pr_sent, stat_pr_failed, prlog_valid;

  // Client streams, pipeline p in [p*w +: w]
  wire [DEC_NUM-1:0] rin_cmd_valid, rin_cmd_ready, rin_cmd_priv;
  wire [DEC_NUM*PASID_W-1:0] rin_cmd_pasid;
  wire [DEC_NUM*ADDR_W-1:0] rin_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] rin_cmd_len;
  wire [DEC_NUM-1:0] rin_rd_valid, rin_rd_ready, rin_rd_last;
  wire [DEC_NUM*BEAT_W-1:0] rin_rd_data;
  wire [DEC_NUM-1:0] rin_done_valid, rin_cancel;
  wire [DEC_NUM*DMA_STATUS_W-1:0] rin_done_status;
  wire [DEC_NUM*LEN_W-1:0] rin_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] rin_done_addr;
  wire [DEC_NUM-1:0] rin_cmd_block, rin_pr_wait;
  wire [DEC_NUM*PR_OUT_W-1:0] rin_done_pr;

  wire [DEC_NUM-1:0] hrd_cmd_valid, hrd_cmd_ready, hrd_cmd_priv;
  wire [DEC_NUM*PASID_W-1:0] hrd_cmd_pasid;
  wire [DEC_NUM*ADDR_W-1:0] hrd_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] hrd_cmd_len;
  wire [DEC_NUM-1:0] hrd_rd_valid, hrd_rd_ready, hrd_rd_last;
  wire [DEC_NUM*BEAT_W-1:0] hrd_rd_data;
  wire [DEC_NUM-1:0] hrd_done_valid, hrd_cancel;
  wire [DEC_NUM*DMA_STATUS_W-1:0] hrd_done_status;
  wire [DEC_NUM*LEN_W-1:0] hrd_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] hrd_done_addr;
  wire [DEC_NUM-1:0] hrd_cmd_block, hrd_pr_wait;
  wire [DEC_NUM*PR_OUT_W-1:0] hrd_done_pr;

  wire [DEC_NUM-1:0] hwr_cmd_valid, hwr_cmd_ready, hwr_cmd_priv;
  wire [DEC_NUM*PASID_W-1:0] hwr_cmd_pasid;
  wire [DEC_NUM*ADDR_W-1:0] hwr_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] hwr_cmd_len;
  wire [DEC_NUM-1:0] hwr_wr_valid, hwr_wr_ready;
  wire [DEC_NUM*BEAT_W-1:0] hwr_wr_data;
  wire [DEC_NUM-1:0] hwr_done_valid, hwr_cancel;
  wire [DEC_NUM*DMA_STATUS_W-1:0] hwr_done_status;
  wire [DEC_NUM*LEN_W-1:0] hwr_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] hwr_done_addr;
  wire [DEC_NUM-1:0] hwr_cmd_block, hwr_pr_wait;
  wire [DEC_NUM*PR_OUT_W-1:0] hwr_done_pr;

  wire [DEC_NUM-1:0] owr_cmd_valid, owr_cmd_ready, owr_cmd_priv;
  wire [DEC_NUM*PASID_W-1:0] owr_cmd_pasid;
  wire [DEC_NUM*ADDR_W-1:0] owr_cmd_addr;
  wire [DEC_NUM*LEN_W-1:0] owr_cmd_len;
  wire [DEC_NUM-1:0] owr_wr_valid, owr_wr_ready;
  wire [DEC_NUM*BEAT_W-1:0] owr_wr_data;
  wire [DEC_NUM-1:0] owr_done_valid, owr_cancel;
  wire [DEC_NUM*DMA_STATUS_W-1:0] owr_done_status;
  wire [DEC_NUM*LEN_W-1:0] owr_done_bytes;
  wire [DEC_NUM*ADDR_W-1:0] owr_done_addr;
  wire [DEC_NUM-1:0] owr_cmd_block, owr_pr_wait;
  wire [DEC_NUM*PR_OUT_W-1:0] owr_done_pr;

  // Shared client streams
  logic erd_cmd_valid, erd_cmd_ready, erd_cmd_priv;
  logic [PASID_W-1:0] erd_cmd_pasid;
  logic [ ADDR_W-1:0] erd_cmd_addr;
  logic [  LEN_W-1:0] erd_cmd_len;
  logic erd_rd_valid, erd_rd_ready, erd_rd_last;
  logic [BEAT_W-1:0] erd_rd_data;
  logic erd_done_valid, erd_cancel;
  logic [DMA_STATUS_W-1:0] erd_done_status;
  logic [LEN_W-1:0] erd_done_bytes;
  logic [ADDR_W-1:0] erd_done_addr;
  logic erd_cmd_block, erd_pr_wait;
  logic [PR_OUT_W-1:0] erd_done_pr;

  logic ewr_cmd_valid, ewr_cmd_ready, ewr_cmd_priv;
  logic [PASID_W-1:0] ewr_cmd_pasid;
  logic [ ADDR_W-1:0] ewr_cmd_addr;
  logic [  LEN_W-1:0] ewr_cmd_len;
  logic ewr_wr_valid, ewr_wr_ready;
  logic [BEAT_W-1:0] ewr_wr_data;
  logic ewr_done_valid, ewr_cancel;
  logic [DMA_STATUS_W-1:0] ewr_done_status;
  logic [LEN_W-1:0] ewr_done_bytes;
  logic [ADDR_W-1:0] ewr_done_addr;
  logic ewr_cmd_block, ewr_pr_wait;
  logic [PR_OUT_W-1:0] ewr_done_pr;

  logic rec_cmd_valid, rec_cmd_ready, rec_cmd_priv;
  logic [PASID_W-1:0] rec_cmd_pasid;
  logic [ ADDR_W-1:0] rec_cmd_addr;
  logic [  LEN_W-1:0] rec_cmd_len;
  logic rec_wr_valid, rec_wr_ready;
  logic [BEAT_W-1:0] rec_wr_data;
  logic rec_done_valid, rec_cancel;
  logic [DMA_STATUS_W-1:0] rec_done_status;
  logic [LEN_W-1:0] rec_done_bytes;
  logic [ADDR_W-1:0] rec_done_addr;
  logic rec_cmd_block;

  lgz_dma #(
      .DEC_NUM(DEC_NUM)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awuser(m_awuser),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_aruser(m_aruser),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .xreq_valid(xreq_valid),
      .xreq_ready(xreq_ready),
      .xreq_tag(xreq_tag),
      .xreq_pasid(xreq_pasid),
      .xreq_priv(xreq_priv),
      .xreq_vpn(xreq_vpn),
      .xcpl_valid(xcpl_valid),
      .xcpl_ready(xcpl_ready),
      .xcpl_tag(xcpl_tag),
      .xcpl_ok(xcpl_ok),
      .xcpl_ppn(xcpl_ppn),
      .xcpl_size2m(xcpl_size2m),
      .xcpl_read(xcpl_read),
      .xcpl_write(xcpl_write),
      .inv_req_valid(inv_req_valid),
      .inv_req_ready(inv_req_ready),
      .inv_req_tag(inv_req_tag),
      .inv_req_pasid(inv_req_pasid),
      .inv_req_all(inv_req_all),
      .inv_req_vpn_first(inv_req_vpn_first),
      .inv_req_vpn_last(inv_req_vpn_last),
      .inv_cpl_valid(inv_cpl_valid),
      .inv_cpl_ready(inv_cpl_ready),
      .inv_cpl_tag(inv_cpl_tag),
      .rin_cmd_valid(rin_cmd_valid),
      .rin_cmd_ready(rin_cmd_ready),
      .rin_cmd_pasid(rin_cmd_pasid),
      .rin_cmd_priv(rin_cmd_priv),
      .rin_cmd_addr(rin_cmd_addr),
      .rin_cmd_len(rin_cmd_len),
      .rin_rd_valid(rin_rd_valid),
      .rin_rd_ready(rin_rd_ready),
      .rin_rd_data(rin_rd_data),
      .rin_rd_last(rin_rd_last),
      .rin_done_valid(rin_done_valid),
      .rin_done_status(rin_done_status),
      .rin_done_bytes(rin_done_bytes),
      .rin_done_addr(rin_done_addr),
      .rin_cancel(rin_cancel),
      .rin_cmd_block(rin_cmd_block),
      .rin_pr_wait(rin_pr_wait),
      .rin_done_pr(rin_done_pr),
      .hrd_cmd_valid(hrd_cmd_valid),
      .hrd_cmd_ready(hrd_cmd_ready),
      .hrd_cmd_pasid(hrd_cmd_pasid),
      .hrd_cmd_priv(hrd_cmd_priv),
      .hrd_cmd_addr(hrd_cmd_addr),
      .hrd_cmd_len(hrd_cmd_len),
      .hrd_rd_valid(hrd_rd_valid),
      .hrd_rd_ready(hrd_rd_ready),
      .hrd_rd_data(hrd_rd_data),
      .hrd_rd_last(hrd_rd_last),
      .hrd_done_valid(hrd_done_valid),
      .hrd_done_status(hrd_done_status),
      .hrd_done_bytes(hrd_done_bytes),
      .hrd_done_addr(hrd_done_addr),
      .hrd_cancel(hrd_cancel),
      .hrd_cmd_block(hrd_cmd_block),
      .hrd_pr_wait(hrd_pr_wait),
      .hrd_done_pr(hrd_done_pr),
      .erd_cmd_valid(erd_cmd_valid),
      .erd_cmd_ready(erd_cmd_ready),
      .erd_cmd_pasid(erd_cmd_pasid),
      .erd_cmd_priv(erd_cmd_priv),
      .erd_cmd_addr(erd_cmd_addr),
      .erd_cmd_len(erd_cmd_len),
      .erd_rd_valid(erd_rd_valid),
      .erd_rd_ready(erd_rd_ready),
      .erd_rd_data(erd_rd_data),
      .erd_rd_last(erd_rd_last),
      .erd_done_valid(erd_done_valid),
      .erd_done_status(erd_done_status),
      .erd_done_bytes(erd_done_bytes),
      .erd_done_addr(erd_done_addr),
      .erd_cancel(erd_cancel),
      .erd_cmd_block(erd_cmd_block),
      .erd_pr_wait(erd_pr_wait),
      .erd_done_pr(erd_done_pr),
      .hwr_cmd_valid(hwr_cmd_valid),
      .hwr_cmd_ready(hwr_cmd_ready),
      .hwr_cmd_pasid(hwr_cmd_pasid),
      .hwr_cmd_priv(hwr_cmd_priv),
      .hwr_cmd_addr(hwr_cmd_addr),
      .hwr_cmd_len(hwr_cmd_len),
      .hwr_wr_valid(hwr_wr_valid),
      .hwr_wr_ready(hwr_wr_ready),
      .hwr_wr_data(hwr_wr_data),
      .hwr_done_valid(hwr_done_valid),
      .hwr_done_status(hwr_done_status),
      .hwr_done_bytes(hwr_done_bytes),
      .hwr_done_addr(hwr_done_addr),
      .hwr_cancel(hwr_cancel),
      .hwr_cmd_block(hwr_cmd_block),
      .hwr_pr_wait(hwr_pr_wait),
      .hwr_done_pr(hwr_done_pr),
      .owr_cmd_valid(owr_cmd_valid),
      .owr_cmd_ready(owr_cmd_ready),
      .owr_cmd_pasid(owr_cmd_pasid),
      .owr_cmd_priv(owr_cmd_priv),
      .owr_cmd_addr(owr_cmd_addr),
      .owr_cmd_len(owr_cmd_len),
      .owr_wr_valid(owr_wr_valid),
      .owr_wr_ready(owr_wr_ready),
      .owr_wr_data(owr_wr_data),
      .owr_done_valid(owr_done_valid),
      .owr_done_status(owr_done_status),
      .owr_done_bytes(owr_done_bytes),
      .owr_done_addr(owr_done_addr),
      .owr_cancel(owr_cancel),
      .owr_cmd_block(owr_cmd_block),
      .owr_pr_wait(owr_pr_wait),
      .owr_done_pr(owr_done_pr),
      .ewr_cmd_valid(ewr_cmd_valid),
      .ewr_cmd_ready(ewr_cmd_ready),
      .ewr_cmd_pasid(ewr_cmd_pasid),
      .ewr_cmd_priv(ewr_cmd_priv),
      .ewr_cmd_addr(ewr_cmd_addr),
      .ewr_cmd_len(ewr_cmd_len),
      .ewr_wr_valid(ewr_wr_valid),
      .ewr_wr_ready(ewr_wr_ready),
      .ewr_wr_data(ewr_wr_data),
      .ewr_done_valid(ewr_done_valid),
      .ewr_done_status(ewr_done_status),
      .ewr_done_bytes(ewr_done_bytes),
      .ewr_done_addr(ewr_done_addr),
      .ewr_cancel(ewr_cancel),
      .ewr_cmd_block(ewr_cmd_block),
      .ewr_pr_wait(ewr_pr_wait),
      .ewr_done_pr(ewr_done_pr),
      .rec_cmd_valid(rec_cmd_valid),
      .rec_cmd_ready(rec_cmd_ready),
      .rec_cmd_pasid(rec_cmd_pasid),
      .rec_cmd_priv(rec_cmd_priv),
      .rec_cmd_addr(rec_cmd_addr),
      .rec_cmd_len(rec_cmd_len),
      .rec_wr_valid(rec_wr_valid),
      .rec_wr_ready(rec_wr_ready),
      .rec_wr_data(rec_wr_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_status(rec_done_status),
      .rec_done_bytes(rec_done_bytes),
      .rec_done_addr(rec_done_addr),
      .rec_cancel(rec_cancel),
      .preq_valid(preq_valid),
      .preq_ready(preq_ready),
      .preq_tag(preq_tag),
      .preq_pasid(preq_pasid),
      .preq_priv(preq_priv),
      .preq_vpn(preq_vpn),
      .preq_write(preq_write),
      .prsp_valid(prsp_valid),
      .prsp_ready(prsp_ready),
      .prsp_tag(prsp_tag),
      .prsp_code(prsp_code),
      .cfg_pr_alloc(cfg_pr_alloc),
      .stat_pr_sent(stat_pr_sent),
      .stat_pr_failed(stat_pr_failed),
      .prlog_valid(prlog_valid),
      .prlog_tag(prlog_tag)
  );

  lgz_mem_bfm u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_awuser(m_awuser),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_aruser(m_aruser),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast)
  );

  lgz_xlate_agent u_xlate (
      .clk(clk),
      .rst_n(rst_n),
      .xreq_valid(xreq_valid),
      .xreq_ready(xreq_ready),
      .xreq_tag(xreq_tag),
      .xreq_pasid(xreq_pasid),
      .xreq_priv(xreq_priv),
      .xreq_vpn(xreq_vpn),
      .xcpl_valid(agent_xcpl_valid),
      .xcpl_ready(agent_xcpl_ready),
      .xcpl_tag(agent_xcpl_tag),
      .xcpl_ok(agent_xcpl_ok),
      .xcpl_ppn(agent_xcpl_ppn),
      .xcpl_size2m(agent_xcpl_size2m),
      .xcpl_read(agent_xcpl_read),
      .xcpl_write(agent_xcpl_write),
      .inv_req_valid(inv_req_valid),
      .inv_req_ready(inv_req_ready),
      .inv_req_tag(inv_req_tag),
      .inv_req_pasid(inv_req_pasid),
      .inv_req_all(inv_req_all),
      .inv_req_vpn_first(inv_req_vpn_first),
      .inv_req_vpn_last(inv_req_vpn_last),
      .inv_cpl_valid(inv_cpl_valid),
      .inv_cpl_ready(inv_cpl_ready),
      .inv_cpl_tag(inv_cpl_tag),
      .preq_valid(1'b0),
      .preq_ready(),
      .preq_tag(4'd0),
      .preq_pasid(20'd0),
      .preq_priv(1'b0),
      .preq_vpn(52'd0),
      .preq_write(1'b0),
      .prsp_valid(),
      .prsp_ready(1'b0),
      .prsp_tag(),
      .prsp_code()
  );

  lgz_mem_xcpl_hold u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .xreq_valid(xreq_valid),
      .xreq_ready(xreq_ready),
      .xreq_tag(xreq_tag),
      .xreq_vpn(xreq_vpn),
      .agent_valid(agent_xcpl_valid),
      .agent_ready(agent_xcpl_ready),
      .agent_tag(agent_xcpl_tag),
      .agent_ok(agent_xcpl_ok),
      .agent_ppn(agent_xcpl_ppn),
      .agent_size2m(agent_xcpl_size2m),
      .agent_read(agent_xcpl_read),
      .agent_write(agent_xcpl_write),
      .xcpl_valid(xcpl_valid),
      .xcpl_ready(xcpl_ready),
      .xcpl_tag(xcpl_tag),
      .xcpl_ok(xcpl_ok),
      .xcpl_ppn(xcpl_ppn),
      .xcpl_size2m(xcpl_size2m),
      .xcpl_read(xcpl_read),
      .xcpl_write(xcpl_write)
  );

  lgz_mem_pr_agent u_pr (
      .clk(clk),
      .rst_n(rst_n),
      .preq_valid(preq_valid),
      .preq_ready(preq_ready),
      .preq_tag(preq_tag),
      .preq_pasid(preq_pasid),
      .preq_priv(preq_priv),
      .preq_vpn(preq_vpn),
      .preq_write(preq_write),
      .prsp_valid(prsp_valid),
      .prsp_ready(prsp_ready),
      .prsp_tag(prsp_tag),
      .prsp_code(prsp_code)
  );

  // Pipeline 0, pipeline 1, then the shared clients
  lgz_mem_rd_client u_rin (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(rin_cmd_valid[0]),
      .cmd_ready(rin_cmd_ready[0]),
      .cmd_pasid(rin_cmd_pasid[0*PASID_W+:PASID_W]),
      .cmd_priv(rin_cmd_priv[0]),
      .cmd_addr(rin_cmd_addr[0*ADDR_W+:ADDR_W]),
      .cmd_len(rin_cmd_len[0*LEN_W+:LEN_W]),
      .rd_valid(rin_rd_valid[0]),
      .rd_ready(rin_rd_ready[0]),
      .rd_data(rin_rd_data[0*BEAT_W+:BEAT_W]),
      .rd_last(rin_rd_last[0]),
      .done_valid(rin_done_valid[0]),
      .done_status(rin_done_status[0*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(rin_done_bytes[0*LEN_W+:LEN_W]),
      .done_addr(rin_done_addr[0*ADDR_W+:ADDR_W]),
      .cancel(rin_cancel[0]),
      .cmd_block(rin_cmd_block[0]),
      .pr_wait(rin_pr_wait[0]),
      .done_pr(rin_done_pr[0*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_rd_client u_hrd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(hrd_cmd_valid[0]),
      .cmd_ready(hrd_cmd_ready[0]),
      .cmd_pasid(hrd_cmd_pasid[0*PASID_W+:PASID_W]),
      .cmd_priv(hrd_cmd_priv[0]),
      .cmd_addr(hrd_cmd_addr[0*ADDR_W+:ADDR_W]),
      .cmd_len(hrd_cmd_len[0*LEN_W+:LEN_W]),
      .rd_valid(hrd_rd_valid[0]),
      .rd_ready(hrd_rd_ready[0]),
      .rd_data(hrd_rd_data[0*BEAT_W+:BEAT_W]),
      .rd_last(hrd_rd_last[0]),
      .done_valid(hrd_done_valid[0]),
      .done_status(hrd_done_status[0*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(hrd_done_bytes[0*LEN_W+:LEN_W]),
      .done_addr(hrd_done_addr[0*ADDR_W+:ADDR_W]),
      .cancel(hrd_cancel[0]),
      .cmd_block(hrd_cmd_block[0]),
      .pr_wait(hrd_pr_wait[0]),
      .done_pr(hrd_done_pr[0*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_wr_client u_hwr (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(hwr_cmd_valid[0]),
      .cmd_ready(hwr_cmd_ready[0]),
      .cmd_pasid(hwr_cmd_pasid[0*PASID_W+:PASID_W]),
      .cmd_priv(hwr_cmd_priv[0]),
      .cmd_addr(hwr_cmd_addr[0*ADDR_W+:ADDR_W]),
      .cmd_len(hwr_cmd_len[0*LEN_W+:LEN_W]),
      .wr_valid(hwr_wr_valid[0]),
      .wr_ready(hwr_wr_ready[0]),
      .wr_data(hwr_wr_data[0*BEAT_W+:BEAT_W]),
      .done_valid(hwr_done_valid[0]),
      .done_status(hwr_done_status[0*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(hwr_done_bytes[0*LEN_W+:LEN_W]),
      .done_addr(hwr_done_addr[0*ADDR_W+:ADDR_W]),
      .cancel(hwr_cancel[0]),
      .cmd_block(hwr_cmd_block[0]),
      .pr_wait(hwr_pr_wait[0]),
      .done_pr(hwr_done_pr[0*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_wr_client u_owr (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(owr_cmd_valid[0]),
      .cmd_ready(owr_cmd_ready[0]),
      .cmd_pasid(owr_cmd_pasid[0*PASID_W+:PASID_W]),
      .cmd_priv(owr_cmd_priv[0]),
      .cmd_addr(owr_cmd_addr[0*ADDR_W+:ADDR_W]),
      .cmd_len(owr_cmd_len[0*LEN_W+:LEN_W]),
      .wr_valid(owr_wr_valid[0]),
      .wr_ready(owr_wr_ready[0]),
      .wr_data(owr_wr_data[0*BEAT_W+:BEAT_W]),
      .done_valid(owr_done_valid[0]),
      .done_status(owr_done_status[0*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(owr_done_bytes[0*LEN_W+:LEN_W]),
      .done_addr(owr_done_addr[0*ADDR_W+:ADDR_W]),
      .cancel(owr_cancel[0]),
      .cmd_block(owr_cmd_block[0]),
      .pr_wait(owr_pr_wait[0]),
      .done_pr(owr_done_pr[0*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_rd_client u_rin1 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(rin_cmd_valid[1]),
      .cmd_ready(rin_cmd_ready[1]),
      .cmd_pasid(rin_cmd_pasid[1*PASID_W+:PASID_W]),
      .cmd_priv(rin_cmd_priv[1]),
      .cmd_addr(rin_cmd_addr[1*ADDR_W+:ADDR_W]),
      .cmd_len(rin_cmd_len[1*LEN_W+:LEN_W]),
      .rd_valid(rin_rd_valid[1]),
      .rd_ready(rin_rd_ready[1]),
      .rd_data(rin_rd_data[1*BEAT_W+:BEAT_W]),
      .rd_last(rin_rd_last[1]),
      .done_valid(rin_done_valid[1]),
      .done_status(rin_done_status[1*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(rin_done_bytes[1*LEN_W+:LEN_W]),
      .done_addr(rin_done_addr[1*ADDR_W+:ADDR_W]),
      .cancel(rin_cancel[1]),
      .cmd_block(rin_cmd_block[1]),
      .pr_wait(rin_pr_wait[1]),
      .done_pr(rin_done_pr[1*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_rd_client u_hrd1 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(hrd_cmd_valid[1]),
      .cmd_ready(hrd_cmd_ready[1]),
      .cmd_pasid(hrd_cmd_pasid[1*PASID_W+:PASID_W]),
      .cmd_priv(hrd_cmd_priv[1]),
      .cmd_addr(hrd_cmd_addr[1*ADDR_W+:ADDR_W]),
      .cmd_len(hrd_cmd_len[1*LEN_W+:LEN_W]),
      .rd_valid(hrd_rd_valid[1]),
      .rd_ready(hrd_rd_ready[1]),
      .rd_data(hrd_rd_data[1*BEAT_W+:BEAT_W]),
      .rd_last(hrd_rd_last[1]),
      .done_valid(hrd_done_valid[1]),
      .done_status(hrd_done_status[1*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(hrd_done_bytes[1*LEN_W+:LEN_W]),
      .done_addr(hrd_done_addr[1*ADDR_W+:ADDR_W]),
      .cancel(hrd_cancel[1]),
      .cmd_block(hrd_cmd_block[1]),
      .pr_wait(hrd_pr_wait[1]),
      .done_pr(hrd_done_pr[1*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_wr_client u_hwr1 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(hwr_cmd_valid[1]),
      .cmd_ready(hwr_cmd_ready[1]),
      .cmd_pasid(hwr_cmd_pasid[1*PASID_W+:PASID_W]),
      .cmd_priv(hwr_cmd_priv[1]),
      .cmd_addr(hwr_cmd_addr[1*ADDR_W+:ADDR_W]),
      .cmd_len(hwr_cmd_len[1*LEN_W+:LEN_W]),
      .wr_valid(hwr_wr_valid[1]),
      .wr_ready(hwr_wr_ready[1]),
      .wr_data(hwr_wr_data[1*BEAT_W+:BEAT_W]),
      .done_valid(hwr_done_valid[1]),
      .done_status(hwr_done_status[1*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(hwr_done_bytes[1*LEN_W+:LEN_W]),
      .done_addr(hwr_done_addr[1*ADDR_W+:ADDR_W]),
      .cancel(hwr_cancel[1]),
      .cmd_block(hwr_cmd_block[1]),
      .pr_wait(hwr_pr_wait[1]),
      .done_pr(hwr_done_pr[1*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_wr_client u_owr1 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(owr_cmd_valid[1]),
      .cmd_ready(owr_cmd_ready[1]),
      .cmd_pasid(owr_cmd_pasid[1*PASID_W+:PASID_W]),
      .cmd_priv(owr_cmd_priv[1]),
      .cmd_addr(owr_cmd_addr[1*ADDR_W+:ADDR_W]),
      .cmd_len(owr_cmd_len[1*LEN_W+:LEN_W]),
      .wr_valid(owr_wr_valid[1]),
      .wr_ready(owr_wr_ready[1]),
      .wr_data(owr_wr_data[1*BEAT_W+:BEAT_W]),
      .done_valid(owr_done_valid[1]),
      .done_status(owr_done_status[1*DMA_STATUS_W+:DMA_STATUS_W]),
      .done_bytes(owr_done_bytes[1*LEN_W+:LEN_W]),
      .done_addr(owr_done_addr[1*ADDR_W+:ADDR_W]),
      .cancel(owr_cancel[1]),
      .cmd_block(owr_cmd_block[1]),
      .pr_wait(owr_pr_wait[1]),
      .done_pr(owr_done_pr[1*PR_OUT_W+:PR_OUT_W])
  );

  lgz_mem_rd_client u_erd (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(erd_cmd_valid),
      .cmd_ready(erd_cmd_ready),
      .cmd_pasid(erd_cmd_pasid),
      .cmd_priv(erd_cmd_priv),
      .cmd_addr(erd_cmd_addr),
      .cmd_len(erd_cmd_len),
      .rd_valid(erd_rd_valid),
      .rd_ready(erd_rd_ready),
      .rd_data(erd_rd_data),
      .rd_last(erd_rd_last),
      .done_valid(erd_done_valid),
      .done_status(erd_done_status),
      .done_bytes(erd_done_bytes),
      .done_addr(erd_done_addr),
      .cancel(erd_cancel),
      .cmd_block(erd_cmd_block),
      .pr_wait(erd_pr_wait),
      .done_pr(erd_done_pr)
  );

  lgz_mem_wr_client u_ewr (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ewr_cmd_valid),
      .cmd_ready(ewr_cmd_ready),
      .cmd_pasid(ewr_cmd_pasid),
      .cmd_priv(ewr_cmd_priv),
      .cmd_addr(ewr_cmd_addr),
      .cmd_len(ewr_cmd_len),
      .wr_valid(ewr_wr_valid),
      .wr_ready(ewr_wr_ready),
      .wr_data(ewr_wr_data),
      .done_valid(ewr_done_valid),
      .done_status(ewr_done_status),
      .done_bytes(ewr_done_bytes),
      .done_addr(ewr_done_addr),
      .cancel(ewr_cancel),
      .cmd_block(ewr_cmd_block),
      .pr_wait(ewr_pr_wait),
      .done_pr(ewr_done_pr)
  );

  lgz_mem_wr_client u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(rec_cmd_valid),
      .cmd_ready(rec_cmd_ready),
      .cmd_pasid(rec_cmd_pasid),
      .cmd_priv(rec_cmd_priv),
      .cmd_addr(rec_cmd_addr),
      .cmd_len(rec_cmd_len),
      .wr_valid(rec_wr_valid),
      .wr_ready(rec_wr_ready),
      .wr_data(rec_wr_data),
      .done_valid(rec_done_valid),
      .done_status(rec_done_status),
      .done_bytes(rec_done_bytes),
      .done_addr(rec_done_addr),
      .cancel(rec_cancel),
      .cmd_block(rec_cmd_block),
      .pr_wait(1'b0),
      .done_pr(2'd0)
  );

  // Count the cache's rare cases as they happen
  int unsigned seen_requalify;
  int unsigned seen_kill;
  int unsigned seen_apply_block;
  int unsigned seen_stale_drop;
  int unsigned seen_lost_wake;
  int unsigned seen_victim_wait;
  int unsigned seen_replace;
  int unsigned seen_inuse_skip;
  int unsigned seen_hit_skip;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (u_dut.u_atc.l2_valid && u_dut.u_atc.l2_hit && !u_dut.u_atc.l2_visible) seen_requalify++;
      if (u_dut.u_atc.l2_valid && u_dut.u_atc.l2_killed) seen_kill++;
      if (u_dut.u_atc.inst_any && !u_dut.u_atc.inst_stale && u_dut.u_atc.inv_state == 2'd1)
        seen_apply_block++;
      if (u_dut.u_atc.drop || (u_dut.u_atc.cpl_free && u_dut.u_atc.slot_stale[xcpl_tag]))
        seen_stale_drop++;
      if (u_dut.u_atc.l2_merge && u_dut.u_atc.slot_freed_now[u_dut.u_atc.l2_merge_slot])
        seen_lost_wake++;
      if (u_dut.u_atc.inst_any && !u_dut.u_atc.inst_stale && !u_dut.u_atc.victim_ok)
        seen_victim_wait++;
      if (u_dut.u_atc.install && !(|u_dut.u_atc.victim_free)) seen_replace++;
      if (u_dut.u_atc.install && u_dut.u_atc.l2_valid && u_dut.u_atc.l2_hit &&
          u_dut.u_atc.ent_visible[u_dut.u_atc.l2_entry] &&
          u_dut.u_atc.ent_inuse[u_dut.u_atc.l2_entry] == 0)
        seen_hit_skip++;
      if (u_dut.u_atc.install && !(|u_dut.u_atc.victim_free) &&
          (|(u_dut.u_atc.ent_valid & u_dut.u_atc.ent_visible & ~u_dut.u_atc.victim_idle)))
        seen_inuse_skip++;
    end
  end

  // AXI IDs of the streams, as the microarchitecture's client table gives them
  localparam logic [MEM_ID_W-1:0] ID_RIN0 = 4'd0;
  localparam logic [MEM_ID_W-1:0] ID_HRD0 = 4'd1;
  localparam logic [MEM_ID_W-1:0] ID_HWR0 = 4'd2;
  localparam logic [MEM_ID_W-1:0] ID_OWR0 = 4'd3;
  localparam logic [MEM_ID_W-1:0] ID_ERD = 4'd4;
  localparam logic [MEM_ID_W-1:0] ID_EWR = 4'd5;
  localparam logic [MEM_ID_W-1:0] ID_REC = 4'd6;
  localparam logic [MEM_ID_W-1:0] ID_RIN1 = 4'd8;
  localparam logic [MEM_ID_W-1:0] ID_HRD1 = 4'd9;
  localparam logic [MEM_ID_W-1:0] ID_HWR1 = 4'd10;
  localparam logic [MEM_ID_W-1:0] ID_OWR1 = 4'd11;

  // Bursts seen per ID, and switches between the two pipelines' bursts
  int unsigned ar_bursts[16];
  int unsigned aw_bursts[16];
  int unsigned pipe_switches;
  int last_pipe = -1;

  function automatic int id_pipe(logic [MEM_ID_W-1:0] id);
    if (id inside {ID_RIN0, ID_HRD0, ID_HWR0, ID_OWR0}) return 0;
    if (id inside {ID_RIN1, ID_HRD1, ID_HWR1, ID_OWR1}) return 1;
    return -1;
  endfunction

  function automatic void count_burst(logic [MEM_ID_W-1:0] id);
    if (id_pipe(id) >= 0) begin
      if (last_pipe >= 0 && last_pipe != id_pipe(id)) pipe_switches++;
      last_pipe = id_pipe(id);
    end
  endfunction

  task automatic clear_burst_counts();
    foreach (ar_bursts[i]) ar_bursts[i] = 0;
    foreach (aw_bursts[i]) aw_bursts[i] = 0;
    pipe_switches = 0;
    last_pipe = -1;
  endtask

  // Check that every burst carries its stream's PASID and privilege
  always @(posedge clk) begin
    if (rst_n && m_arvalid && m_arready) begin
      ar_bursts[m_arid]++;
      count_burst(m_arid);
      case (m_arid)
        ID_RIN0: check(m_aruser == {u_rin.priv, u_rin.cmd_pasid}, "AR user bits of rin 0");
        ID_HRD0: check(m_aruser == {u_hrd.priv, u_hrd.cmd_pasid}, "AR user bits of hrd 0");
        ID_RIN1: check(m_aruser == {u_rin1.priv, u_rin1.cmd_pasid}, "AR user bits of rin 1");
        ID_HRD1: check(m_aruser == {u_hrd1.priv, u_hrd1.cmd_pasid}, "AR user bits of hrd 1");
        ID_ERD: check(m_aruser == {u_erd.priv, u_erd.cmd_pasid}, "AR user bits of erd");
        default: check(0, $sformatf("AR with ID %0d, which no read client has", m_arid));
      endcase
    end
    if (rst_n && m_awvalid && m_awready) begin
      aw_bursts[m_awid]++;
      count_burst(m_awid);
      case (m_awid)
        ID_HWR0: check(m_awuser == {u_hwr.priv, u_hwr.cmd_pasid}, "AW user bits of hwr 0");
        ID_OWR0: check(m_awuser == {u_owr.priv, u_owr.cmd_pasid}, "AW user bits of owr 0");
        ID_HWR1: check(m_awuser == {u_hwr1.priv, u_hwr1.cmd_pasid}, "AW user bits of hwr 1");
        ID_OWR1: check(m_awuser == {u_owr1.priv, u_owr1.cmd_pasid}, "AW user bits of owr 1");
        ID_EWR: check(m_awuser == {u_ewr.priv, u_ewr.cmd_pasid}, "AW user bits of ewr");
        ID_REC: check(m_awuser == {u_rec.priv, u_rec.cmd_pasid}, "AW user bits of rec");
        default: check(0, $sformatf("AW with ID %0d, which no write client has", m_awid));
      endcase
    end
  end

  // End a hung test
  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, WATCHDOG);
  end

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      failures++;
      $error("test %s: %s", test_name, text);
    end
  endfunction

  task automatic reset_block(int unsigned cycles = 5);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic all_ready_percent(int unsigned percent);
    u_rin.ready_percent = percent;
    u_hrd.ready_percent = percent;
    u_rin1.ready_percent = percent;
    u_hrd1.ready_percent = percent;
    u_erd.ready_percent = percent;
    u_hwr.valid_percent = percent;
    u_owr.valid_percent = percent;
    u_hwr1.valid_percent = percent;
    u_owr1.valid_percent = percent;
    u_ewr.valid_percent = percent;
    u_rec.valid_percent = percent;
  endtask

  // Fill a buffer with noise through the page tables
  task automatic fill(int unsigned pasid, longint unsigned va, longint unsigned bytes);
    for (longint unsigned i = 0; i < bytes; i++)
      va_write8(pasid, va + i, byte'($urandom_range(255, 0)));
  endtask

  // Keep the bytes around a write stream and compare them afterwards
  typedef struct {
    int unsigned pasid;
    longint unsigned va;
    byte unsigned head_bytes[64];
    byte unsigned tail_bytes[64];
  } guard_t;

  function automatic guard_t guard_take(int unsigned pasid, longint unsigned va, int unsigned len);
    guard_t guard;
    guard.pasid = pasid;
    guard.va = va;
    for (int i = 0; i < 64; i++) begin
      guard.head_bytes[i] = va_read8(pasid, va - 64 + i);
      guard.tail_bytes[i] = va_read8(pasid, va + len + i);
    end
    return guard;
  endfunction

  function automatic void guard_check(guard_t guard, int unsigned len);
    for (int i = 0; i < 64; i++) begin
      check(va_read8(guard.pasid, guard.va - 64 + i) == guard.head_bytes[i], $sformatf(
            "byte %0d before the stream at %h changed", 64 - i, guard.va));
      check(va_read8(guard.pasid, guard.va + len + i) == guard.tail_bytes[i], $sformatf(
            "byte %0d after the stream at %h+%0d changed", i, guard.va, len));
    end
  endfunction

  // One read and one write stream of a length at an offset in fresh buffers
  task automatic pair(int unsigned len, int unsigned offset, bit use_2m = 0);
    longint unsigned read_va;
    longint unsigned write_va;
    guard_t guard;
    read_va  = alloc_buffer(PASID_A, len + offset + 128, use_2m, 1) + offset;
    write_va = alloc_buffer(PASID_A, len + offset + 128, use_2m, 1) + offset + 64;
    fill(PASID_A, read_va, len);
    fill(PASID_A, write_va - 64, len + 128);
    guard = guard_take(PASID_A, write_va, len);
    fork
      u_rin.read_stream(PASID_A, read_va, len);
      u_hwr.write_stream(PASID_A, write_va, len);
    join
    guard_check(guard, len);
  endtask

  // Every alignment and length class
  task automatic test_align();
    int unsigned lengths[] = '{
        1,
        2,
        63,
        64,
        65,
        100,
        127,
        128,
        129,
        511,
        512,
        513,
        1000,
        4095,
        4096,
        4097,
        9000
    };
    int unsigned offsets[] = '{0, 1, 31, 63, 500, 4000, 4095};
    foreach (lengths[l]) begin
      $display("align: length %0d", lengths[l]);
      foreach (offsets[o]) pair(lengths[l], offsets[o]);
    end
  endtask

  // Streams across 2 MB pages and their borders
  task automatic test_page2m();
    int unsigned backs[] = '{1, 64, 100, 4101, 70000};
    foreach (backs[b]) begin
      longint unsigned read_va;
      longint unsigned write_va;
      guard_t guard;
      $display("page2m: start %0d bytes before a 2 MB border", backs[b]);
      read_va  = alloc_buffer(PASID_B, 64'd4194304, 1, 1) + 64'd2097152 - backs[b];
      write_va = alloc_buffer(PASID_B, 64'd4194304, 1, 1) + 64'd2097152 - backs[b];
      fill(PASID_B, read_va, 9000);
      fill(PASID_B, write_va - 64, 9000 + 128);
      guard = guard_take(PASID_B, write_va, 9000);
      fork
        u_hrd.read_stream(PASID_B, read_va, 9000);
        u_owr.write_stream(PASID_B, write_va, 9000);
      join
      guard_check(guard, 9000);
    end
  endtask

  // Long streams on every client at once
  task automatic test_long(int unsigned bytes, int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned va[11];
      $display("long: round %0d, %0d bytes on all eleven clients", round, bytes);
      for (int c = 0; c < 11; c++) begin
        va[c] = alloc_buffer(c % 2 ? PASID_B : PASID_A, bytes + 64, 0, 0);
        fill(c % 2 ? PASID_B : PASID_A, va[c], bytes);
      end
      fork
        u_rin.read_stream(PASID_A, va[0], bytes);
        u_hrd.read_stream(PASID_B, va[1], bytes);
        u_erd.read_stream(PASID_A, va[2], bytes);
        u_hwr.write_stream(PASID_B, va[3], bytes);
        u_owr.write_stream(PASID_A, va[4], bytes);
        u_ewr.write_stream(PASID_B, va[5], bytes);
        u_rec.write_stream(PASID_A, va[6], bytes);
        u_rin1.read_stream(PASID_B, va[7], bytes);
        u_hrd1.read_stream(PASID_A, va[8], bytes);
        u_hwr1.write_stream(PASID_B, va[9], bytes);
        u_owr1.write_stream(PASID_A, va[10], bytes);
      join
    end
  endtask

  // Reach the outstanding limits with slow memory
  task automatic test_outstanding();
    longint unsigned va[6];
    u_mem.latency_min   = 600;
    u_mem.latency_max   = 700;
    u_mem.ready_percent = 100;
    $display("outstanding: reads");
    for (int c = 0; c < 5; c++) begin
      va[c] = alloc_buffer(PASID_A, 65536, 0, 1);
      fill(PASID_A, va[c], 65536);
    end
    fork
      u_rin.read_stream(PASID_A, va[0], 65536);
      u_hrd.read_stream(PASID_A, va[1], 65536);
      u_erd.read_stream(PASID_A, va[2], 65536);
      u_rin1.read_stream(PASID_A, va[3], 65536);
      u_hrd1.read_stream(PASID_A, va[4], 65536);
    join
    $display("outstanding: most reads seen %0d", u_mem.max_reads);
    check(u_mem.max_reads == 64, $sformatf(
          "%0d reads outstanding at most, expected 64", u_mem.max_reads));
    u_mem.latency_min = 4;
    u_mem.latency_max = 40;
    u_mem.write_latency_min = 600;
    u_mem.write_latency_max = 700;
    $display("outstanding: writes");
    for (int c = 0; c < 6; c++) va[c] = alloc_buffer(PASID_B, 32768, 0, 1);
    fork
      u_hwr.write_stream(PASID_B, va[0], 32768);
      u_owr.write_stream(PASID_B, va[1], 32768);
      u_ewr.write_stream(PASID_B, va[2], 32768);
      u_rec.write_stream(PASID_B, va[3], 32768);
      u_hwr1.write_stream(PASID_B, va[4], 32768);
      u_owr1.write_stream(PASID_B, va[5], 32768);
    join
    $display("outstanding: most writes seen %0d", u_mem.max_writes);
    check(u_mem.max_writes == 32, $sformatf(
          "%0d writes outstanding at most, expected 32", u_mem.max_writes));
  endtask

  // A denied page in mid-stream, a first page denied, and a missing write permission
  task automatic test_fault();
    longint unsigned read_va;
    longint unsigned write_va;
    longint unsigned page;
    $display("fault: denial in mid-stream");
    read_va  = alloc_buffer(PASID_A, 5 * 4096, 0, 1) + 100;
    write_va = alloc_buffer(PASID_A, 5 * 4096, 0, 1) + 300;
    fill(PASID_A, read_va, 5 * 4096 - 200);
    deny_4k(PASID_A, (read_va >> 12) + 2);
    deny_4k(PASID_A, (write_va >> 12) + 3);
    fork
      u_rin.read_stream(PASID_A, read_va, 5 * 4096 - 200, 2'd1, ((read_va >> 12) + 2) << 12);
      u_hwr.write_stream(PASID_A, write_va, 5 * 4096 - 400, 2'd1, ((write_va >> 12) + 3) << 12);
    join

    $display("fault: first page denied");
    read_va = alloc_buffer(PASID_A, 8192, 0, 1) + 4000;
    deny_4k(PASID_A, read_va >> 12);
    u_hrd.read_stream(PASID_A, read_va, 3000, 2'd1, read_va);

    $display("fault: write to a read-only buffer");
    write_va = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_owr.write_stream(PASID_B, write_va, 5000, 2'd1, write_va);

    $display("fault: read from a write-only buffer");
    read_va = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 4000;
    u_erd.read_stream(PASID_B, read_va, 1000, 2'd1, read_va);

    $display("fault: the stream after a fault runs normally");
    read_va = alloc_buffer(PASID_A, 3000, 0, 0);
    fill(PASID_A, read_va, 3000);
    u_rin.read_stream(PASID_A, read_va, 3000);
    page = 0;
  endtask

  // Each client against the permission of its own direction
  task automatic test_perm_clients();
    localparam int unsigned LEN = 3000;
    longint unsigned read_only;
    longint unsigned write_only;

    // Write through every writer, first to a write-only buffer, then to a read-only one
    $display("perm_clients: writers need write permission, not read permission");
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_hwr.write_stream(PASID_B, write_only, LEN);
    u_hwr.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_owr.write_stream(PASID_B, write_only, LEN);
    u_owr.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_hwr1.write_stream(PASID_B, write_only, LEN);
    u_hwr1.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_owr1.write_stream(PASID_B, write_only, LEN);
    u_owr1.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_ewr.write_stream(PASID_B, write_only, LEN);
    u_ewr.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    u_rec.write_stream(PASID_B, write_only, LEN);
    u_rec.write_stream(PASID_B, read_only, LEN, 2'd1, read_only);

    // Read through every reader, first from a read-only buffer, then from a write-only one
    $display("perm_clients: readers need read permission, not write permission");
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    fill(PASID_B, read_only, LEN);
    u_rin.read_stream(PASID_B, read_only, LEN);
    u_rin.read_stream(PASID_B, write_only, LEN, 2'd1, write_only);
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    fill(PASID_B, read_only, LEN);
    u_hrd.read_stream(PASID_B, read_only, LEN);
    u_hrd.read_stream(PASID_B, write_only, LEN, 2'd1, write_only);
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    fill(PASID_B, read_only, LEN);
    u_rin1.read_stream(PASID_B, read_only, LEN);
    u_rin1.read_stream(PASID_B, write_only, LEN, 2'd1, write_only);
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    fill(PASID_B, read_only, LEN);
    u_hrd1.read_stream(PASID_B, read_only, LEN);
    u_hrd1.read_stream(PASID_B, write_only, LEN, 2'd1, write_only);
    read_only  = alloc_buffer(PASID_B, 8192, 0, 1, 1, 0) + 10;
    write_only = alloc_buffer(PASID_B, 8192, 0, 1, 0, 1) + 10;
    fill(PASID_B, read_only, LEN);
    u_erd.read_stream(PASID_B, read_only, LEN);
    u_erd.read_stream(PASID_B, write_only, LEN, 2'd1, write_only);
    $display("perm_clients: 22 streams ended as their permissions ask");
  endtask

  // More pages than entries, so entries are replaced under use
  task automatic test_pressure();
    longint unsigned va[11];
    int unsigned bytes = 40 * 4096;
    $display("pressure: eleven streams over %0d pages", 11 * 40);
    for (int c = 0; c < 11; c++) begin
      va[c] = alloc_buffer(PASID_A, bytes, 0, 0);
      fill(PASID_A, va[c], bytes);
    end
    fork
      u_rin.read_stream(PASID_A, va[0], bytes);
      u_hrd.read_stream(PASID_A, va[1], bytes);
      u_erd.read_stream(PASID_A, va[2], bytes);
      u_hwr.write_stream(PASID_A, va[3], bytes);
      u_owr.write_stream(PASID_A, va[4], bytes);
      u_ewr.write_stream(PASID_A, va[5], bytes);
      u_rec.write_stream(PASID_A, va[6], bytes);
      u_rin1.read_stream(PASID_A, va[7], bytes);
      u_hrd1.read_stream(PASID_A, va[8], bytes);
      u_hwr1.write_stream(PASID_A, va[9], bytes);
      u_owr1.write_stream(PASID_A, va[10], bytes);
    join
    $display("pressure: %0d replacements", seen_replace);
    check(seen_replace != 0, "no entry was replaced");
  endtask

  // An invalidation of a page that a slow write uses completes after its B
  task automatic test_inval_slow_write();
    longint unsigned write_va;
    longint unsigned pa;
    longint unsigned read_va;
    longint inv_time;
    longint inv_issue;
    logic [7:0] tag;
    bit found;
    longint unsigned more_va[2];
    write_va = alloc_buffer(PASID_B, 4096, 0, 1) + 512;
    read_va = alloc_buffer(PASID_A, 100 * 4096, 0, 0);
    more_va[0] = alloc_buffer(PASID_A, 100 * 4096, 0, 0);
    more_va[1] = alloc_buffer(PASID_A, 100 * 4096, 0, 0);
    fill(PASID_A, read_va, 100 * 4096);
    fill(PASID_A, more_va[0], 100 * 4096);
    fill(PASID_A, more_va[1], 100 * 4096);
    void'(va_to_pa(PASID_B, write_va, pa));
    u_mem.write_latency_min = 20000;
    u_mem.write_latency_max = 20000;
    write_events.delete();
    $display("inval_slow_write: write to pa %h, B after 20000 cycles", pa);
    fork
      u_hwr.write_stream(PASID_B, write_va, 256);
      begin
        while (!(m_awvalid && m_awready)) @(posedge clk);
        fork
          u_rin.read_stream(PASID_A, read_va, 100 * 4096);
          u_hrd.read_stream(PASID_A, more_va[0], 100 * 4096);
          u_erd.read_stream(PASID_A, more_va[1], 100 * 4096);
        join
      end
      begin
        while (!(m_awvalid && m_awready && (m_awaddr >> 12) == (pa >> 12))) @(posedge clk);
        while (seen_replace < 100) @(posedge clk);
        $display("inval_slow_write: invalidating the page at cycle %0d", cycle);
        inv_issue = $time;
        tag = u_xlate.invalidate(PASID_B, 0, write_va >> 12, write_va >> 12);
        u_xlate.wait_invalidation(tag);
        inv_time = $time;
        $display("inval_slow_write: completion at cycle %0d", cycle);
      end
    join
    found = 0;
    foreach (write_events[i]) begin
      if ((write_events[i].addr >> 12) == (pa >> 12)) begin
        found = 1;
        check(write_events[i].time_done > inv_issue,
              "the invalidation was not issued while the write was outstanding");
        check(write_events[i].time_done < inv_time, $sformatf(
              "B of the write at %0t came after the completion at %0t",
              write_events[i].time_done,
              inv_time
              ));
      end
    end
    check(found, "the slow write was not seen");
    check(seen_replace != 0, "no entry was replaced while the write was outstanding");
    check(seen_inuse_skip != 0, "no in-use entry was passed over by a replacement");
  endtask

  // Random invalidations while every client streams
  task automatic inval_storm(int unsigned count, int unsigned gap, longint unsigned va[11],
                             int unsigned bytes);
    for (int unsigned n = 0; n < count; n++) begin
      int c;
      longint unsigned page;
      logic [7:0] tag;
      repeat ($urandom_range(gap, 1)) @(posedge clk);
      c = $urandom_range(10, 0);
      page = (va[c] >> 12) + $urandom_range(bytes / 4096, 0);
      case ($urandom_range(
          3, 0
      ))
        0: tag = u_xlate.invalidate(PASID_A, 1, 0, 0);
        1: tag = u_xlate.invalidate(PASID_A, 0, page, page + $urandom_range(3, 0));
        default: tag = u_xlate.invalidate(PASID_A, 0, page, page);
      endcase
      if ($urandom_range(1, 0)) u_xlate.wait_invalidation(tag);
    end
  endtask

  task automatic test_inval_random(int unsigned bytes, int unsigned count, int unsigned gap);
    longint unsigned va[11];
    for (int c = 0; c < 11; c++) begin
      va[c] = alloc_buffer(PASID_A, bytes, 0, 0);
      fill(PASID_A, va[c], bytes);
    end
    $display("inval_random: %0d invalidations during eleven streams of %0d bytes", count, bytes);
    fork
      begin
        fork
          u_rin.read_stream(PASID_A, va[0], bytes);
          u_hrd.read_stream(PASID_A, va[1], bytes);
          u_erd.read_stream(PASID_A, va[2], bytes);
          u_hwr.write_stream(PASID_A, va[3], bytes);
          u_owr.write_stream(PASID_A, va[4], bytes);
          u_ewr.write_stream(PASID_A, va[5], bytes);
          u_rec.write_stream(PASID_A, va[6], bytes);
          u_rin1.read_stream(PASID_A, va[7], bytes);
          u_hrd1.read_stream(PASID_A, va[8], bytes);
          u_hwr1.write_stream(PASID_A, va[9], bytes);
          u_owr1.write_stream(PASID_A, va[10], bytes);
        join
      end
      inval_storm(count, gap, va, bytes);
    join
    while (!u_xlate.idle()) @(posedge clk);
    $display("inval_random: %0d invalidations done", u_xlate.invalidations_done);
  endtask

  // Misses that an invalidation overlaps, with a slow translation agent
  task automatic test_cx_stale();
    for (int n = 0; n < 20; n++) begin
      longint unsigned va;
      logic [7:0] tag;
      va = alloc_buffer(PASID_A, 8192, 0, 0);
      fill(PASID_A, va, 6000);
      u_xlate.latency_min = 100;
      u_xlate.latency_max = 150;
      fork
        u_rin.read_stream(PASID_A, va, 6000);
        begin
          repeat ($urandom_range(60, 5)) @(posedge clk);
          tag = u_xlate.invalidate(PASID_A, 0, va >> 12, (va >> 12) + 1);
          u_xlate.wait_invalidation(tag);
        end
      join
    end
    $display("cx_stale: %0d stale completions dropped", seen_stale_drop);
    check(seen_stale_drop != 0, "no completion was dropped as stale");
  endtask

  // Hits in flight while invalidations of the same pages apply
  task automatic test_cx_requalify();
    longint unsigned va;
    va = alloc_buffer(PASID_A, 16384, 0, 1);
    fill(PASID_A, va, 16384);
    u_xlate.latency_min   = 1;
    u_xlate.latency_max   = 3;
    u_xlate.ready_percent = 100;
    for (int n = 0; n < 100 && (seen_requalify == 0 || seen_apply_block == 0 || n < 20); n++) begin
      fork
        u_rin.read_stream(PASID_A, va, 16384);
        u_hrd.read_stream(PASID_A, va, 16384);
        u_hwr.write_stream(PASID_A, va + 16384 - 4096, 4096);
        repeat (8) begin
          logic [7:0] tag;
          repeat ($urandom_range(40, 1)) @(posedge clk);
          tag = u_xlate.invalidate(PASID_A, 0, va >> 12, (va >> 12) + 3);
          u_xlate.wait_invalidation(tag);
        end
      join
    end
    $display("cx_requalify: %0d hits dropped in stage 2, %0d installs held by an invalidation",
             seen_requalify, seen_apply_block);
    check(seen_requalify != 0, "no hit met an invalidation in stage 2");
    check(seen_apply_block != 0, "no install met the invalidation's apply cycle");
  endtask

  // Two clients missing on the same pages, so merges race the installs
  task automatic test_cx_merge();
    for (int n = 0; n < 300 && (seen_lost_wake == 0 || n < 100); n++) begin
      longint unsigned va;
      va = alloc_buffer(PASID_B, 4 * 4096, 0, 1);
      fill(PASID_B, va, 4 * 4096);
      u_xlate.latency_min = 1;
      u_xlate.latency_max = 6;
      fork
        u_rin.read_stream(PASID_B, va, 4 * 4096);
        begin
          repeat ($urandom_range(12, 0)) @(posedge clk);
          u_hrd.read_stream(PASID_B, va + 64, 4 * 4096 - 64);
        end
        begin
          repeat ($urandom_range(12, 0)) @(posedge clk);
          u_erd.read_stream(PASID_B, va + 4096, 3 * 4096);
        end
      join
    end
    $display("cx_merge: %0d merges turned into retries, %0d stage-2 kills", seen_lost_wake,
             seen_kill);
    check(seen_lost_wake != 0, "no merge met the freeing of its slot");
  endtask

  // Hits on entries that a replacement picks in the same cycle
  // A hit meets the replacement of its own entry only when an idle entry is
  // looked up in the cycle of an install that picks it, so the rate of such
  // cases grows with the installs and with the hits on idle entries. Three
  // clients therefore touch a fresh page with every short access, and four
  // clients hit a small set of pages with short accesses that retire fast.
  localparam int unsigned KILL_HOT_PAGES = 8;
  localparam int unsigned KILL_WRITE_PAGES = 4;
  localparam int unsigned KILL_FRESH_PAGES = 1000;

  task automatic test_cx_kill();
    longint unsigned hot_va;
    longint unsigned write_va[2];
    longint unsigned va[3];
    int unsigned fresh_done[3];
    u_mem.latency_min = 1;
    u_mem.latency_max = 4;
    u_mem.write_latency_min = 1;
    u_mem.write_latency_max = 4;
    u_xlate.latency_min = 1;
    u_xlate.latency_max = 3;
    u_xlate.ready_percent = 100;
    hot_va = alloc_buffer(PASID_A, KILL_HOT_PAGES * 4096, 0, 1);
    fill(PASID_A, hot_va, KILL_HOT_PAGES * 4096);
    for (int w = 0; w < 2; w++) write_va[w] = alloc_buffer(PASID_A, KILL_WRITE_PAGES * 4096, 0, 1);

    // Repeat the round until both rare cases were seen, because whether one
    // round meets them depends on the random sequence of the simulator
    for (int round = 0; round < 6 && (round == 0 || seen_kill == 0 || seen_hit_skip == 0); round++) begin
      for (int c = 0; c < 3; c++) begin
        va[c] = alloc_buffer(PASID_B, KILL_FRESH_PAGES * 4096, 0, 1);
        fresh_done[c] = 0;
      end
      fill(PASID_B, va[0], KILL_FRESH_PAGES * 4096);
      $display("cx_kill: round %0d, hits on %0d pages while three clients touch %0d fresh pages each",
               round, KILL_HOT_PAGES + 2 * KILL_WRITE_PAGES, KILL_FRESH_PAGES);
      fork
        for (int p = 0; p < KILL_FRESH_PAGES; p++) begin
          u_hrd.read_stream(PASID_B, va[0] + 4096 * p + 64 * $urandom_range(63, 0), 64);
          fresh_done[0]++;
        end
        for (int p = 0; p < KILL_FRESH_PAGES; p++) begin
          u_hwr.write_stream(PASID_B, va[1] + 4096 * p + 64 * $urandom_range(63, 0), 64);
          fresh_done[1]++;
        end
        for (int p = 0; p < KILL_FRESH_PAGES; p++) begin
          u_owr.write_stream(PASID_B, va[2] + 4096 * p + 64 * $urandom_range(63, 0), 64);
          fresh_done[2]++;
        end
        while (fresh_done[0] < KILL_FRESH_PAGES || fresh_done[1] < KILL_FRESH_PAGES ||
               fresh_done[2] < KILL_FRESH_PAGES) begin
          u_rin.read_stream(PASID_A, hot_va + 64 * $urandom_range(64 * KILL_HOT_PAGES - 1, 0), 64);
        end
        while (fresh_done[0] < KILL_FRESH_PAGES || fresh_done[1] < KILL_FRESH_PAGES ||
               fresh_done[2] < KILL_FRESH_PAGES) begin
          u_erd.read_stream(PASID_A, hot_va + 64 * $urandom_range(64 * KILL_HOT_PAGES - 1, 0), 64);
        end
        while (fresh_done[0] < KILL_FRESH_PAGES || fresh_done[1] < KILL_FRESH_PAGES ||
               fresh_done[2] < KILL_FRESH_PAGES) begin
          u_ewr.write_stream(PASID_A, write_va[0] + 64 * $urandom_range(64 * KILL_WRITE_PAGES - 1, 0), 64);
        end
        while (fresh_done[0] < KILL_FRESH_PAGES || fresh_done[1] < KILL_FRESH_PAGES ||
               fresh_done[2] < KILL_FRESH_PAGES) begin
          u_rec.write_stream(PASID_A, write_va[1] + 64 * $urandom_range(64 * KILL_WRITE_PAGES - 1, 0), 64);
        end
      join
      $display("cx_kill: after round %0d, %0d replacements, %0d hits killed, %0d counted hits kept",
               round, seen_replace, seen_kill, seen_hit_skip);
    end
    $display("cx_kill: %0d hits killed by a replacement, %0d counted hits kept from replacement",
             seen_kill, seen_hit_skip);
    check(seen_kill != 0, "no hit met the replacement of its entry");
    check(seen_hit_skip != 0, "no replacement met a hit counted in the same cycle");
  endtask

  // Random streams with backpressure on every channel
  task automatic random_client_streams(int unsigned client, int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      int unsigned len;
      longint unsigned va;
      guard_t guard;
      len = $urandom_range(3, 0) == 0 ? $urandom_range(64, 1) : $urandom_range(12000, 1);
      va  = alloc_buffer(PASID_B, len + 256, $urandom_range(7, 0) == 0, 0) + 64;
      fill(PASID_B, va - 64, len + 128);
      guard = guard_take(PASID_B, va, len);
      case (client)
        0: u_rin.read_stream(PASID_B, va, len);
        1: u_hrd.read_stream(PASID_B, va, len);
        2: u_erd.read_stream(PASID_B, va, len);
        3: u_hwr.write_stream(PASID_B, va, len);
        4: u_owr.write_stream(PASID_B, va, len);
        5: u_ewr.write_stream(PASID_B, va, len);
        6: u_rec.write_stream(PASID_B, va, len);
        7: u_rin1.read_stream(PASID_B, va, len);
        8: u_hrd1.read_stream(PASID_B, va, len);
        9: u_hwr1.write_stream(PASID_B, va, len);
        default: u_owr1.write_stream(PASID_B, va, len);
      endcase
      guard_check(guard, len);
    end
  endtask

  task automatic test_backpressure(int unsigned count);
    u_mem.ready_percent = 30;
    u_mem.data_percent = 40;
    u_xlate.ready_percent = 40;
    u_xlate.answer_percent = 40;
    all_ready_percent(40);
    u_hrd.priv = 1;
    u_owr.priv = 1;
    u_rin1.priv = 1;
    u_hwr1.priv = 1;
    $display("backpressure: %0d random streams per client", count);
    fork
      random_client_streams(0, count);
      random_client_streams(1, count);
      random_client_streams(2, count);
      random_client_streams(3, count);
      random_client_streams(4, count);
      random_client_streams(5, count);
      random_client_streams(6, count);
      random_client_streams(7, count);
      random_client_streams(8, count);
      random_client_streams(9, count);
      random_client_streams(10, count);
    join
  endtask

  // Every ready and valid output is low in reset and in the cycle after it
  function automatic bit outputs_quiet();
    return !((|rin_cmd_ready) || (|hrd_cmd_ready) || erd_cmd_ready || (|hwr_cmd_ready) ||
             (|owr_cmd_ready) || ewr_cmd_ready || rec_cmd_ready || (|rin_rd_valid) ||
             (|hrd_rd_valid) || erd_rd_valid || (|hwr_wr_ready) || (|owr_wr_ready) ||
             ewr_wr_ready || rec_wr_ready || (|rin_done_valid) || (|hrd_done_valid) ||
             erd_done_valid || (|hwr_done_valid) || (|owr_done_valid) || ewr_done_valid ||
             rec_done_valid || m_arvalid || m_awvalid || m_wvalid ||
             m_rready || m_bready || xreq_valid || xcpl_ready || inv_req_ready || inv_cpl_valid ||
             preq_valid || prsp_ready || stat_pr_sent || stat_pr_failed || prlog_valid);
  endfunction

  task automatic quiet_clients();
    u_rin.cmd_valid = 0;
    u_hrd.cmd_valid = 0;
    u_rin1.cmd_valid = 0;
    u_hrd1.cmd_valid = 0;
    u_erd.cmd_valid = 0;
    u_hwr.cmd_valid = 0;
    u_owr.cmd_valid = 0;
    u_hwr1.cmd_valid = 0;
    u_owr1.cmd_valid = 0;
    u_ewr.cmd_valid = 0;
    u_rec.cmd_valid = 0;
    u_hwr.wr_valid = 0;
    u_owr.wr_valid = 0;
    u_hwr1.wr_valid = 0;
    u_owr1.wr_valid = 0;
    u_ewr.wr_valid = 0;
    u_rec.wr_valid = 0;
    u_rin.cancel = 0;
    u_hrd.cancel = 0;
    u_rin1.cancel = 0;
    u_hrd1.cancel = 0;
    u_erd.cancel = 0;
    u_hwr.cancel = 0;
    u_owr.cancel = 0;
    u_hwr1.cancel = 0;
    u_owr1.cancel = 0;
    u_ewr.cancel = 0;
    u_rec.cancel = 0;
  endtask

  // Reset in mid-traffic, then streams that start in the first cycle after it
  task automatic test_reset(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      longint unsigned va[11];
      longint unsigned read_va;
      longint unsigned write_va;
      longint unsigned other_va;
      int unsigned bytes = 30000;
      for (int c = 0; c < 11; c++) begin
        va[c] = alloc_buffer(PASID_A, bytes, 0, 0);
        fill(PASID_A, va[c], bytes);
      end
      $display("reset: round %0d, traffic on all eleven clients", round);
      fork
        begin
          fork
            u_rin.read_stream(PASID_A, va[0], bytes);
            u_hrd.read_stream(PASID_A, va[1], bytes);
            u_erd.read_stream(PASID_A, va[2], bytes);
            u_hwr.write_stream(PASID_A, va[3], bytes);
            u_owr.write_stream(PASID_A, va[4], bytes);
            u_ewr.write_stream(PASID_A, va[5], bytes);
            u_rec.write_stream(PASID_A, va[6], bytes);
            u_rin1.read_stream(PASID_A, va[7], bytes);
            u_hrd1.read_stream(PASID_A, va[8], bytes);
            u_hwr1.write_stream(PASID_A, va[9], bytes);
            u_owr1.write_stream(PASID_A, va[10], bytes);
            begin
              logic [7:0] tag;
              repeat ($urandom_range(300, 100)) @(posedge clk);
              tag = u_xlate.invalidate(PASID_A, 1, 0, 0);
            end
          join
        end
        repeat ($urandom_range(1500, 300)) @(posedge clk);
      join_any
      disable fork;

      $display("reset: asserted at cycle %0d", cycle);
      @(negedge clk);
      rst_n = 1'b0;
      quiet_clients();
      read_va  = alloc_buffer(PASID_B, 5000, 0, 0);
      write_va = alloc_buffer(PASID_B, 5000, 0, 0);
      other_va = alloc_buffer(PASID_B, 3000, 0, 0);
      fill(PASID_B, read_va, 5000);
      repeat (3) begin
        @(posedge clk);
        check(outputs_quiet(), "a ready or valid output is high in reset");
      end
      fork
        u_rin.read_stream(PASID_B, read_va, 5000);
        u_hwr.write_stream(PASID_B, write_va, 5000);
        u_owr1.write_stream(PASID_B, other_va, 3000);
        begin
          @(negedge clk);
          rst_n = 1'b1;
          @(posedge clk);
          check(outputs_quiet(), "a ready or valid output is high in the first cycle after reset");
        end
      join
      $display("reset: streams after reset done at cycle %0d", cycle);
    end
  endtask

  // Cancel while transfers are outstanding
  task automatic test_cancel();
    longint unsigned read_va;
    longint unsigned write_va;
    byte unsigned old[];
    guard_t guard;
    u_mem.latency_min = 100;
    u_mem.latency_max = 200;
    u_mem.write_latency_min = 100;
    u_mem.write_latency_max = 200;
    for (int n = 0; n < 4; n++) begin
      $display("cancel: round %0d", n);
      read_va  = alloc_buffer(PASID_A, 32768, 0, 0);
      write_va = alloc_buffer(PASID_A, 32768 + 128, 0, 0) + 64;
      fill(PASID_A, read_va, 32768);
      fill(PASID_A, write_va - 64, 32768 + 128);
      old = new[32768];
      foreach (old[i]) old[i] = va_read8(PASID_A, write_va + i);
      guard = guard_take(PASID_A, write_va, 32768);
      fork
        u_rin.cancel_stream(PASID_A, read_va, 32768, 5 + 20 * n);
        u_hwr.cancel_stream(PASID_A, write_va, 32768, 10 + 30 * n);
      join
      guard_check(guard, 32768);
      foreach (old[i]) begin
        byte unsigned seen;
        seen = va_read8(PASID_A, write_va + i);
        if (seen != old[i] && seen != u_hwr.data_now[i]) begin
          check(0, $sformatf(
                "byte %0d of the cancelled write holds %02h, neither old nor new", i, seen));
          break;
        end
      end
    end
    $display("cancel: streams after a cancel");
    read_va  = alloc_buffer(PASID_A, 3000, 0, 0);
    write_va = alloc_buffer(PASID_A, 3000, 0, 0);
    fill(PASID_A, read_va, 3000);
    fork
      u_rin.read_stream(PASID_A, read_va, 3000);
      u_hwr.write_stream(PASID_A, write_va, 3000);
    join
  endtask

  // A command offered while cancel is already high is taken, moves nothing and
  // ends with CANCELLED, and the client's next stream runs as usual
  localparam int unsigned CANCEL_BOUND = 16;

  task automatic cancel_at_command(int unsigned c, int unsigned pasid, longint unsigned va,
                                   int unsigned len, bit pulse = 0);
    case (c)
      0: u_rin.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      1: u_hrd.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      2: u_erd.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      3: u_hwr.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      4: u_owr.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      5: u_ewr.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      6: u_rec.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      7: u_rin1.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      8: u_hrd1.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      9: u_hwr1.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
      default: u_owr1.cancel_at_command(pasid, va, len, CANCEL_BOUND, pulse);
    endcase
  endtask

  task automatic plain_stream(int unsigned c, int unsigned pasid, longint unsigned va,
                              int unsigned len);
    case (c)
      0: u_rin.read_stream(pasid, va, len);
      1: u_hrd.read_stream(pasid, va, len);
      2: u_erd.read_stream(pasid, va, len);
      3: u_hwr.write_stream(pasid, va, len);
      4: u_owr.write_stream(pasid, va, len);
      5: u_ewr.write_stream(pasid, va, len);
      6: u_rec.write_stream(pasid, va, len);
      7: u_rin1.read_stream(pasid, va, len);
      8: u_hrd1.read_stream(pasid, va, len);
      9: u_hwr1.write_stream(pasid, va, len);
      default: u_owr1.write_stream(pasid, va, len);
    endcase
  endtask

  // Take each client's command under cancel, then a plain stream, one client at a time
  task automatic cancel_each_client(string test, string how, bit pulse, int unsigned pasid[11],
                                    longint unsigned va[11], int unsigned len[11]);
    string names[11] = '{"rin 0", "hrd 0", "erd", "hwr 0", "owr 0", "ewr", "rec", "rin 1", "hrd 1",
                         "hwr 1", "owr 1"};
    int unsigned requests;
    for (int c = 0; c < 11; c++) begin
      clear_burst_counts();
      requests = u_xlate.requests_seen;
      $display("%s: %s offers %0d bytes with %s", test, names[c], len[c], how);
      cancel_at_command(c, pasid[c], va[c], len[c], pulse);
      for (int id = 0; id < 16; id++) begin
        check(ar_bursts[id] + aw_bursts[id] == 0, $sformatf(
              "%s: %0d bursts with ID %0d from a stream taken with %s", names[c],
              ar_bursts[id] + aw_bursts[id], id, how));
      end
      check(u_xlate.requests_seen == requests, $sformatf(
            "%s: a translation request from a stream taken with %s", names[c], how));
      $display("%s: %s streams %0d bytes after it", test, names[c], len[c]);
      plain_stream(c, pasid[c], va[c], len[c]);
    end
  endtask

  // Allocate and fill one buffer per client
  task automatic cancel_buffers(bit swap, int unsigned base, int unsigned step, int unsigned skew,
                                output int unsigned pasid[11], output longint unsigned va[11],
                                output int unsigned len[11]);
    for (int c = 0; c < 11; c++) begin
      pasid[c] = ((c % 2) != swap) ? PASID_B : PASID_A;
      len[c] = base + step * c;
      va[c] = alloc_buffer(pasid[c], len[c] + 64, 0, 0) + skew * c;
      fill(pasid[c], va[c], len[c]);
    end
  endtask

  task automatic test_cancel_command();
    int unsigned pasid[11];
    int unsigned len[11];
    longint unsigned va[11];
    cancel_buffers(1'b0, 2000, 517, 5, pasid, va, len);
    cancel_each_client("cancel_command", "cancel high", 1'b0, pasid, va, len);

    // Take every client at once, beside streams of the others
    $display("cancel_command: every client at once");
    clear_burst_counts();
    for (int c = 0; c < 11; c++) begin
      fork
        automatic int unsigned k = c;
        begin
          cancel_at_command(k, pasid[k], va[k], len[k]);
          plain_stream(k, pasid[k], va[k], len[k]);
        end
      join_none
    end
    wait fork;
  endtask

  // Cancel high only in the cycle that takes the command still ends the stream
  // with CANCELLED before its first lookup
  task automatic test_cancel_pulse();
    int unsigned pasid[11];
    int unsigned len[11];
    longint unsigned va[11];
    cancel_buffers(1'b1, 1500, 389, 3, pasid, va, len);
    cancel_each_client("cancel_pulse", "a cancel pulse", 1'b1, pasid, va, len);
  endtask

  // Error responses end the stream with BUS_ERROR
  task automatic test_bus_error();
    longint unsigned read_va;
    longint unsigned write_va;
    longint unsigned pa;
    read_va  = alloc_buffer(PASID_A, 3 * 4096, 0, 1) + 7;
    write_va = alloc_buffer(PASID_A, 3 * 4096, 0, 1) + 9;
    fill(PASID_A, read_va, 3 * 4096 - 20);
    void'(va_to_pa(PASID_A, read_va + 4096, pa));
    inject_error(pa, 2'b10);
    void'(va_to_pa(PASID_A, write_va + 2 * 4096, pa));
    inject_error(pa, 2'b11);
    $display("bus_error: SLVERR on a read page, DECERR on a write page");
    fork
      u_erd.read_stream(PASID_A, read_va, 3 * 4096 - 20, 2'd2);
      u_rec.write_stream(PASID_A, write_va, 3 * 4096 - 20, 2'd2);
    join
    $display("bus_error: streams after the errors");
    read_va  = alloc_buffer(PASID_A, 3000, 0, 0);
    write_va = alloc_buffer(PASID_A, 3000, 0, 0);
    fill(PASID_A, read_va, 3000);
    fork
      u_erd.read_stream(PASID_A, read_va, 3000);
      u_rec.write_stream(PASID_A, write_va, 3000);
    join
  endtask


  // One stream on each client alone, whose bursts must carry only its own ID
  task automatic test_client_ids();
    logic [MEM_ID_W-1:0] ids[11] = '{ID_RIN0, ID_HRD0, ID_ERD, ID_HWR0, ID_OWR0, ID_EWR, ID_REC,
                                     ID_RIN1, ID_HRD1, ID_HWR1, ID_OWR1};
    string names[11] = '{"rin 0", "hrd 0", "erd", "hwr 0", "owr 0", "ewr", "rec", "rin 1", "hrd 1",
                         "hwr 1", "owr 1"};
    for (int c = 0; c < 11; c++) begin
      int unsigned pasid;
      int unsigned len;
      longint unsigned va;
      guard_t guard;
      pasid = (c % 2) ? PASID_B : PASID_A;
      len = 3000 + 64 * c;
      va = alloc_buffer(pasid, len + 256, 0, 0) + 64 + 7 * c;
      fill(pasid, va - 64, len + 128);
      guard = guard_take(pasid, va, len);
      clear_burst_counts();
      $display("client_ids: %0d bytes on %s, expected ID %0d", len, names[c], ids[c]);
      plain_stream(c, pasid, va, len);
      guard_check(guard, len);
      for (int id = 0; id < 16; id++) begin
        int unsigned bursts;
        bursts = ar_bursts[id] + aw_bursts[id];
        if (id == ids[c]) check(bursts >= 6, $sformatf("%s: %0d bursts with ID %0d", names[c], bursts, id));
        else check(bursts == 0, $sformatf("%s: %0d bursts with ID %0d", names[c], bursts, id));
      end
    end
  endtask

  // Random streams on both pipelines at once, with backpressure everywhere
  task automatic test_pipes_interleave(int unsigned count);
    int unsigned pipe_bursts[2];
    u_mem.ready_percent = 40;
    u_mem.data_percent = 50;
    u_xlate.ready_percent = 60;
    u_xlate.answer_percent = 60;
    all_ready_percent(50);
    u_hrd1.priv = 1;
    u_owr.priv = 1;
    clear_burst_counts();
    $display("pipes_interleave: %0d random streams on each of the eight pipeline clients", count);
    fork
      random_client_streams(0, count);
      random_client_streams(1, count);
      random_client_streams(3, count);
      random_client_streams(4, count);
      random_client_streams(7, count);
      random_client_streams(8, count);
      random_client_streams(9, count);
      random_client_streams(10, count);
    join
    pipe_bursts[0] = ar_bursts[ID_RIN0] + ar_bursts[ID_HRD0] + aw_bursts[ID_HWR0] + aw_bursts[ID_OWR0];
    pipe_bursts[1] = ar_bursts[ID_RIN1] + ar_bursts[ID_HRD1] + aw_bursts[ID_HWR1] + aw_bursts[ID_OWR1];
    $display("pipes_interleave: %0d and %0d bursts, %0d switches between the pipelines",
             pipe_bursts[0], pipe_bursts[1], pipe_switches);
    check(pipe_bursts[0] != 0 && pipe_bursts[1] != 0, "a pipeline issued no burst");
    check(4 * pipe_switches >= (pipe_bursts[0] < pipe_bursts[1] ? pipe_bursts[0] : pipe_bursts[1]),
          "the two pipelines' bursts were not interleaved");
  endtask

  // Equal loads on both pipelines with the outstanding limits reached, so the
  // arbitration alone decides how the bus is shared
  localparam int unsigned FAIR_READ_BYTES = 98304;
  localparam int unsigned FAIR_WRITE_BYTES = 49152;

  task automatic test_pipes_fair();
    longint unsigned va[8];
    int unsigned done_first;
    int unsigned pipe_beats[2];
    int unsigned pipe_total;
    u_mem.latency_min = 300;
    u_mem.latency_max = 400;
    u_mem.write_latency_min = 300;
    u_mem.write_latency_max = 400;
    u_mem.ready_percent = 100;
    u_mem.data_percent = 100;
    for (int c = 0; c < 8; c++) begin
      va[c] = alloc_buffer(PASID_A, FAIR_READ_BYTES, 0, 0);
      fill(PASID_A, va[c], FAIR_READ_BYTES);
    end
    pipe_total = 2 * (FAIR_READ_BYTES + FAIR_WRITE_BYTES) / 64;
    clear_burst_counts();
    $display("pipes_fair: both pipelines move %0d read and %0d write bytes per stream",
             FAIR_READ_BYTES, FAIR_WRITE_BYTES);
    fork
      begin
        fork
          u_rin.read_stream(PASID_A, va[0], FAIR_READ_BYTES);
          u_hrd.read_stream(PASID_A, va[1], FAIR_READ_BYTES);
          u_hwr.write_stream(PASID_A, va[2], FAIR_WRITE_BYTES);
          u_owr.write_stream(PASID_A, va[3], FAIR_WRITE_BYTES);
        join
        done_first = 0;
      end
      begin
        fork
          u_rin1.read_stream(PASID_A, va[4], FAIR_READ_BYTES);
          u_hrd1.read_stream(PASID_A, va[5], FAIR_READ_BYTES);
          u_hwr1.write_stream(PASID_A, va[6], FAIR_WRITE_BYTES);
          u_owr1.write_stream(PASID_A, va[7], FAIR_WRITE_BYTES);
        join
        done_first = 1;
      end
    join_any
    pipe_beats[0] = u_rin.beats_seen + u_hrd.beats_seen + u_hwr.beats_sent + u_owr.beats_sent;
    pipe_beats[1] = u_rin1.beats_seen + u_hrd1.beats_seen + u_hwr1.beats_sent + u_owr1.beats_sent;
    $display("pipes_fair: pipeline %0d done at cycle %0d, beats moved %0d and %0d of %0d each",
             done_first, cycle, pipe_beats[0], pipe_beats[1], pipe_total);
    $display("pipes_fair: read bursts %0d and %0d, write bursts %0d and %0d",
             ar_bursts[ID_RIN0] + ar_bursts[ID_HRD0], ar_bursts[ID_RIN1] + ar_bursts[ID_HRD1],
             aw_bursts[ID_HWR0] + aw_bursts[ID_OWR0], aw_bursts[ID_HWR1] + aw_bursts[ID_OWR1]);
    check(100 * pipe_beats[1 - done_first] >= 85 * pipe_total, $sformatf(
          "pipeline %0d had moved only %0d of %0d beats when the other finished",
          1 - done_first, pipe_beats[1 - done_first], pipe_total));
    wait fork;
    $display("pipes_fair: both pipelines done at cycle %0d", cycle);
  endtask

  // Page request host
  // The host answers each page request after a random latency, as the plan
  // of its page says: a response code, whether it makes the page present
  // with the access first, and whether it first invalidates a range of pages
  // and waits for the completion, as an operating system does for a
  // copy-on-write fault. A page without a plan is made present and answered
  // SUCCESS.
  typedef struct {
    logic [1:0] code;
    bit fix;
    bit invalidate;
    bit invalidate_all;
    longint unsigned inv_first;
    longint unsigned inv_last;
  } pr_plan_t;

  pr_plan_t pr_plans[page_key_t];
  int unsigned pr_latency_min = 50;
  int unsigned pr_latency_max = 400;
  bit pr_hold_all;
  int unsigned pr_answers;
  int unsigned pr_inval_busy;
  int unsigned stat_sent_seen;
  int unsigned stat_failed_seen;
  int unsigned prlog_seen;
  logic [3:0] prlog_tags[$];

  function automatic void plan_page(int unsigned pasid, longint unsigned vpn, logic [1:0] code,
                                    bit fix = 1, bit invalidate = 0, bit invalidate_all = 0,
                                    longint unsigned inv_first = 0, longint unsigned inv_last = 0);
    pr_plan_t plan;
    plan.code = code;
    plan.fix = fix;
    plan.invalidate = invalidate;
    plan.invalidate_all = invalidate_all;
    plan.inv_first = invalidate && !invalidate_all && inv_last == 0 ? vpn : inv_first;
    plan.inv_last = invalidate && !invalidate_all && inv_last == 0 ? vpn : inv_last;
    pr_plans[key(pasid, vpn)] = plan;
  endfunction

  // Make a page present with the access of a request
  function automatic void make_present(int unsigned pasid, longint unsigned vpn, bit is_write);
    denied_4k.delete(key(pasid, vpn));
    if (pt_4k.exists(key(pasid, vpn))) begin
      if (is_write) pt_4k[key(pasid, vpn)].write = 1;
      else pt_4k[key(pasid, vpn)].read = 1;
    end
  endfunction

  task automatic pr_answer(lgz_mem_pr_pkg::request_t request);
    pr_plan_t plan;
    logic [7:0] inv_tag;
    plan = '{code: 2'd0, fix: 1, invalidate: 0, invalidate_all: 0, inv_first: 0, inv_last: 0};
    if (pr_plans.exists(key(request.pasid, request.vpn))) plan = pr_plans[key(request.pasid, request.vpn)];
    repeat ($urandom_range(pr_latency_max, pr_latency_min)) @(posedge clk);
    while (pr_hold_all) @(posedge clk);
    if (request.generation != u_pr.generation) return;
    if (plan.invalidate) begin
      foreach (outstanding[serial]) begin
        if (outstanding[serial].pasid == request.pasid && outstanding[serial].is_write) begin
          pr_inval_busy++;
          break;
        end
      end
      inv_tag = u_xlate.invalidate(request.pasid, plan.invalidate_all, plan.inv_first,
                                   plan.inv_last);
      u_xlate.wait_invalidation(inv_tag);
      if (request.generation != u_pr.generation) return;
    end
    if (plan.code == 2'd0 && plan.fix) make_present(request.pasid, request.vpn, request.is_write);
    @(negedge clk);
    if (request.generation != u_pr.generation) return;
    u_pr.respond(request.tag, plan.code);
    pr_answers++;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      while (u_pr.requests.size() != 0) begin
        lgz_mem_pr_pkg::request_t request;
        request = u_pr.requests.pop_front();
        fork
          pr_answer(request);
        join_none
      end
    end
  end

  // Count the statistics pulses and the stray-response log
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat_pr_sent) stat_sent_seen++;
      if (stat_pr_failed) stat_failed_seen++;
      if (prlog_valid) begin
        prlog_seen++;
        prlog_tags.push_back(prlog_tag);
      end
    end
  end

  // Measure the time from a completion that shows a fault to its page
  // request, and from SUCCESS to the translation request that follows
  longint fault_cpl_cycle[page_key_t];
  longint success_cycle[page_key_t];
  logic [51:0] tag_vpn[16];
  int unsigned tag_pasid[16];
  longint fault_delay_max;
  longint resume_delay_max;
  int unsigned fault_delays;
  int unsigned resume_delays;
  bit preq_offered;
  logic [51:0] cpl_vpn[8];
  int unsigned cpl_pasid[8];

  always @(posedge clk) begin
    if (rst_n) begin
      if (xreq_valid && xreq_ready) begin
        cpl_vpn[xreq_tag] = xreq_vpn;
        cpl_pasid[xreq_tag] = xreq_pasid;
      end
      if (xcpl_valid && xcpl_ready && (!xcpl_ok || !xcpl_read || !xcpl_write)) begin
        fault_cpl_cycle[key(cpl_pasid[xcpl_tag], cpl_vpn[xcpl_tag])] = cycle;
      end
      if (preq_valid && !preq_offered) begin
        if (fault_cpl_cycle.exists(key(preq_pasid, preq_vpn))) begin
          longint delay;
          delay = cycle - fault_cpl_cycle[key(preq_pasid, preq_vpn)];
          fault_cpl_cycle.delete(key(preq_pasid, preq_vpn));
          fault_delays++;
          if (delay > fault_delay_max) fault_delay_max = delay;
        end
      end
      preq_offered = preq_valid && !preq_ready;
      if (preq_valid && preq_ready) begin
        tag_vpn[preq_tag] = preq_vpn;
        tag_pasid[preq_tag] = preq_pasid;
      end
      if (prsp_valid && prsp_ready && prsp_code == 2'd0 && u_pr.tag_out[prsp_tag]) begin
        success_cycle[key(tag_pasid[prsp_tag], tag_vpn[prsp_tag])] = cycle;
      end
      if (xreq_valid && success_cycle.exists(key(xreq_pasid, xreq_vpn))) begin
        longint delay;
        delay = cycle - success_cycle[key(xreq_pasid, xreq_vpn)];
        success_cycle.delete(key(xreq_pasid, xreq_vpn));
        resume_delays++;
        if (delay > resume_delay_max) resume_delay_max = delay;
      end
    end else begin
      fault_cpl_cycle.delete();
      success_cycle.delete();
      preq_offered = 0;
    end
  end

  task automatic set_pr_alloc(int unsigned alloc);
    @(negedge clk);
    cfg_pr_alloc = alloc[PR_ALLOC_W-1:0];
    u_pr.alloc = alloc;
  endtask

  task automatic all_block(bit block);
    u_rin.block = block;
    u_hrd.block = block;
    u_hwr.block = block;
    u_owr.block = block;
    u_rin1.block = block;
    u_hrd1.block = block;
    u_hwr1.block = block;
    u_owr1.block = block;
    u_erd.block = block;
    u_ewr.block = block;
  endtask

  // Check the page waits that a stream reported
  function automatic void check_waited(string name, bit waited, bit expected);
    check(waited == expected, $sformatf("%s: pr_wait %s", name,
                                        expected ? "never high" : "high without a fault"));
  endfunction

  // One read and one write buffer per stream, each with one page absent
  // (client c: 0 rin, 1 hrd, 2 hwr, 3 owr, then pipeline 1, 8 erd, 9 ewr)
  longint unsigned pr_va[10];
  int unsigned pr_len[10];
  longint unsigned pr_page[10];
  longint unsigned pr_fault_addr[10];

  task automatic pr_buffers(int unsigned pages, int unsigned absent, bit read_only_write = 0);
    for (int c = 0; c < 10; c++) begin
      bit writes;
      writes = c inside {2, 3, 6, 7, 9};
      pr_len[c] = pages * 4096 - 300;
      pr_va[c] = alloc_buffer(PASID_A, pr_len[c] + 200, 0, 1, 1, !(writes && read_only_write)) + 100;
      fill(PASID_A, pr_va[c], pr_len[c]);
      pr_page[c] = (pr_va[c] >> 12) + absent;
      pr_fault_addr[c] = absent == 0 ? pr_va[c] : pr_page[c] << 12;
      if (writes && read_only_write) begin
        pr_page[c] = pr_va[c] >> 12;
        pr_fault_addr[c] = pr_va[c];
      end else begin
        deny_4k(PASID_A, pr_page[c]);
      end
    end
  endtask

  // Run the ten streams on their buffers and check each end
  task automatic pr_run_all(logic [1:0] status[10], logic [1:0] pr[10]);
    longint unsigned fault[10];
    for (int c = 0; c < 10; c++) fault[c] = pr_fault_addr[c];
    fork
      u_rin.read_stream(PASID_A, pr_va[0], pr_len[0], status[0], fault[0], pr[0]);
      u_hrd.read_stream(PASID_A, pr_va[1], pr_len[1], status[1], fault[1], pr[1]);
      u_hwr.write_stream(PASID_A, pr_va[2], pr_len[2], status[2], fault[2], pr[2]);
      u_owr.write_stream(PASID_A, pr_va[3], pr_len[3], status[3], fault[3], pr[3]);
      u_rin1.read_stream(PASID_A, pr_va[4], pr_len[4], status[4], fault[4], pr[4]);
      u_hrd1.read_stream(PASID_A, pr_va[5], pr_len[5], status[5], fault[5], pr[5]);
      u_hwr1.write_stream(PASID_A, pr_va[6], pr_len[6], status[6], fault[6], pr[6]);
      u_owr1.write_stream(PASID_A, pr_va[7], pr_len[7], status[7], fault[7], pr[7]);
      u_erd.read_stream(PASID_A, pr_va[8], pr_len[8], status[8], fault[8], pr[8]);
      u_ewr.write_stream(PASID_A, pr_va[9], pr_len[9], status[9], fault[9], pr[9]);
    join
  endtask

  function automatic void check_all_waited(bit expected);
    check_waited("rin 0", u_rin.waited, expected);
    check_waited("hrd 0", u_hrd.waited, expected);
    check_waited("hwr 0", u_hwr.waited, expected);
    check_waited("owr 0", u_owr.waited, expected);
    check_waited("rin 1", u_rin1.waited, expected);
    check_waited("hrd 1", u_hrd1.waited, expected);
    check_waited("hwr 1", u_hwr1.waited, expected);
    check_waited("owr 1", u_owr1.waited, expected);
    check_waited("erd", u_erd.waited, expected);
    check_waited("ewr", u_ewr.waited, expected);
  endfunction

  function automatic void check_requests(int unsigned prior[16], int unsigned expected);
    logic [3:0] tags[10] = '{4'd0, 4'd1, 4'd2, 4'd3, 4'd8, 4'd9, 4'd10, 4'd11, 4'd4, 4'd5};
    foreach (tags[i]) begin
      check(u_pr.requests_by_tag[tags[i]] - prior[tags[i]] == expected, $sformatf(
            "tag %0d sent %0d page requests, expected %0d", tags[i],
            u_pr.requests_by_tag[tags[i]] - prior[tags[i]], expected));
    end
    check(u_pr.requests_by_tag[6] == 0 && u_pr.requests_by_tag[7] == 0,
          "a page request with the record tag or tag 7");
  endfunction

  // Fault and SUCCESS on every stream, absent pages and copy-on-write
  task automatic test_pr_success();
    logic [1:0] ok[10] = '{default: 2'd0};
    int unsigned prior[16];
    longint unsigned rec_va;
    set_pr_alloc(10);
    all_block(1);

    $display("pr_success: an absent page in mid-stream on all ten streams at once");
    prior = u_pr.requests_by_tag;
    pr_buffers(4, 2);
    pr_run_all(ok, ok);
    check_all_waited(1);
    check_requests(prior, 1);

    $display("pr_success: the first page absent");
    prior = u_pr.requests_by_tag;
    pr_buffers(2, 0);
    pr_run_all(ok, ok);
    check_requests(prior, 1);

    $display("pr_success: writes to read-only buffers, upgraded after an invalidation");
    prior = u_pr.requests_by_tag;
    pr_buffers(3, 1, 1);
    for (int c = 0; c < 10; c++) begin
      if (c inside {2, 3, 6, 7, 9}) begin
        for (longint unsigned page = pr_va[c] >> 12; page <= (pr_va[c] + pr_len[c] - 1) >> 12; page++)
          plan_page(PASID_A, page, 2'd0, 1, 1);
      end
    end
    pr_run_all(ok, ok);
    check(u_xlate.invalidations_done >= 5, "no invalidation before the upgrades");

    $display("pr_success: records never send a page request");
    rec_va = alloc_buffer(PASID_A, 4096, 0, 1);
    deny_4k(PASID_A, rec_va >> 12);
    prior = u_pr.requests_by_tag;
    u_rec.write_stream(PASID_A, rec_va + 64, 32, 2'd1, rec_va + 64);
    check(u_pr.requests_seen == 0 || u_pr.requests_by_tag[6] == prior[6],
          "the record stream sent a page request");
    $display("pr_success: fault to request at most %0d cycles over %0d faults, SUCCESS to translation request at most %0d cycles over %0d",
             fault_delay_max, fault_delays, resume_delay_max, resume_delays);
  endtask

  // INVALID and FAILURE end the stream with FAULT and the outcome
  task automatic test_pr_fail();
    logic [1:0] fault[10] = '{default: 2'd1};
    logic [1:0] outcome[10];
    set_pr_alloc(10);
    all_block(1);
    $display("pr_fail: INVALID on every stream");
    pr_buffers(4, 2);
    for (int c = 0; c < 10; c++) plan_page(PASID_A, pr_page[c], 2'd1);
    outcome = '{default: 2'd1};
    pr_run_all(fault, outcome);
    check_all_waited(1);

    $display("pr_fail: FAILURE and code 3 on every stream");
    pr_buffers(3, 1);
    for (int c = 0; c < 10; c++) plan_page(PASID_A, pr_page[c], c % 2 ? 2'd3 : 2'd2);
    outcome = '{default: 2'd2};
    pr_run_all(fault, outcome);

    $display("pr_fail: SUCCESS that leaves the page denied");
    pr_buffers(3, 2);
    for (int c = 0; c < 10; c++) plan_page(PASID_A, pr_page[c], 2'd0, 0);
    outcome = '{default: 2'd3};
    pr_run_all(fault, outcome);

    $display("pr_fail: SUCCESS that leaves a read-only page read-only");
    pr_buffers(3, 1, 1);
    for (int c = 0; c < 10; c++) begin
      if (c inside {2, 3, 6, 7, 9}) begin
        plan_page(PASID_A, pr_page[c], 2'd0, 0, 1);
        outcome[c] = 2'd3;
        fault[c] = 2'd1;
      end else begin
        outcome[c] = 2'd0;
        fault[c] = 2'd0;
        denied_4k.delete(key(PASID_A, pr_page[c]));
      end
    end
    pr_run_all(fault, outcome);

    $display("pr_fail: streams without cmd_block fault at once with no request");
    all_block(0);
    begin
      int unsigned requests;
      requests = u_pr.requests_seen;
      pr_buffers(3, 1);
      outcome = '{default: 2'd0};
      fault = '{default: 2'd1};
      pr_run_all(fault, outcome);
      check(u_pr.requests_seen == requests, "a stream without cmd_block sent a page request");
      check_all_waited(0);
    end
    check(stat_failed_seen == 20, $sformatf("%0d failed-request pulses, expected 20",
                                            stat_failed_seen));
  endtask

  // One page request at a time for ten faulting streams, then a lowered PR_ALLOC
  task automatic test_pr_alloc();
    logic [1:0] ok[10] = '{default: 2'd0};
    $display("pr_alloc: PR_ALLOC 1, ten streams fault at once");
    set_pr_alloc(1);
    all_block(1);
    pr_latency_min = 20;
    pr_latency_max = 200;
    pr_buffers(3, 1);
    pr_run_all(ok, ok);
    check(u_pr.max_outstanding == 1, $sformatf("%0d page requests outstanding at most, expected 1",
                                                 u_pr.max_outstanding));

    $display("pr_alloc: PR_ALLOC 4 lowered to 1 with four requests outstanding");
    set_pr_alloc(4);
    pr_hold_all = 1;
    pr_buffers(3, 1);
    fork
      pr_run_all(ok, ok);
      begin
        while (u_pr.outstanding < 4) @(posedge clk);
        set_pr_alloc(1);
        repeat (200) @(posedge clk);
        check(u_pr.outstanding == 4, $sformatf("%0d requests outstanding while all are held",
                                               u_pr.outstanding));
        pr_hold_all = 0;
      end
    join
    check(u_pr.max_outstanding == 4, $sformatf("%0d page requests outstanding at most, expected 4",
                                                 u_pr.max_outstanding));
  endtask

  // Cancel while waiting for allocation and while the request is outstanding
  task automatic test_pr_cancel();
    longint unsigned va[4];
    int unsigned prior[16];
    int unsigned xreqs;
    longint cancel_cycle;
    set_pr_alloc(1);
    all_block(1);
    for (int c = 0; c < 4; c++) begin
      va[c] = alloc_buffer(PASID_A, 3 * 4096, 0, 1) + 64;
      fill(PASID_A, va[c], 3 * 4096 - 128);
      deny_4k(PASID_A, (va[c] >> 12) + (c == 1 ? 0 : 1));
    end
    pr_hold_all = 1;
    prior = u_pr.requests_by_tag;

    $display("pr_cancel: a stream cancelled while it waits for allocation");
    fork
      u_rin.read_stream(PASID_A, va[0], 3 * 4096 - 128);
      begin
        while (u_pr.outstanding == 0) @(posedge clk);
        u_hwr.open_stream(PASID_A, va[1], 3 * 4096 - 128);
        fork
          u_hwr.send_beats();
        join_none
        u_hwr.wait_pr_wait();
        repeat (20) @(posedge clk);
        check(u_pr.requests_by_tag[2] == prior[2], "a request sent past PR_ALLOC");
        @(negedge clk);
        u_hwr.stop_sending = 1;
        u_hwr.cancel = 1;
        cancel_cycle = cycle;
        u_hwr.wait_done();
        u_hwr.cancel = 0;
        $display("pr_cancel: ended %0d cycles after the cancel", cycle - cancel_cycle);
        // The walker ends at once; the stream then drops its 32 buffered beats,
        // one per cycle
        check(cycle - cancel_cycle < 40, $sformatf(
              "the stream that waited for allocation ended %0d cycles after its cancel",
              cycle - cancel_cycle));
        check(u_hwr.status_seen == 2'd3 && u_hwr.pr_seen == 2'd0, $sformatf(
              "the stream cancelled in its wait for allocation ended with %0d, pr %0d",
              u_hwr.status_seen, u_hwr.pr_seen));
        check(u_pr.requests_by_tag[2] == prior[2], "the cancelled stream sent a page request");

        $display("pr_cancel: a stream cancelled while its request is outstanding");
        pr_hold_all = 0;
        while (u_pr.outstanding != 0) @(posedge clk);
        pr_hold_all = 1;
        u_owr.open_stream(PASID_A, va[2], 3 * 4096 - 128);
        fork
          u_owr.send_beats();
        join_none
        while (u_pr.requests_by_tag[3] == prior[3]) @(posedge clk);
        @(negedge clk);
        u_owr.stop_sending = 1;
        u_owr.cancel = 1;
        repeat (300) @(posedge clk);
        check(!u_owr.done_seen, "a stream ended before the response to its page request");
        xreqs = u_xlate.requests_seen;
        pr_hold_all = 0;
        u_owr.wait_done();
        u_owr.cancel = 0;
        check(u_owr.status_seen == 2'd3 && u_owr.pr_seen == 2'd0, $sformatf(
              "the stream cancelled with its request outstanding ended with %0d, pr %0d",
              u_owr.status_seen, u_owr.pr_seen));
        repeat (100) @(posedge clk);
        check(u_xlate.requests_seen == xreqs, "a translation request after a cancelled page wait");
      end
    join

    $display("pr_cancel: INVALID to a cancelled read stream");
    pr_hold_all = 1;
    plan_page(PASID_A, (va[3] >> 12) + 1, 2'd1);
    u_hrd.open_stream(PASID_A, va[3], 3 * 4096 - 128);
    while (u_pr.requests_by_tag[1] == prior[1]) @(posedge clk);
    @(negedge clk);
    u_hrd.cancel = 1;
    repeat (50) @(posedge clk);
    pr_hold_all = 0;
    u_hrd.wait_done();
    u_hrd.cancel = 0;
    check(u_hrd.status_seen == 2'd3 && u_hrd.pr_seen == 2'd0, $sformatf(
          "the read stream cancelled with its request outstanding ended with %0d, pr %0d",
          u_hrd.status_seen, u_hrd.pr_seen));

    $display("pr_cancel: streams after the cancels");
    for (int c = 0; c < 2; c++) begin
      va[c] = alloc_buffer(PASID_A, 2 * 4096, 0, 1) + 64;
      fill(PASID_A, va[c], 4096);
      deny_4k(PASID_A, (va[c] >> 12) + 1);
    end
    fork
      u_hwr.write_stream(PASID_A, va[0], 6000);
      u_owr.write_stream(PASID_A, va[1], 6000);
    join
  endtask

  // Responses whose tag has no outstanding request
  task automatic test_pr_stray();
    longint unsigned va;
    logic [3:0] tags[$] = '{4'd9, 4'd6, 4'd15, 4'd0};
    set_pr_alloc(4);
    all_block(1);
    $display("pr_stray: responses with no request at all");
    foreach (tags[i]) begin
      @(negedge clk);
      u_pr.stray(tags[i], 2'(i));
    end
    repeat (20) @(posedge clk);
    check(prlog_seen == 4, $sformatf("%0d stray responses logged, expected 4", prlog_seen));
    foreach (tags[i]) begin
      check(prlog_tags.size() > i && prlog_tags[i] == tags[i], $sformatf(
            "stray response %0d logged with the wrong tag", i));
    end
    check(stat_failed_seen == 0, "a stray response counted as failed");

    $display("pr_stray: a stray response beside an outstanding request");
    va = alloc_buffer(PASID_A, 3 * 4096, 0, 1) + 64;
    fill(PASID_A, va, 2 * 4096);
    deny_4k(PASID_A, (va >> 12) + 1);
    pr_hold_all = 1;
    fork
      u_owr.write_stream(PASID_A, va, 2 * 4096);
      begin
        while (u_pr.outstanding == 0) @(posedge clk);
        @(negedge clk);
        u_pr.stray(4'd2, 2'd1);
        u_pr.stray(4'd11, 2'd0);
        repeat (30) @(posedge clk);
        check(u_owr.busy && !u_owr.done_seen, "a stray response ended a waiting stream");
        check(prlog_seen == 6, $sformatf("%0d stray responses logged, expected 6", prlog_seen));
        pr_hold_all = 0;
      end
    join
    check(stat_failed_seen == 0, "a stray response counted as failed");
  endtask

  // Copy-on-write with the host's invalidation before the answer, while other
  // bursts of the stream hold translations
  task automatic test_pr_inval_cow();
    longint unsigned va[2];
    int unsigned len = 4 * 4096 - 256;
    int unsigned invalidations;
    set_pr_alloc(2);
    all_block(1);
    u_mem.write_latency_min = 400;
    u_mem.write_latency_max = 600;
    pr_latency_min = 10;
    pr_latency_max = 30;
    for (int c = 0; c < 2; c++) begin
      va[c] = alloc_buffer(PASID_A, len + 256, 0, 1) + 128;

      // Keep the last two pages read-only
      pt_4k[key(PASID_A, (va[c] >> 12) + 2)].write = 0;
      pt_4k[key(PASID_A, (va[c] >> 12) + 3)].write = 0;
    end
    plan_page(PASID_A, (va[0] >> 12) + 2, 2'd0, 1, 1, 0, va[0] >> 12, (va[0] >> 12) + 3);
    plan_page(PASID_A, (va[0] >> 12) + 3, 2'd0, 1, 1, 0, va[0] >> 12, (va[0] >> 12) + 3);
    plan_page(PASID_A, (va[1] >> 12) + 2, 2'd0, 1, 1, 1);
    plan_page(PASID_A, (va[1] >> 12) + 3, 2'd0, 1, 1, 1);
    invalidations = u_xlate.invalidations_done;
    $display("pr_inval_cow: HARQ writes upgraded after a range and a whole-PASID invalidation");
    fork
      u_hwr.write_stream(PASID_A, va[0], len);
      u_hwr1.write_stream(PASID_A, va[1], len);
    join
    check(u_xlate.invalidations_done == invalidations + 4, $sformatf(
          "%0d invalidations completed, expected 4", u_xlate.invalidations_done - invalidations));
    check(u_hwr.waited && u_hwr1.waited, "a HARQ write never waited for its page");
    $display("pr_inval_cow: %0d of 4 invalidations started while writes of the PASID were outstanding",
             pr_inval_busy);
    check(pr_inval_busy >= 2, "no invalidation met the stream's outstanding writes");
  endtask

  // An older read-only answer in flight when SUCCESS arrives
  task automatic test_pr_older_answer();
    longint unsigned write_va;
    longint unsigned read_va;
    longint unsigned page;
    int unsigned len = 2 * 4096 - 256;
    set_pr_alloc(2);
    all_block(1);
    write_va = alloc_buffer(PASID_A, len + 256, 0, 1) + 128;
    page = (write_va >> 12) + 1;
    read_va = page << 12;
    fill(PASID_A, read_va, 2048);
    deny_4k(PASID_A, page);
    pr_hold_all = 1;
    $display("pr_older_answer: a HARQ write waits for its absent page");
    fork
      u_hwr.write_stream(PASID_A, write_va, len);
      begin
        while (u_pr.outstanding == 0) @(posedge clk);

        // Map the page read-only and let a read on the other pipeline fetch it
        $display("pr_older_answer: the host maps the page read-only, an input read fetches it");
        denied_4k.delete(key(PASID_A, page));
        pt_4k[key(PASID_A, page)].write = 0;
        u_hold.catch_page(page);
        fork
          u_rin1.read_stream(PASID_A, read_va, 2048);
        join_none
        while (u_hold.caught !== 1'b1) @(posedge clk);

        // Make the page writable without an invalidation and answer SUCCESS
        $display("pr_older_answer: the page made writable and SUCCESS sent while the read-only answer is in flight");
        pt_4k[key(PASID_A, page)].write = 1;
        pr_hold_all = 0;
        while (!success_cycle.exists(key(PASID_A, page)) && resume_delays == 0) @(posedge clk);
        repeat (60) @(posedge clk);
        u_hold.release_held();
        wait fork;
      end
    join
    check(u_hold.delivered == 1, "the read-only answer was never delivered");
  endtask

  // A reset with page requests outstanding, then faults on the same streams
  task automatic test_pr_reset();
    logic [1:0] ok[10] = '{default: 2'd0};
    set_pr_alloc(10);
    all_block(1);
    pr_hold_all = 1;
    pr_buffers(3, 1);
    $display("pr_reset: ten page requests outstanding");
    fork
      begin
        fork
          pr_run_all(ok, ok);
        join_none
        while (u_pr.outstanding < 10) @(posedge clk);
        repeat (20) @(posedge clk);
        disable fork;
      end
    join
    $display("pr_reset: reset asserted at cycle %0d", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    quiet_clients();
    pr_hold_all = 0;
    repeat (3) begin
      @(posedge clk);
      check(outputs_quiet(), "a ready or valid output is high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(outputs_quiet(), "a ready or valid output is high in the first cycle after reset");
    $display("pr_reset: the same streams fault again after the reset");
    pr_buffers(3, 1);
    pr_run_all(ok, ok);
    check(u_pr.outstanding == 0, "page requests outstanding at the end");
  endtask

  // Both time budgets with every other stream busy
  task automatic test_pr_budget();
    longint unsigned va[11];
    int unsigned bytes = 40000;
    set_pr_alloc(10);
    all_block(1);
    pr_latency_min = 50;
    pr_latency_max = 100;
    $display("pr_budget: one absent page per stream, every stream busy");
    for (int c = 0; c < 11; c++) begin
      va[c] = alloc_buffer(PASID_A, bytes, 0, 0);
      fill(PASID_A, va[c], bytes);
      if (c != 6) deny_4k(PASID_A, (va[c] >> 12) + 3 + c % 4);
    end
    fork
      u_rin.read_stream(PASID_A, va[0], bytes);
      u_hrd.read_stream(PASID_A, va[1], bytes);
      u_erd.read_stream(PASID_A, va[2], bytes);
      u_hwr.write_stream(PASID_A, va[3], bytes);
      u_owr.write_stream(PASID_A, va[4], bytes);
      u_ewr.write_stream(PASID_A, va[5], bytes);
      u_rec.write_stream(PASID_A, va[6], bytes);
      u_rin1.read_stream(PASID_A, va[7], bytes);
      u_hrd1.read_stream(PASID_A, va[8], bytes);
      u_hwr1.write_stream(PASID_A, va[9], bytes);
      u_owr1.write_stream(PASID_A, va[10], bytes);
    join
    $display("pr_budget: fault to page request at most %0d cycles over %0d faults", fault_delay_max,
             fault_delays);
    $display("pr_budget: SUCCESS to translation request at most %0d cycles over %0d", resume_delay_max,
             resume_delays);
    check(fault_delays == 10 && resume_delays == 10, "a fault or a resume was not measured");
    check(fault_delay_max <= 16, "a page request came more than 16 cycles after its fault");
    check(resume_delay_max <= 16, "a translation request came more than 16 cycles after SUCCESS");
  endtask

  initial begin
    int unsigned errors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "align";
    $display("test %s: start", test_name);
    reset_all();
    cfg_pr_alloc = 4'd1;
    u_pr.alloc = 1;
    u_rin.name = "rin 0";
    u_hrd.name = "hrd 0";
    u_hwr.name = "hwr 0";
    u_owr.name = "owr 0";
    u_rin1.name = "rin 1";
    u_hrd1.name = "hrd 1";
    u_hwr1.name = "hwr 1";
    u_owr1.name = "owr 1";
    u_erd.name = "erd";
    u_ewr.name = "ewr";
    u_rec.name = "rec";
    reset_block();
    repeat (3) @(negedge clk);

    case (test_name)
      "align": test_align();
      "page2m": test_page2m();
      "long": test_long(65536, 2);
      "outstanding": test_outstanding();
      "fault": test_fault();
      "pressure": test_pressure();
      "inval_slow_write": test_inval_slow_write();
      "inval_random": test_inval_random(40000, 60, 200);
      "cx_stale": test_cx_stale();
      "cx_requalify": test_cx_requalify();
      "cx_merge": test_cx_merge();
      "cx_kill": test_cx_kill();
      "backpressure": test_backpressure(12);
      "reset": test_reset(3);
      "cancel": test_cancel();
      "cancel_command": test_cancel_command();
      "cancel_pulse": test_cancel_pulse();
      "bus_error": test_bus_error();
      "client_ids": test_client_ids();
      "pipes_interleave": test_pipes_interleave(10);
      "pipes_fair": test_pipes_fair();
      "perm_clients": test_perm_clients();
      "pr_success": test_pr_success();
      "pr_fail": test_pr_fail();
      "pr_alloc": test_pr_alloc();
      "pr_cancel": test_pr_cancel();
      "pr_stray": test_pr_stray();
      "pr_inval_cow": test_pr_inval_cow();
      "pr_older_answer": test_pr_older_answer();
      "pr_reset": test_pr_reset();
      "pr_budget": test_pr_budget();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Let the agents settle and sum up
    repeat (200) @(posedge clk);
    check(u_xlate.idle(), "the translation agent still has work");
    check(u_pr.idle(), "page requests still outstanding");
    check(stat_sent_seen == u_pr.requests_seen, $sformatf(
          "%0d page requests sent, %0d counted", u_pr.requests_seen, stat_sent_seen));
    check(stat_failed_seen == u_pr.failed_sent, $sformatf(
          "%0d responses INVALID or FAILURE, %0d counted", u_pr.failed_sent, stat_failed_seen));
    check(prlog_seen == u_pr.strays_sent, $sformatf(
          "%0d stray responses, %0d logged", u_pr.strays_sent, prlog_seen));
    errors = failures + check_errors + u_rin.mismatches + u_hrd.mismatches + u_hwr.mismatches +
        u_owr.mismatches + u_rin1.mismatches + u_hrd1.mismatches + u_hwr1.mismatches +
        u_owr1.mismatches + u_erd.mismatches + u_ewr.mismatches + u_rec.mismatches;
    $display(
        "test %s: %0d checks, %0d streams, %0d translation requests, %0d invalidations", test_name,
        checks,
        u_rin.streams + u_hrd.streams + u_hwr.streams + u_owr.streams + u_rin1.streams +
            u_hrd1.streams + u_hwr1.streams + u_owr1.streams + u_erd.streams + u_ewr.streams +
            u_rec.streams,
        u_xlate.requests_seen, u_xlate.invalidations_done);
    $display("test %s: %0d page requests, %0d answered, %0d stray responses", test_name,
             u_pr.requests_seen, u_pr.responses_sent, u_pr.strays_sent);
    $display("test %s: most reads %0d, most writes %0d, %0d errors", test_name, u_mem.max_reads,
             u_mem.max_writes, errors);
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $error("TEST FAILED: test %s with %0d errors, %0d checker failures", test_name, errors,
             lgz_check_pkg::failures);
    $finish;
  end

endmodule

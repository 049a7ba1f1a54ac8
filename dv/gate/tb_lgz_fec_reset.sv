// Outputs after reset from unknown state

module tb_lgz_fec_reset;
  `include "lgz_params.vh"

  localparam RESET_CYCLES = 8;
  localparam SETTLE_CYCLES = 16;
  localparam SYNC_CYCLES = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Idle inputs
  reg s_awvalid = 1'b0;
  reg [PORTAL_ID_W-1:0] s_awid = '0;
  reg [PORTAL_ADDR_W-1:0] s_awaddr = '0;
  reg [7:0] s_awlen = '0;
  reg [2:0] s_awsize = '0;
  reg [1:0] s_awburst = '0;
  reg [PORTAL_AWUSER_W-1:0] s_awuser = '0;
  reg s_wvalid = 1'b0;
  reg [BEAT_W-1:0] s_wdata = '0;
  reg [STRB_W-1:0] s_wstrb = '0;
  reg s_wlast = 1'b0;
  reg s_bready = 1'b1;
  reg s_arvalid = 1'b0;
  reg [PORTAL_ID_W-1:0] s_arid = '0;
  reg [PORTAL_ADDR_W-1:0] s_araddr = '0;
  reg [7:0] s_arlen = '0;
  reg [2:0] s_arsize = '0;
  reg [1:0] s_arburst = '0;
  reg s_rready = 1'b1;
  reg m_awready = 1'b1;
  reg m_wready = 1'b1;
  reg m_bvalid = 1'b0;
  reg [MEM_ID_W-1:0] m_bid = '0;
  reg [1:0] m_bresp = '0;
  reg m_arready = 1'b1;
  reg m_rvalid = 1'b0;
  reg [MEM_ID_W-1:0] m_rid = '0;
  reg [BEAT_W-1:0] m_rdata = '0;
  reg [1:0] m_rresp = '0;
  reg m_rlast = 1'b0;
  reg xreq_ready = 1'b1;
  reg xcpl_valid = 1'b0;
  reg [XTAG_W-1:0] xcpl_tag = '0;
  reg xcpl_ok = 1'b0;
  reg [VPN_W-1:0] xcpl_ppn = '0;
  reg xcpl_size2m = 1'b0;
  reg xcpl_read = 1'b0;
  reg xcpl_write = 1'b0;
  reg inv_req_valid = 1'b0;
  reg [ITAG_W-1:0] inv_req_tag = '0;
  reg [PASID_W-1:0] inv_req_pasid = '0;
  reg inv_req_all = 1'b0;
  reg [VPN_W-1:0] inv_req_vpn_first = '0;
  reg [VPN_W-1:0] inv_req_vpn_last = '0;
  reg inv_cpl_ready = 1'b1;
  reg preq_ready = 1'b1;
  reg prsp_valid = 1'b0;
  reg [PR_TAG_W-1:0] prsp_tag = '0;
  reg [PR_CODE_W-1:0] prsp_code = '0;
  reg irq_ready = 1'b1;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [APB_ADDR_W-1:0] paddr = '0;
  reg [31:0] pwdata = '0;
  reg [3:0] pstrb = '0;
  reg [2:0] pprot = '0;

  // Outputs
  wire s_awready;
  wire s_wready;
  wire s_bvalid;
  wire [PORTAL_ID_W-1:0] s_bid;
  wire [1:0] s_bresp;
  wire s_buser;
  wire s_arready;
  wire s_rvalid;
  wire [PORTAL_ID_W-1:0] s_rid;
  wire [BEAT_W-1:0] s_rdata;
  wire [1:0] s_rresp;
  wire s_rlast;
  wire m_awvalid;
  wire [MEM_ID_W-1:0] m_awid;
  wire [ADDR_W-1:0] m_awaddr;
  wire [7:0] m_awlen;
  wire [2:0] m_awsize;
  wire [1:0] m_awburst;
  wire [MEM_USER_W-1:0] m_awuser;
  wire m_wvalid;
  wire [BEAT_W-1:0] m_wdata;
  wire [STRB_W-1:0] m_wstrb;
  wire m_wlast;
  wire m_bready;
  wire m_arvalid;
  wire [MEM_ID_W-1:0] m_arid;
  wire [ADDR_W-1:0] m_araddr;
  wire [7:0] m_arlen;
  wire [2:0] m_arsize;
  wire [1:0] m_arburst;
  wire [MEM_USER_W-1:0] m_aruser;
  wire m_rready;
  wire xreq_valid;
  wire [XTAG_W-1:0] xreq_tag;
  wire [PASID_W-1:0] xreq_pasid;
  wire xreq_priv;
  wire [VPN_W-1:0] xreq_vpn;
  wire xcpl_ready;
  wire inv_req_ready;
  wire inv_cpl_valid;
  wire [ITAG_W-1:0] inv_cpl_tag;
  wire preq_valid;
  wire [PR_TAG_W-1:0] preq_tag;
  wire [PASID_W-1:0] preq_pasid;
  wire preq_priv;
  wire [VPN_W-1:0] preq_vpn;
  wire preq_write;
  wire prsp_ready;
  wire irq_valid;
  wire [VECTOR_W-1:0] irq_vector;
  wire [PASID_W-1:0] irq_pasid;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;

  lgz_fec dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awid(s_awid),
    .s_awaddr(s_awaddr),
    .s_awlen(s_awlen),
    .s_awsize(s_awsize),
    .s_awburst(s_awburst),
    .s_awuser(s_awuser),
    .s_wvalid(s_wvalid),
    .s_wready(s_wready),
    .s_wdata(s_wdata),
    .s_wstrb(s_wstrb),
    .s_wlast(s_wlast),
    .s_bvalid(s_bvalid),
    .s_bready(s_bready),
    .s_bid(s_bid),
    .s_bresp(s_bresp),
    .s_buser(s_buser),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_arid(s_arid),
    .s_araddr(s_araddr),
    .s_arlen(s_arlen),
    .s_arsize(s_arsize),
    .s_arburst(s_arburst),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rid(s_rid),
    .s_rdata(s_rdata),
    .s_rresp(s_rresp),
    .s_rlast(s_rlast),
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
    .irq_valid(irq_valid),
    .irq_ready(irq_ready),
    .irq_vector(irq_vector),
    .irq_pasid(irq_pasid),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr)
  );

  always #1250 clk = ~clk;

  // AXI encodings of the constant outputs
  localparam [2:0] AXI_SIZE_64 = 3'd6;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [1:0] AXI_SLVERR = 2'b10;

  integer failures = 0;

  // Check that one output is known
  task automatic check_known(input string name, input logic [BEAT_W-1:0] value);
    if ($isunknown(value)) begin
      $display("FAIL  %s has unknown bits after reset", name);
      failures = failures + 1;
    end else begin
      $display("ok    %s known", name);
    end
  endtask

  // Check that one output has the value that the specification gives
  task automatic check_value(input string name, input logic [BEAT_W-1:0] value,
                             input logic [BEAT_W-1:0] expected);
    if (value !== expected) begin
      $display("FAIL  %s is %0h, expected %0h", name, value, expected);
      failures = failures + 1;
    end else begin
      $display("ok    %s = %0h", name, value);
    end
  endtask

  // Ready and valid outputs that must be low in reset and in the synchronizer
  wire [17:0] handshake_out = {
    s_awready,
    s_wready,
    s_bvalid,
    s_arready,
    s_rvalid,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    xreq_valid,
    xcpl_ready,
    inv_req_ready,
    inv_cpl_valid,
    preq_valid,
    prsp_ready,
    irq_valid,
    pready
  };

  task automatic check_low(input string when);
    if (handshake_out !== 18'd0) begin
      $display("FAIL  ready and valid outputs are %b %s, expected all low", handshake_out, when);
      failures = failures + 1;
    end else begin
      $display("ok    ready and valid outputs low %s", when);
    end
  endtask

  task automatic check_all;
    check_known("s_awready", s_awready);
    check_known("s_wready", s_wready);
    check_known("s_bvalid", s_bvalid);
    check_known("s_arready", s_arready);
    check_known("s_rvalid", s_rvalid);
    check_known("m_awvalid", m_awvalid);
    check_known("m_wvalid", m_wvalid);
    check_known("m_arvalid", m_arvalid);
    check_known("xreq_valid", xreq_valid);
    check_known("xcpl_ready", xcpl_ready);
    check_known("inv_req_ready", inv_req_ready);
    check_known("inv_cpl_valid", inv_cpl_valid);
    check_known("preq_valid", preq_valid);
    check_known("prsp_ready", prsp_ready);
    check_known("irq_valid", irq_valid);
    check_known("pready", pready);
    check_known("pslverr", pslverr);
    check_value("m_rready", m_rready, 1'b1);
    check_value("m_bready", m_bready, 1'b1);
    check_value("s_rdata", s_rdata, {BEAT_W{1'b0}});
    check_value("s_rresp", s_rresp, AXI_SLVERR);
    check_value("m_awsize", m_awsize, AXI_SIZE_64);
    check_value("m_awburst", m_awburst, AXI_INCR);
    check_value("m_arsize", m_arsize, AXI_SIZE_64);
    check_value("m_arburst", m_arburst, AXI_INCR);
  endtask

  // List the payload outputs whose value before their first transfer is free
  task automatic note_payload(input string name, input logic [BEAT_W-1:0] value);
    if ($isunknown(value)) $display("note  %s has unknown bits (not checked)", name);
  endtask

  task automatic note_all;
    note_payload("s_bid", s_bid);
    note_payload("s_bresp", s_bresp);
    note_payload("s_buser", s_buser);
    note_payload("s_rid", s_rid);
    note_payload("s_rlast", s_rlast);
    note_payload("m_awid", m_awid);
    note_payload("m_awaddr", m_awaddr);
    note_payload("m_awlen", m_awlen);
    note_payload("m_awuser", m_awuser);
    note_payload("m_wdata", m_wdata);
    note_payload("m_wstrb", m_wstrb);
    note_payload("m_wlast", m_wlast);
    note_payload("m_arid", m_arid);
    note_payload("m_araddr", m_araddr);
    note_payload("m_arlen", m_arlen);
    note_payload("m_aruser", m_aruser);
    note_payload("xreq_tag", xreq_tag);
    note_payload("xreq_pasid", xreq_pasid);
    note_payload("xreq_priv", xreq_priv);
    note_payload("xreq_vpn", xreq_vpn);
    note_payload("inv_cpl_tag", inv_cpl_tag);
    note_payload("preq_tag", preq_tag);
    note_payload("preq_pasid", preq_pasid);
    note_payload("preq_priv", preq_priv);
    note_payload("preq_vpn", preq_vpn);
    note_payload("preq_write", preq_write);
    note_payload("irq_vector", irq_vector);
    note_payload("irq_pasid", irq_pasid);
    note_payload("prdata", prdata);
  endtask

  // Hold reset, release it and check through the synchronizer and after
  initial begin
    $display("reset: holding reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES - 1) @(posedge clk);
    @(negedge clk);
    check_low("in reset");
    @(posedge clk);
    #100 rst_n = 1'b1;
    $display("reset: released, checking the %0d synchronizer cycles", SYNC_CYCLES);
    repeat (SYNC_CYCLES) begin
      @(negedge clk);
      check_low("in the synchronizer cycles");
    end
    $display("reset: waiting %0d more cycles", SETTLE_CYCLES - SYNC_CYCLES);
    repeat (SETTLE_CYCLES - SYNC_CYCLES) @(negedge clk);
    check_all();
    note_all();
    if (failures == 0) $display("TEST PASSED");
    else $error("%0d checks failed after reset", failures);
    $finish;
  end

endmodule

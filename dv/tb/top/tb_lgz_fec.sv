// Top-level testbench

`ifndef LGZ_DEC_NUM
`define LGZ_DEC_NUM 2
`endif

module tb_lgz_fec;
  import lgz_bfm_pkg::*;

  `include "lgz_desc.vh"
  `include "lgz_rec.vh"

  // Reference model
  import "DPI-C" function void lgz_model_reset();
  import "DPI-C" function void lgz_model_mem_write8(
    int pasid,
    longint addr,
    int value
  );
  import "DPI-C" function int lgz_model_mem_read8(
    int pasid,
    longint addr
  );
  import "DPI-C" function void lgz_model_deny_page(
    int pasid,
    longint vpn
  );
  import "DPI-C" function void lgz_model_page_access(
    int pasid,
    longint vpn,
    int read,
    int write
  );
  import "DPI-C" function void lgz_model_page_response(
    int pasid,
    longint vpn,
    int code,
    int grant
  );
  import "DPI-C" function int lgz_model_page_state(
    int pasid,
    longint vpn
  );
  import "DPI-C" function void lgz_model_set_pr_enable(
    int wq,
    int enable
  );
  import "DPI-C" function void lgz_model_set_engine(int engine);
  import "DPI-C" function int lgz_model_pr_requests();
  import "DPI-C" function int lgz_model_pr_failed();
  import "DPI-C" function int lgz_model_pr_capacity(int dec_num);
  import "DPI-C" function int lgz_model_reg_refused(
    int dec_num,
    int addr,
    int value
  );
  import "DPI-C" function void lgz_model_set_desc_word(
    int index,
    int value
  );
  import "DPI-C" function int lgz_model_validate();
  import "DPI-C" function int lgz_model_run(
    int pasid,
    int wq
  );
  import "DPI-C" function int lgz_model_run_end(
    int pasid,
    int wq,
    int status_end,
    int stream_end
  );
  import "DPI-C" function void lgz_model_close_contexts(int pasid);
  import "DPI-C" function void lgz_model_release_rows();
  import "DPI-C" function int lgz_model_reg(
    input int dec_num,
    input int addr,
    output int reset,
    output int writable
  );
  import "DPI-C" function int lgz_model_cost();
  import "DPI-C" function int lgz_model_enc_cycles(
    int k,
    int f,
    int e,
    int ncb
  );
  import "DPI-C" function int lgz_model_rec_word(int index);
  import "DPI-C" function int lgz_model_out_bytes();
  import "DPI-C" function int lgz_model_lanes();
  import "DPI-C" function int lgz_model_half_iters();
  import "DPI-C" function int lgz_model_cycles();

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CAPS = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_VERSION = 12'h00C;
  localparam logic [11:0] REG_CMD = 12'h010;
  localparam logic [11:0] REG_CMD_STATUS = 12'h014;
  localparam logic [11:0] REG_SALT_PERIOD = 12'h018;
  localparam logic [11:0] REG_ERR_VECTOR = 12'h01C;
  localparam logic [11:0] REG_PTAB_ROW = 12'h020;
  localparam logic [11:0] REG_PTAB_PASID = 12'h024;
  localparam logic [11:0] REG_PTAB_CTRL = 12'h028;
  localparam logic [11:0] REG_PTAB_QUOTA = 12'h02C;
  localparam logic [11:0] REG_PTAB_CMD = 12'h030;
  localparam logic [11:0] REG_PR_ALLOC = 12'h034;
  localparam logic [11:0] REG_PR_POOL = 12'h038;
  localparam logic [11:0] REG_WQ_CFG = 12'h100;
  localparam logic [11:0] REG_WQ_LIMIT = 12'h104;
  localparam logic [11:0] REG_WQ_QUANTUM = 12'h108;
  localparam logic [11:0] REG_WQ_DEPTH = 12'h10C;
  localparam logic [11:0] REG_STAT_ACCEPTED = 12'h200;
  localparam logic [11:0] REG_STAT_RETRIED = 12'h204;
  localparam logic [11:0] REG_STAT_MALFORMED = 12'h208;
  localparam logic [11:0] REG_STAT_DROPPED = 12'h20C;
  localparam logic [11:0] REG_STAT_COMPLETED = 12'h210;
  localparam logic [11:0] REG_STAT_DESC_ERROR = 12'h214;
  localparam logic [11:0] REG_STAT_FAULT = 12'h218;
  localparam logic [11:0] REG_STAT_ABORTED = 12'h21C;
  localparam logic [11:0] REG_STAT_HALF_ITERS = 12'h220;
  localparam logic [11:0] REG_STAT_PR_SENT = 12'h224;
  localparam logic [11:0] REG_STAT_PR_FAILED = 12'h228;
  localparam logic [11:0] REG_STAT_DEC_JOBS = 12'h240;
  localparam logic [11:0] REG_STAT_DEC_BUSY = 12'h244;
  localparam logic [11:0] REG_STAT_DEC_STRIDE = 12'h008;
  localparam logic [11:0] REG_ERRLOG_COUNT = 12'h300;
  localparam logic [11:0] REG_ERRLOG_HEAD = 12'h304;
  localparam logic [11:0] REG_ERRLOG_PASID = 12'h308;
  localparam logic [11:0] REG_ERRLOG_POP = 12'h30C;

  localparam int CLOCK_MHZ = 400;
  localparam int DEC_NUM = `LGZ_DEC_NUM;

  // Clock, reset and watchdog
  logic clk = 0;
  logic rst_n;
  longint cycle = 0;
  longint max_cycles = 400000;
  int unsigned tb_errors = 0;
  string test_name;

  always #1 clk = ~clk;
  always @(posedge clk) cycle++;

  // Start in reset with a falling edge after every process has started, so that
  // the asynchronous resets see it. Tests change reset through set_reset(), so
  // that this process alone drives it.
  logic reset_level = 1'b0;

  initial begin
    rst_n = 1;
    #0 rst_n = 0;
    forever begin
      @(reset_level);
      rst_n = reset_level;
    end
  end

  function automatic void set_reset(logic level);
    reset_level = level;
  endfunction

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    wait (cycle >= max_cycles);
    report_pending();
    $fatal(1, "watchdog: %s still running after %0d cycles", test_name, cycle);
  end

  // Portal slave
  logic s_awvalid;
  logic s_awready;
  logic [7:0] s_awid;
  logic [15:0] s_awaddr;
  logic [7:0] s_awlen;
  logic [2:0] s_awsize;
  logic [1:0] s_awburst;
  logic [21:0] s_awuser;
  logic s_wvalid;
  logic s_wready;
  logic [511:0] s_wdata;
  logic [63:0] s_wstrb;
  logic s_wlast;
  logic s_bvalid;
  logic s_bready;
  logic [7:0] s_bid;
  logic [1:0] s_bresp;
  logic s_buser;
  logic s_arvalid;
  logic s_arready;
  logic [7:0] s_arid;
  logic [15:0] s_araddr;
  logic [7:0] s_arlen;
  logic [2:0] s_arsize;
  logic [1:0] s_arburst;
  logic s_rvalid;
  logic s_rready;
  logic [7:0] s_rid;
  logic [511:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rlast;

  // Memory master
  logic m_awvalid;
  logic m_awready;
  logic [3:0] m_awid;
  logic [63:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [20:0] m_awuser;
  logic m_wvalid;
  logic m_wready;
  logic [511:0] m_wdata;
  logic [63:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [3:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid;
  logic m_arready;
  logic [3:0] m_arid;
  logic [63:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic [20:0] m_aruser;
  logic m_rvalid;
  logic m_rready;
  logic [3:0] m_rid;
  logic [511:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;

  // Translation streams
  logic xreq_valid;
  logic xreq_ready;
  logic [2:0] xreq_tag;
  logic [19:0] xreq_pasid;
  logic xreq_priv;
  logic [51:0] xreq_vpn;
  logic xcpl_valid;
  logic xcpl_ready;
  logic [2:0] xcpl_tag;
  logic xcpl_ok;
  logic [51:0] xcpl_ppn;
  logic xcpl_size2m;
  logic xcpl_read;
  logic xcpl_write;
  logic inv_req_valid;
  logic inv_req_ready;
  logic [7:0] inv_req_tag;
  logic [19:0] inv_req_pasid;
  logic inv_req_all;
  logic [51:0] inv_req_vpn_first;
  logic [51:0] inv_req_vpn_last;
  logic inv_cpl_valid;
  logic inv_cpl_ready;
  logic [7:0] inv_cpl_tag;
  logic preq_valid;
  logic preq_ready;
  logic [3:0] preq_tag;
  logic [19:0] preq_pasid;
  logic preq_priv;
  logic [51:0] preq_vpn;
  logic preq_write;
  logic prsp_valid;
  logic prsp_ready;
  logic [3:0] prsp_tag;
  logic [1:0] prsp_code;

  // Interrupts and configuration
  logic irq_valid;
  logic irq_ready;
  logic [10:0] irq_vector;
  logic [19:0] irq_pasid;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

`ifdef LGZ_GATE
  lgz_fec dut (
`else
  lgz_fec #(
      .DEC_NUM(DEC_NUM)
  ) dut (
`endif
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

  lgz_portal_bfm portal (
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
      .s_rlast(s_rlast)
  );

  lgz_mem_bfm memory (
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

  lgz_xlate_agent #(
      .DEC_NUM(DEC_NUM)
  ) xlate (
      .clk(clk),
      .rst_n(rst_n),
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
      .prsp_code(prsp_code)
  );

  lgz_apb_bfm apb (
      .clk(clk),
      .rst_n(rst_n),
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

  lgz_irq_mon irq (
      .clk(clk),
      .rst_n(rst_n),
      .irq_valid(irq_valid),
      .irq_ready(irq_ready),
      .irq_vector(irq_vector),
      .irq_pasid(irq_pasid)
  );

  // Check handshakes on outputs
  lgz_hs_chk #(
      .WIDTH(11)
  ) chk_s_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_bvalid),
      .ready(s_bready),
      .data ({s_bid, s_bresp, s_buser})
  );
  lgz_hs_chk #(
      .WIDTH(8 + 512 + 2 + 1)
  ) chk_s_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_rvalid),
      .ready(s_rready),
      .data ({s_rid, s_rdata, s_rresp, s_rlast})
  );
  lgz_hs_chk #(
      .WIDTH(4 + 64 + 8 + 21)
  ) chk_m_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_awvalid),
      .ready(m_awready),
      .data ({m_awid, m_awaddr, m_awlen, m_awuser})
  );
  lgz_hs_chk #(
      .WIDTH(512 + 64 + 1)
  ) chk_m_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wvalid),
      .ready(m_wready),
      .data ({m_wdata, m_wstrb, m_wlast})
  );
  lgz_hs_chk #(
      .WIDTH(4 + 64 + 8 + 21)
  ) chk_m_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_arvalid),
      .ready(m_arready),
      .data ({m_arid, m_araddr, m_arlen, m_aruser})
  );
  lgz_hs_chk #(
      .WIDTH(3 + 20 + 1 + 52)
  ) chk_xreq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(xreq_valid),
      .ready(xreq_ready),
      .data ({xreq_tag, xreq_pasid, xreq_priv, xreq_vpn})
  );
  lgz_hs_chk #(
      .WIDTH(4 + 20 + 1 + 52 + 1)
  ) chk_preq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(preq_valid),
      .ready(preq_ready),
      .data ({preq_tag, preq_pasid, preq_priv, preq_vpn, preq_write})
  );
  lgz_hs_chk #(
      .WIDTH(8)
  ) chk_inv_cpl (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(inv_cpl_valid),
      .ready(inv_cpl_ready),
      .data (inv_cpl_tag)
  );
  lgz_hs_chk #(
      .WIDTH(31)
  ) chk_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(irq_valid),
      .ready(irq_ready),
      .data ({irq_vector, irq_pasid})
  );

  // Check outputs low in reset
  int unsigned cycles_out_of_reset;

  // Check from the second edge on: when the block starts from random register
  // values, its internal reset may only act at the first edge
  logic seen_edge = 1'b0;
  always @(posedge clk) seen_edge <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 1000) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  int unsigned ready_low_count = 0;

  always @(posedge clk) begin
    logic [17:0] outputs;
    outputs = {
      preq_valid,
      prsp_ready,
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
      irq_valid,
      pready
    };
    if (seen_edge && (!rst_n || cycles_out_of_reset < 2) && outputs !== '0) begin
      fail($sformatf(
           "reset: ready/valid outputs %b not low %0d cycles after reset",
           outputs,
           cycles_out_of_reset
           ));
    end

    // Check response readies
    if (rst_n && cycles_out_of_reset > 2 && (m_rready !== 1'b1 || m_bready !== 1'b1)) begin
      if (ready_low_count == 0) begin
        fail($sformatf("memory: m_rready %b m_bready %b outside reset", m_rready, m_bready));
      end
      ready_low_count++;
    end
  end

  // Log port traffic
  bit trace;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (s_bvalid && s_bready)
        $display("[%0d] trace portal B id %h resp %0d user %0d", cycle, s_bid, s_bresp, s_buser);
      if (m_arvalid && m_arready)
        $display(
            "[%0d] trace AR id %h addr %h len %0d pasid %h",
            cycle,
            m_arid,
            m_araddr,
            m_arlen,
            m_aruser[19:0]
        );
      if (m_awvalid && m_awready)
        $display(
            "[%0d] trace AW id %h addr %h len %0d pasid %h",
            cycle,
            m_awid,
            m_awaddr,
            m_awlen,
            m_awuser[19:0]
        );
      if (m_rvalid && m_rready && m_rlast)
        $display("[%0d] trace R last id %h resp %0d", cycle, m_rid, m_rresp);
      if (m_bvalid && m_bready) $display("[%0d] trace B id %h resp %0d", cycle, m_bid, m_bresp);
      if (xreq_valid && xreq_ready)
        $display("[%0d] trace xreq tag %0d pasid %h vpn %h", cycle, xreq_tag, xreq_pasid, xreq_vpn);
      if (xcpl_valid && xcpl_ready)
        $display(
            "[%0d] trace xcpl tag %0d ok %0d ppn %h 2m %0d",
            cycle,
            xcpl_tag,
            xcpl_ok,
            xcpl_ppn,
            xcpl_size2m
        );
      if (inv_req_valid && inv_req_ready)
        $display("[%0d] trace inv req tag %0d", cycle, inv_req_tag);
      if (inv_cpl_valid && inv_cpl_ready)
        $display("[%0d] trace inv cpl tag %0d", cycle, inv_cpl_tag);
      if (preq_valid && preq_ready)
        $display(
            "[%0d] trace preq tag %0d pasid %h vpn %h write %0d",
            cycle,
            preq_tag,
            preq_pasid,
            preq_vpn,
            preq_write
        );
      if (prsp_valid && prsp_ready)
        $display("[%0d] trace prsp tag %0d code %0d", cycle, prsp_tag, prsp_code);
      if (irq_valid && irq_ready)
        $display("[%0d] trace irq vector %0d pasid %h", cycle, irq_vector, irq_pasid);
    end
  end

  // Dispatch order of both engines, taken from the scheduler to job unit
  // interface of the microarchitecture, because records of different flows may
  // complete in any order while TB contexts and shared HARQ images follow dispatch
  // order. A netlist has no such wires, so its records are checked in record order.
`ifdef LGZ_GATE
  localparam bit FOLLOW_DISPATCH = 0;
  wire dec_dispatch = 1'b0;
  wire [511:0] dec_dispatch_desc = '0;
  wire [19:0] dec_dispatch_pasid = '0;
  wire enc_dispatch = 1'b0;
  wire [511:0] enc_dispatch_desc = '0;
  wire [19:0] enc_dispatch_pasid = '0;
`else
  localparam bit FOLLOW_DISPATCH = 1;
  wire dec_dispatch = dut.sfq_dec_disp_valid && dut.job_dec_disp_ready;
  wire [511:0] dec_dispatch_desc = dut.sfq_dec_disp_desc;
  wire [19:0] dec_dispatch_pasid = dut.sfq_dec_disp_pasid;
  wire enc_dispatch = dut.sfq_enc_disp_valid && dut.job_enc_disp_ready;
  wire [511:0] enc_dispatch_desc = dut.sfq_enc_disp_desc;
  wire [19:0] enc_dispatch_pasid = dut.sfq_enc_disp_pasid;
`endif

  // Let the bank checkers of every decoder pipeline pass a conflict
  function automatic void allow_bank_conflict(bit allow);
`ifndef LGZ_GATE
    dut.g_pipe[0].u_dec.u_qpp.u_chk.allow_conflict = allow;
`ifndef LGZ_DEC_ONE
    dut.g_pipe[1].u_dec.u_qpp.u_chk.allow_conflict = allow;
`endif
`endif
  endfunction

  // A self-test of the scoreboard announces the failures that it plants, which are
  // then counted here instead of failing the test
  int unsigned planted_expected = 0;
  int unsigned planted_caught = 0;

  function automatic void fail(string text);
    if (planted_expected != 0) begin
      planted_expected--;
      planted_caught++;
      $display("[%0d] caught the planted fault: %s", cycle, text);
      return;
    end
    tb_errors++;
    $error("%s", text);
  endfunction

  `include "tb_lgz_fec_sb.svh"
  `include "tb_lgz_fec_tests.svh"

  // Keep the trace's processes last, so that the random streams of the processes above stay
  // those of a build without it
  `include "tb_lgz_fec_trace.svh"

endmodule

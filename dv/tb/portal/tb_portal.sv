// Portal unit testbench

module tb_portal;
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"

  // Clock and reset
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // AXI slave port
  reg s_awvalid = 1'b0;
  wire s_awready;
  reg [7:0] s_awid = '0;
  reg [15:0] s_awaddr = '0;
  reg [7:0] s_awlen = '0;
  reg [2:0] s_awsize = '0;
  reg [1:0] s_awburst = 2'b01;
  reg [21:0] s_awuser = '0;
  reg s_wvalid = 1'b0;
  wire s_wready;
  reg [511:0] s_wdata = '0;
  reg [63:0] s_wstrb = '0;
  reg s_wlast = 1'b0;
  wire s_bvalid;
  reg s_bready = 1'b1;
  wire [7:0] s_bid;
  wire [1:0] s_bresp;
  wire s_buser;
  reg s_arvalid = 1'b0;
  wire s_arready;
  reg [7:0] s_arid = '0;
  reg [15:0] s_araddr = '0;
  reg [7:0] s_arlen = '0;
  reg [2:0] s_arsize = 3'd6;
  reg [1:0] s_arburst = 2'b01;
  wire s_rvalid;
  reg s_rready = 1'b1;
  wire [7:0] s_rid;
  wire [511:0] s_rdata;
  wire [1:0] s_rresp;
  wire s_rlast;

  // Configuration and table access
  reg [7:0] cfg_wq_enable = 8'hFF;
  reg [7:0] cfg_wq_engine = 8'h00;
  reg [79:0] cfg_wq_limit = '0;
  reg ptab_req = 1'b0;
  reg ptab_write = 1'b0;
  reg [7:0] ptab_row = '0;
  reg ptab_wvalid = 1'b0;
  reg [19:0] ptab_wpasid = '0;
  reg ptab_wenable = 1'b0;
  reg ptab_wpriv = 1'b0;
  reg [7:0] ptab_wopc = '0;
  reg [7:0] ptab_wwqmask = '0;
  reg [9:0] ptab_wquota = '0;
  wire ptab_ack;
  wire ptab_refused;
  wire ptab_rvalid;
  wire [19:0] ptab_rpasid;
  wire ptab_renable;
  wire ptab_rpriv;
  wire [7:0] ptab_ropc;
  wire [7:0] ptab_rwqmask;
  wire [9:0] ptab_rquota;
  wire [9:0] ptab_rcount;
  wire [79:0] wq_depth;

  // Job unit and scheduler side
  reg ret_reg = 1'b0;
  reg [7:0] ret_handle = '0;
  reg ret_on_decision = 1'b0;
  wire ret_valid = ret_on_decision ? dut.p1_valid : ret_reg;
  reg blk_valid = 1'b0;
  reg blk_is_wq = 1'b0;
  reg [7:0] blk_index = '0;
  wire enq_valid;
  wire [2:0] enq_wq;
  wire [7:0] enq_handle;
  wire [19:0] enq_pasid;
  wire enq_priv;
  wire [511:0] enq_desc;
  reg deq_dec_valid = 1'b0;
  reg [2:0] deq_dec_wq = '0;
  reg deq_enc_valid = 1'b0;
  reg [2:0] deq_enc_wq = '0;
  wire ev_accept;
  wire ev_retry;
  wire ev_malformed;
  wire ev_drop;
  wire plog_valid;
  wire [7:0] plog_code;
  wire [3:0] plog_reason;
  wire [2:0] plog_wq;
  wire [19:0] plog_pasid;

  lgz_portal dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .ret_valid    (ret_valid),
      .ret_handle   (ret_handle),
      .blk_valid    (blk_valid),
      .blk_is_wq    (blk_is_wq),
      .blk_index    (blk_index),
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

  // Reference model of the table, the counts and the checks

  typedef struct {
    bit valid;
    int pasid;
    bit enable;
    bit priv;
    bit [7:0] opc;
    bit [7:0] wqmask;
    int quota;
    int count;
  } row_t;

  row_t rows[256];
  int m_queued[8];
  int m_used;

  typedef struct {
    int id;
    int resp;
    bit accepted;
  } b_exp_t;

  typedef struct {
    int wq;
    int row;
    int pasid;
    bit priv;
    bit [511:0] desc;
  } enq_exp_t;

  typedef struct {
    int code;
    int reason;
    int wq;
    int pasid;
  } log_exp_t;

  b_exp_t b_expected[$];
  enq_exp_t enq_expected[$];
  log_exp_t log_expected[$];
  int ev_count[4];
  bit storm = 1'b0;
  int storm_b = 0;
  int storm_b_accepted = 0;
  int storm_b_slverr = 0;
  int storm_enq = 0;
  int storm_log = 0;
  int storm_row_out[256];
  int storm_wq_out[8];
  int cover_accept_retire = 0;
  int cover_retry_retire = 0;
  int cover_accept_deq = 0;

  always @(posedge clk) begin
    if (rst_n && dut.accept && ret_valid && ret_handle == dut.look_row) cover_accept_retire++;
    if (rst_n && dut.p1_valid && !dut.accept && ret_valid && ret_handle == dut.look_row)
      cover_retry_retire++;
    if (rst_n && dut.accept && deq_dec_valid && deq_dec_wq == dut.p1_wq) cover_accept_deq++;
  end
  int reason_seen[11];
  int ev_expected[4];
  int errors = 0;
  int cycle = 0;
  int b_seen = 0;
  int first_b_cycle = 0;
  int last_b_cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 200000)
      $fatal(1, "watchdog: %0d cycles, %0d B responses still expected", cycle, b_expected.size());
  end

  function automatic int set_of(int pasid);
    bit [19:0] p;
    p = pasid;
    return p[5:0] ^ p[11:6] ^ p[17:12] ^ p[19:18];
  endfunction

  function automatic int find_row(int pasid);
    for (int way = 0; way < 4; way++) begin
      int r;
      r = set_of(pasid) * 4 + way;
      if (rows[r].valid && rows[r].pasid == pasid) return r;
    end
    return -1;
  endfunction

  function automatic int limit_of(int wq);
    int limit;
    limit = cfg_wq_limit[wq*10+:10];
    return (limit == 0) ? 512 : limit;
  endfunction

  // Decide as the interface specification orders the checks
  function automatic int decide(int pasid, bit priv, int wq, int opcode, output int row);
    bit engine_ok;
    row = find_row(pasid);
    if (row < 0 || !rows[row].enable) return CHK_PASID;
    if (rows[row].priv && !priv) return CHK_PRIV;
    engine_ok = cfg_wq_engine[wq] ? (opcode == OP_ENCODE) : (opcode == OP_DECODE);
    if (opcode > 7 || !rows[row].opc[opcode] || !engine_ok) return CHK_OPCODE;
    if (!rows[row].wqmask[wq]) return CHK_WQ_MASK;
    if (!cfg_wq_enable[wq]) return CHK_WQ_DISABLED;
    if (m_queued[wq] >= limit_of(wq)) return CHK_WQ_FULL;
    if (m_used >= 512) return CHK_NO_SLOT;
    if (rows[row].count >= rows[row].quota) return CHK_QUOTA;
    if (blk_valid && (blk_is_wq ? (blk_index[2:0] == wq) : (blk_index == row))) return CHK_BLOCKED;
    return CHK_OK;
  endfunction

  // Bus drivers

  int next_id = 0;

  function automatic bit [511:0] make_desc(int opcode);
    bit [511:0] desc;
    for (int i = 0; i < 16; i++) desc[32*i+:32] = $urandom;
    desc[7:0] = opcode;
    return desc;
  endfunction

  task automatic drive_aw(input int id, input int addr, input int len, input int size,
                          input bit [21:0] user);
    bit ready;
    s_awvalid = 1'b1;
    s_awid = id;
    s_awaddr = addr;
    s_awlen = len;
    s_awsize = size;
    s_awuser = user;
    do begin
      ready = s_awready;
      @(negedge clk);
    end while (!ready);
    s_awvalid = 1'b0;
  endtask

  task automatic drive_w(input bit [511:0] data, input bit [63:0] strb, input int beats);
    bit ready;
    for (int beat = 0; beat < beats; beat++) begin
      s_wvalid = 1'b1;
      s_wdata  = data;
      s_wstrb  = strb;
      s_wlast  = (beat == beats - 1);
      do begin
        ready = s_wready;
        @(negedge clk);
      end while (!ready);
    end
    s_wvalid = 1'b0;
  endtask

  // Predict one write and push what the portal must return
  task automatic expect_write(input int id, input int addr, input int len, input int size,
                              input bit [21:0] user, input bit [511:0] data, input bit [63:0] strb);
    bit malformed, accepted;
    int reason, row, wq, pasid;
    pasid = user[19:0];
    wq = addr[14:12];
    malformed = (len != 0) || (size != 6) || (addr[5:0] != 0) || addr[15] || (strb != '1);
    reason = malformed ? CHK_MALFORMED : decide(pasid, user[20], wq, data[7:0], row);
    accepted = (reason == CHK_OK);
    reason_seen[reason]++;
    b_expected.push_back('{id: id, resp: malformed ? 2 : 0, accepted: accepted});
    if (accepted) begin
      enq_expected.push_back('{wq: wq, row: row, pasid: pasid, priv: user[20], desc: data});
      rows[row].count++;
      m_queued[wq]++;
      m_used++;
      ev_expected[0]++;
    end else begin
      if (!malformed) ev_expected[1]++;
      if (malformed) ev_expected[2]++;
      if (!user[21]) ev_expected[3]++;
      if (malformed || !user[21] || reason <= CHK_WQ_MASK)
        log_expected.push_back('{code: user[21] ? LOG_PORTAL_RETRY : LOG_PORTAL_DROP,
                               reason: reason, wq: wq, pasid: pasid});
    end
  endtask

  // Issue a write with AW and W in a chosen order
  task automatic write(input int addr, input bit [21:0] user, input bit [511:0] data,
                       input int len = 0, input int size = 6, input bit [63:0] strb = '1,
                       input int skew = 0);
    int id;
    id = next_id++ & 255;
    expect_write(id, addr, len, size, user, data, strb);
    fork
      begin
        if (skew > 0) repeat (skew) @(negedge clk);
        drive_aw(id, addr, len, size, user);
      end
      begin
        if (skew < 0) repeat (-skew) @(negedge clk);
        drive_w(data, strb, len + 1);
      end
    join
  endtask

  function automatic bit [21:0] user_of(int pasid, bit priv = 1'b0, bit defer = 1'b1);
    return {defer, priv, pasid[19:0]};
  endfunction

  // Wait until every expected response has come back
  task automatic settle();
    int start;
    start = cycle;
    while (b_expected.size() != 0 && cycle - start < 5000) @(negedge clk);
    repeat (3) @(negedge clk);
    if (b_expected.size() != 0) begin
      $error("%0d B responses missing", b_expected.size());
      errors++;
      b_expected.delete();
    end
  endtask

  // Table access through the register side
  task automatic table_write(input int row, input bit valid, input int pasid, input bit enable,
                             input bit priv, input bit [7:0] opc, input bit [7:0] wqmask,
                             input int quota, input bit expect_refused);
    ptab_req = 1'b1;
    ptab_write = 1'b1;
    ptab_row = row;
    ptab_wvalid = valid;
    ptab_wpasid = pasid;
    ptab_wenable = enable;
    ptab_wpriv = priv;
    ptab_wopc = opc;
    ptab_wwqmask = wqmask;
    ptab_wquota = quota;
    @(negedge clk);
    ptab_req = 1'b0;
    #1;
    if (!ptab_ack || ptab_refused != expect_refused) begin
      $error(
          "table write row %0d PASID %05h valid %0d: expected ack with refused %0d, seen ack %0d refused %0d",
          row, pasid, valid, expect_refused, ptab_ack, ptab_refused);
      errors++;
    end
    if (!expect_refused) begin
      rows[row].valid = valid;
      rows[row].pasid = pasid;
      rows[row].enable = enable;
      rows[row].priv = priv;
      rows[row].opc = opc;
      rows[row].wqmask = wqmask;
      rows[row].quota = quota;
    end
  endtask

  task automatic add_row(input int pasid, input int way, input int quota = 100,
                         input bit priv = 1'b0, input bit [7:0] opc = 8'h06,
                         input bit [7:0] wqmask = 8'hFF);
    table_write(set_of(pasid) * 4 + way, 1'b1, pasid, 1'b1, priv, opc, wqmask, quota, 1'b0);
  endtask

  // Read a row and compare it with the model
  task automatic check_row(input int row);
    ptab_req   = 1'b1;
    ptab_write = 1'b0;
    ptab_row   = row;
    @(negedge clk);
    ptab_req = 1'b0;
    #1;
    if (!ptab_ack || ptab_rvalid != rows[row].valid || ptab_rcount != rows[row].count ||
        (rows[row].valid && (ptab_rpasid != rows[row].pasid || ptab_renable != rows[row].enable ||
         ptab_rquota != rows[row].quota || ptab_ropc != rows[row].opc || ptab_rwqmask != rows[row].wqmask))) begin
      $error(
          "row %0d read: expected valid %0d PASID %05h count %0d quota %0d, seen ack %0d valid %0d PASID %05h count %0d quota %0d",
          row, rows[row].valid, rows[row].pasid, rows[row].count, rows[row].quota, ptab_ack,
          ptab_rvalid, ptab_rpasid, ptab_rcount, ptab_rquota);
      errors++;
    end
  endtask

  task automatic check_depths();
    for (int q = 0; q < 8; q++) begin
      if (wq_depth[q*10+:10] != m_queued[q]) begin
        $error("WQ %0d depth: expected %0d, seen %0d", q, m_queued[q], wq_depth[q*10+:10]);
        errors++;
      end
    end
  endtask

  // Take one descriptor out of the store, as the scheduler would
  task automatic dequeue(input int wq);
    deq_dec_valid = 1'b1;
    deq_dec_wq = wq;
    @(negedge clk);
    deq_dec_valid = 1'b0;
    m_queued[wq]--;
    m_used--;
  endtask

  task automatic retire(input int row);
    ret_reg = 1'b1;
    ret_handle = row;
    @(negedge clk);
    ret_reg = 1'b0;
    rows[row].count--;
  endtask

  // Monitors

  always @(posedge clk) begin
    if (rst_n && s_bvalid && s_bready) begin
      if (b_seen == 0) first_b_cycle = cycle;
      last_b_cycle = cycle;
      b_seen++;
      if (storm) begin
        storm_b++;
        storm_b_accepted += s_buser;
        if (s_bresp == 2'b10) storm_b_slverr++;
      end else if (b_expected.size() == 0) begin
        $error("B response id %0d with none expected", s_bid);
        errors++;
      end else begin
        b_exp_t e;
        e = b_expected.pop_front();
        if (s_bid != e.id[7:0] || s_bresp != e.resp[1:0] || s_buser != e.accepted) begin
          $error("B response: expected id %0d resp %0d buser %0d, seen id %0d resp %0d buser %0d",
                 e.id, e.resp, e.accepted, s_bid, s_bresp, s_buser);
          errors++;
        end
      end
    end
    if (rst_n && enq_valid) begin
      if (storm) begin
        storm_row_out[enq_handle]++;
        storm_wq_out[enq_wq]++;
        storm_enq++;
      end else if (enq_expected.size() == 0) begin
        $error("enqueue of PASID %05h with none expected", enq_pasid);
        errors++;
      end else begin
        enq_exp_t e;
        e = enq_expected.pop_front();
        if (enq_wq != e.wq || enq_handle != e.row || enq_pasid != e.pasid || enq_priv != e.priv || enq_desc !== e.desc) begin
          $error(
              "enqueue: expected WQ %0d row %0d PASID %05h priv %0d, seen WQ %0d row %0d PASID %05h priv %0d (descriptor equal %0d)",
              e.wq, e.row, e.pasid, e.priv, enq_wq, enq_handle, enq_pasid, enq_priv,
              enq_desc === e.desc);
          errors++;
        end
      end
    end
    if (rst_n && plog_valid) begin
      if (storm) begin
        storm_log++;
      end else if (log_expected.size() == 0) begin
        $error("log entry code %0d reason %0d with none expected", plog_code, plog_reason);
        errors++;
      end else begin
        log_exp_t e;
        e = log_expected.pop_front();
        if (plog_code != e.code || plog_reason != e.reason || plog_wq != e.wq || plog_pasid != e.pasid) begin
          $error(
              "log entry: expected code %0d reason %0d WQ %0d PASID %05h, seen code %0d reason %0d WQ %0d PASID %05h",
              e.code, e.reason, e.wq, e.pasid, plog_code, plog_reason, plog_wq, plog_pasid);
          errors++;
        end
      end
    end
    if (rst_n) begin
      ev_count[0] += ev_accept;
      ev_count[1] += ev_retry;
      ev_count[2] += ev_malformed;
      ev_count[3] += ev_drop;
    end
  end

  // Hold B back at random when asked
  int bready_percent = 100;

  always @(negedge clk) s_bready = ($urandom_range(1, 100) <= bready_percent);

  // Every ready and valid output stays low in reset
  always @(posedge clk) begin
    #1;
    if (!rst_n && (s_awready || s_wready || s_bvalid || s_arready || s_rvalid || enq_valid || ptab_ack)) begin
      $error("a ready or valid output is high in reset");
      errors++;
    end
  end

  task automatic check_events();
    string names[4] = '{"accept", "retry", "malformed", "drop"};
    for (int i = 0; i < 4; i++) begin
      if (ev_count[i] != ev_expected[i]) begin
        $error("event %s: expected %0d pulses, seen %0d", names[i], ev_expected[i], ev_count[i]);
        errors++;
      end
    end
    if (log_expected.size() != 0) begin
      $error("%0d log entries missing", log_expected.size());
      errors++;
    end
    if (enq_expected.size() != 0) begin
      $error("%0d enqueues missing", enq_expected.size());
      errors++;
    end
  endtask

  task automatic model_reset();
    for (int r = 0; r < 256; r++)
      rows[r] = '{
          valid: 0,
          pasid: 0,
          enable: 0,
          priv: 0,
          opc: 0,
          wqmask: 0,
          quota: 0,
          count: 0
      };
    for (int q = 0; q < 8; q++) m_queued[q] = 0;
    m_used = 0;
    b_expected.delete();
    enq_expected.delete();
    log_expected.delete();
  endtask

  // Tests

  localparam int P1 = 'h12345;
  localparam int P2 = 'h0ABCD;
  localparam int P3 = 'hFFFF7;

  task automatic test_malformed();
    add_row(P1, 0);
    $display("malformed: bursts, size, alignment, address, strobes");
    write('h0000, user_of(P1), make_desc(OP_DECODE), 1);
    write('h1000, user_of(P1), make_desc(OP_DECODE), 3);
    write('h2000, user_of(P1), make_desc(OP_DECODE), 0, 5);
    write('h3000, user_of(P1), make_desc(OP_DECODE), 0, 7);
    write('h0020, user_of(P1), make_desc(OP_DECODE));
    write('h0001, user_of(P1), make_desc(OP_DECODE));
    write('h8000, user_of(P1), make_desc(OP_DECODE));
    write('h0040, user_of(P1), make_desc(OP_DECODE), 0, 6, 64'hFFFF_FFFF_FFFF_FFFE);
    write('h0080, user_of(P1), make_desc(OP_DECODE), 0, 6, 64'h7FFF_FFFF_FFFF_FFFF);
    write('h0000, user_of(P1, 1'b0, 1'b0), make_desc(OP_DECODE), 2);
    write('h0000, user_of(P1, 1'b0, 1'b0), make_desc(OP_DECODE), 0, 6, 64'h0);
    $display("malformed: a good write after them");
    write('h0040, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4);
    check_depths();
  endtask

  task automatic test_permission();
    add_row(P1, 1, 100, 1'b1, 8'h02, 8'b0000_0101);
    add_row(P2, 3, 100, 1'b0, 8'h06, 8'hFF);
    table_write(set_of(P3) * 4 + 2, 1'b1, P3, 1'b0, 1'b0, 8'hFF, 8'hFF, 10, 1'b0);
    $display("permission: unknown PASID, disabled row, privilege, opcode, WQ mask");
    for (int defer = 1; defer >= 0; defer--) begin
      write('h0000, user_of('h55555, 1'b1, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P3, 1'b1, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P1, 1'b0, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P1, 1'b1, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P1, 1'b1, defer), make_desc(OP_ENCODE));
      write('h0000, user_of(P1, 1'b1, defer), make_desc(8'h09));
      write('h1000, user_of(P1, 1'b1, defer), make_desc(OP_DECODE));
      write('h2000, user_of(P1, 1'b1, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P2, 1'b0, defer), make_desc(OP_ENCODE));
      write('h0000, user_of(P2, 1'b0, defer), make_desc(OP_DECODE));
      write('h0000, user_of(P2, 1'b0, defer), make_desc(8'h00));
      write('h0000, user_of(P2, 1'b0, defer), make_desc(8'h03));
    end
    $display("permission: encoder queue takes encode only");
    cfg_wq_engine = 8'b0001_0000;
    write('h4000, user_of(P2), make_desc(OP_ENCODE));
    write('h4000, user_of(P2), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4 + 1);
    check_row(set_of(P2) * 4 + 3);
    check_depths();
  endtask

  task automatic test_queue();
    add_row(P1, 0, 1000);
    add_row(P2, 2, 1000);
    $display("queue: WQ disabled, WQ full at its limit, store full, deq frees");
    cfg_wq_enable = 8'b1111_1101;
    write('h1000, user_of(P1), make_desc(OP_DECODE));
    write('h1000, user_of(P1, 1'b0, 1'b0), make_desc(OP_DECODE));
    cfg_wq_limit[3*10+:10] = 3;
    for (int i = 0; i < 5; i++) write('h3000, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_depths();
    dequeue(3);
    write('h3000, user_of(P1), make_desc(OP_DECODE));
    write('h3000, user_of(P2), make_desc(OP_DECODE));
    settle();
    $display("queue: fill the store");
    while (m_used < 512)
      write('h4000 + ((m_used % 4) * 'h1000), user_of((m_used % 2) ? P1 : P2), make_desc(OP_DECODE
            ));
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    write('h0000, user_of(P2, 1'b0, 1'b0), make_desc(OP_DECODE));
    settle();
    check_depths();
    dequeue(5);
    dequeue(4);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_depths();
    check_row(set_of(P1) * 4);
    check_row(set_of(P2) * 4 + 2);
  endtask

  task automatic test_quota();
    add_row(P1, 0, 2);
    $display("quota: two outstanding, third retried, retirement frees one");
    for (int i = 0; i < 3; i++) write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    retire(set_of(P1) * 4);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4);
    $display("quota: lower the quota below the count");
    table_write(set_of(P1) * 4, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 1, 1'b0);
    retire(set_of(P1) * 4);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    retire(set_of(P1) * 4);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4);
  endtask

  task automatic test_block();
    add_row(P1, 0);
    add_row(P2, 1);
    $display("block: by row, by WQ, then release");
    blk_valid = 1'b1;
    blk_is_wq = 1'b0;
    blk_index = set_of(P1) * 4;
    @(negedge clk);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    write('h0000, user_of(P2), make_desc(OP_DECODE));
    write('h0000, user_of(P1, 1'b0, 1'b0), make_desc(OP_DECODE));
    settle();
    blk_is_wq = 1'b1;
    blk_index = 8'd6;
    @(negedge clk);
    write('h6000, user_of(P1), make_desc(OP_DECODE));
    write('h6000, user_of(P2), make_desc(OP_DECODE));
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    blk_valid = 1'b0;
    @(negedge clk);
    write('h6000, user_of(P1), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4);
    check_depths();
  endtask

  // Retirement in the decision cycle of an accept or a retry on one row
  task automatic test_same_cycle();
    int row;
    add_row(P1, 0, 2);
    row = set_of(P1) * 4;
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    $display("same cycle: accept and retirement at count 1 of quota 2");
    ret_handle = row;
    ret_on_decision = 1'b1;
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    ret_on_decision = 1'b0;
    rows[row].count--;
    check_row(row);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    $display("same cycle: retirement at count 2 of quota 2 does not let the write in");
    ret_on_decision = 1'b1;
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    ret_on_decision = 1'b0;
    rows[row].count--;
    check_row(row);
    $display("same cycle: retirement on another row");
    add_row(P2, 1, 2);
    write('h0000, user_of(P2), make_desc(OP_DECODE));
    settle();
    ret_on_decision = 1'b1;
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    ret_on_decision = 1'b0;
    rows[row].count--;
    check_row(row);
    check_row(row + 1);
  endtask

  // Move to the falling edge inside the decision cycle of the next write
  task automatic wait_decision();
    @(negedge clk iff dut.issue);
    @(negedge clk);
    if (!dut.p1_valid) begin
      $error("no decision in the cycle after the write left the queues");
      errors++;
    end
  endtask

  task automatic test_table();
    int row;
    row = set_of(P1) * 4 + 2;
    $display("table: refusal rules");
    table_write((set_of(P1) ^ 1) * 4, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b1);
    table_write(row, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b0);
    table_write(row + 1, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b1);
    table_write(row + 1, 1'b0, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b0);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
    table_write(row, 1'b0, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b1);
    table_write(row, 1'b1, P1 ^ 'h40040, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b1);
    table_write(row, 1'b1, P1, 1'b0, 1'b1, 8'h02, 8'h0F, 7, 1'b0);
    check_row(row);
    retire(row);
    table_write(row, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b0);
    check_row(row);

    $display("table: a write that disables the row in the decision cycle");
    fork
      write('h0000, user_of(P1), make_desc(OP_DECODE));
    join_none
    wait_decision();
    ptab_req = 1'b1;
    ptab_write = 1'b1;
    ptab_row = row;
    ptab_wvalid = 1'b1;
    ptab_wpasid = P1;
    ptab_wenable = 1'b0;
    ptab_wpriv = 1'b0;
    ptab_wopc = 8'h06;
    ptab_wwqmask = 8'hFF;
    ptab_wquota = 5;
    @(negedge clk);
    ptab_req = 1'b0;
    wait fork;
    settle();
    rows[row].enable = 0;
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();

    $display("table: a PASID change in the decision cycle of an accept is refused");
    rows[row].count--;
    retire_quiet(row);
    table_write(row, 1'b1, P1, 1'b1, 1'b0, 8'h06, 8'hFF, 5, 1'b0);
    check_row(row);
    fork
      write('h0000, user_of(P1), make_desc(OP_DECODE));
    join_none
    wait_decision();
    ptab_req = 1'b1;
    ptab_write = 1'b1;
    ptab_row = row;
    ptab_wvalid = 1'b1;
    ptab_wpasid = P1 ^ 'h40040;
    ptab_wenable = 1'b1;
    @(negedge clk);
    ptab_req = 1'b0;
    #1;
    if (!ptab_ack || !ptab_refused) begin
      $error("PASID change in the cycle of an accept: expected refused, seen ack %0d refused %0d",
             ptab_ack, ptab_refused);
      errors++;
    end
    wait fork;
    settle();
    check_row(row);
  endtask

  task automatic retire_quiet(input int row);
    ret_reg = 1'b1;
    ret_handle = row;
    @(negedge clk);
    ret_reg = 1'b0;
  endtask

  // Issue writes one per cycle, AW and W together
  task automatic burst(input int n, input int pasid_list[$], input int wq_list[$]);
    for (int i = 0; i < n; i++) begin
      bit [21:0] user;
      bit aw_done, w_done, aw_hs, w_hs;
      int id, addr;
      id = next_id++ & 255;
      addr = wq_list[i%wq_list.size()] << 12;
      user = user_of(pasid_list[i%pasid_list.size()]);
      s_awvalid = 1'b1;
      s_awid = id;
      s_awaddr = addr;
      s_awlen = 0;
      s_awsize = 6;
      s_awuser = user;
      s_wvalid = 1'b1;
      s_wdata = make_desc(OP_DECODE);
      s_wstrb = '1;
      s_wlast = 1'b1;
      expect_write(id, addr, 0, 6, user, s_wdata, '1);
      aw_done = 1'b0;
      w_done  = 1'b0;
      while (!(aw_done && w_done)) begin
        aw_hs = s_awvalid && s_awready;
        w_hs  = s_wvalid && s_wready;
        @(negedge clk);
        if (aw_hs) begin
          aw_done   = 1'b1;
          s_awvalid = 1'b0;
        end
        if (w_hs) begin
          w_done   = 1'b1;
          s_wvalid = 1'b0;
        end
      end
    end
  endtask

  task automatic test_back_to_back();
    int pasids[$];
    int start, n;
    for (int i = 0; i < 8; i++) begin
      pasids.push_back('h100 * i + 'h31 + i);
      add_row(pasids[i], i % 4, 1000);
    end
    $display("back to back: 64 writes of 8 PASIDs, one per cycle");
    n = 64;
    start = cycle;
    b_seen = 0;
    burst(n, pasids, '{0, 1, 2});
    while (b_seen < n && cycle - start < 1000) @(negedge clk);
    $display("back to back: B responses from cycle %0d to %0d after the first write",
             first_b_cycle - start, last_b_cycle - start);
    if (last_b_cycle - first_b_cycle > n) begin
      $error("back to back: %0d writes took %0d cycles of responses", n,
             last_b_cycle - first_b_cycle);
      errors++;
    end
    settle();

    $display("back to back: one PASID at quota 3, then a work queue at limit 4");
    add_row('h7777, 1, 3);
    burst(6, '{'h7777}, '{3});
    settle();
    cfg_wq_limit[6*10+:10] = 4;
    burst(7, pasids, '{6});
    settle();
    check_row(set_of('h7777) * 4 + 1);

    $display("back to back: W ahead of AW and AW ahead of W");
    for (int i = 0; i < 6; i++)
      write('h0000, user_of(pasids[i]), make_desc(OP_DECODE), 0, 6, '1, (i % 2) ? 3 : -3);
    settle();
    check_depths();
  endtask

  // Reads return SLVERR, ARLEN + 1 beats each
  task automatic test_read();
    int lens[4] = '{0, 1, 7, 255};
    $display("read: ARLEN 0, 1, 7 and 255");
    foreach (lens[i]) begin
      int beats;
      bit ready, handshake, last;
      bit [7:0] id;
      bit [1:0] resp;
      bit zero;
      s_arvalid = 1'b1;
      s_arid = 8'h40 + i;
      s_arlen = lens[i];
      do begin
        ready = s_arready;
        @(negedge clk);
      end while (!ready);
      s_arvalid = 1'b0;
      beats = 0;
      forever begin
        s_rready = $urandom_range(0, 1);
        handshake = s_rvalid && s_rready;
        id = s_rid;
        resp = s_rresp;
        zero = (s_rdata == '0);
        last = s_rlast;
        @(negedge clk);
        if (handshake) begin
          beats++;
          if (id != 8'h40 + i || resp != 2'b10 || !zero) begin
            $error("read %0d beat %0d: expected id %0h SLVERR and zero data, seen id %0h resp %0d",
                   i, beats, 8'h40 + i, id, resp);
            errors++;
          end
          if (last != (beats == lens[i] + 1)) begin
            $error("read %0d: RLAST %0d on beat %0d of %0d", i, last, beats, lens[i] + 1);
            errors++;
          end
          if (last) break;
        end
      end
    end
    $display("read: a write between reads is still answered");
    add_row(P1, 0);
    write('h0000, user_of(P1), make_desc(OP_DECODE));
    settle();
  endtask

  // Reset with writes in flight, then a write in the first cycle after it
  task automatic test_reset();
    add_row(P1, 0, 1000);
    add_row(P2, 1, 1000);
    $display("reset: traffic, then reset in mid-traffic");
    fork
      begin
        for (int i = 0; i < 40; i++)
        write('h0000 + ((i % 2) << 12), user_of((i % 2) ? P1 : P2), make_desc(OP_DECODE));
      end
      begin
        repeat (25) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    repeat (4) @(negedge clk);
    model_reset();
    for (int i = 0; i < 4; i++) ev_expected[i] = 0;
    @(negedge clk);
    ev_count = '{0, 0, 0, 0};
    rst_n = 1'b1;
    #1;
    $display("reset: write and table write in the first cycle after reset");
    if (!s_awready || !s_wready) begin
      $error("portal not ready in the first cycle after reset: AWREADY %0d WREADY %0d", s_awready,
             s_wready);
      errors++;
    end
    fork
      write('h0000, user_of(P1), make_desc(OP_DECODE));
      table_write(set_of(P2) * 4, 1'b1, P2, 1'b1, 1'b0, 8'h06, 8'hFF, 4, 1'b0);
    join
    settle();
    write('h0000, user_of(P2), make_desc(OP_DECODE));
    settle();
    check_row(set_of(P1) * 4);
    check_row(set_of(P2) * 4);
    check_depths();
  endtask

  // Random operations against the model, one at a time
  task automatic test_random();
    int pasids[6];
    int ops;
    ops = 3000;
    for (int i = 0; i < 6; i++) pasids[i] = $urandom_range(0, 'hFFFFF);
    bready_percent = 60;
    $display("random: %0d operations on 6 PASIDs, random table, limits and blocks", ops);
    for (int op = 0; op < ops; op++) begin
      int kind, p, row, way, limit_wq;
      kind = $urandom_range(0, 99);
      p = pasids[$urandom_range(0, 5)];
      if (kind < 55) begin
        bit [7:0] opcode;
        int len, size, addr;
        bit [63:0] strb;
        opcode = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 9) : OP_DECODE;
        len = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 3) : 0;
        size = ($urandom_range(0, 19) == 0) ? $urandom_range(0, 7) : 6;
        addr = ($urandom_range(0, 7) << 12) |
            (($urandom_range(0, 29) == 0) ? $urandom_range(0, 63) : 0);
        if ($urandom_range(0, 39) == 0) addr = addr | 'h8000;
        strb = ($urandom_range(0, 19) == 0) ? {$urandom, $urandom} : '1;
        write(addr, user_of(p, $urandom_range(0, 1), $urandom_range(0, 3) != 0), make_desc(opcode),
              len, size, strb, $urandom_range(0, 4) - 2);
      end else if (kind < 70) begin
        bit new_valid, refuse;
        way = $urandom_range(0, 3);
        row = set_of(p) * 4 + way;
        if (find_row(p) >= 0) row = find_row(p);
        new_valid = $urandom_range(0, 5) != 0;
        refuse = (rows[row].count != 0) && (rows[row].valid != new_valid || rows[row].pasid != p);
        table_write(row, new_valid, p, $urandom_range(0, 7) != 0, $urandom_range(0, 3) == 0,
                    ($urandom_range(0, 3) == 0) ? $urandom : 8'h02, ($urandom_range(0, 3
                    ) == 0) ? $urandom : 8'hFF, $urandom_range(0, 12), refuse);
      end else if (kind < 82) begin
        int candidates[$];
        for (int r = 0; r < 256; r++) if (rows[r].count > 0) candidates.push_back(r);
        if (candidates.size() > 0) retire(candidates[$urandom_range(0, candidates.size()-1)]);
      end else if (kind < 94) begin
        int wq;
        wq = $urandom_range(0, 7);
        if (m_queued[wq] > 0) dequeue(wq);
      end else if (kind < 97) begin
        limit_wq = $urandom_range(0, 7);
        cfg_wq_limit[limit_wq*10+:10] = $urandom_range(0, 6);
        cfg_wq_enable[$urandom_range(0, 7)] = $urandom_range(0, 4) != 0;
      end else begin
        blk_valid = $urandom_range(0, 1);
        blk_is_wq = $urandom_range(0, 1);
        blk_index = blk_is_wq ? $urandom_range(0, 7) : set_of(p) * 4 + $urandom_range(0, 3);
      end
      settle();
      if (op % 500 == 0) $display("[%0d] random: %0d operations", cycle, op);
    end
    for (int reason = 0; reason <= 10; reason++) begin
      $display("random: outcome %0d seen %0d times", reason, reason_seen[reason]);
      // A full store needs 512 queued jobs, which the queue test builds
      if (reason_seen[reason] == 0 && reason != CHK_NO_SLOT) begin
        $error("random: outcome %0d never reached", reason);
        errors++;
      end
    end
    for (int r = 0; r < 256; r++) if (rows[r].valid || rows[r].count != 0) check_row(r);
    check_depths();
  endtask

  // Writes, retirements, dequeues and table changes all at once, checked
  // through the counts and the bound assertions
  task automatic test_storm();
    int pasids[$];
    int writes, retired, dequeued, reads;
    int row_left[256];
    int wq_left [  8];
    bit done;
    for (int i = 0; i < 8; i++) begin
      pasids.push_back('h2000 + 'h80 * i + i);
      add_row(pasids[i], i % 4, 12);
    end
    cfg_wq_limit = {8{10'd9}};
    bready_percent = 40;
    storm = 1'b1;
    writes = 0;
    retired = 0;
    dequeued = 0;
    reads = 0;
    done = 1'b0;
    $display("storm: 4000 writes with retirements, dequeues and quota changes in the same cycles");
    fork
      begin
        for (int i = 0; i < 4000; i++) begin
          int wq;
          wq = $urandom_range(0, 3);
          if ($urandom_range(0, 19) == 0)
            write((wq << 12) | 'h20, user_of(pasids[$urandom_range(0, 7)]), make_desc(OP_DECODE));
          else burst(1, '{pasids[$urandom_range(0, 7)]}, '{wq});
          writes++;
          if (i % 1000 == 0) $display("[%0d] storm: %0d writes", cycle, i);
        end
        done = 1'b1;
      end
      begin
        while (!done) begin
          int r;
          r = $urandom_range(0, 255);
          for (int step = 0; step < 256; step++) begin
            if (storm_row_out[(r+step)%256] - row_left[(r+step)%256] > 0) begin
              r = (r + step) % 256;
              break;
            end
          end
          if ($urandom_range(0, 2) == 0 && storm_row_out[r] - row_left[r] > 0) begin
            ret_reg = 1'b1;
            ret_handle = r;
            row_left[r]++;
            retired++;
          end else ret_reg = 1'b0;
          @(negedge clk);
        end
        ret_reg = 1'b0;
      end
      begin
        while (!done) begin
          int wq;
          wq = $urandom_range(0, 3);
          if ($urandom_range(0, 2) == 0 && storm_wq_out[wq] - wq_left[wq] > 0) begin
            deq_dec_valid = 1'b1;
            deq_dec_wq = wq;
            wq_left[wq]++;
            dequeued++;
          end else deq_dec_valid = 1'b0;
          @(negedge clk);
        end
        deq_dec_valid = 1'b0;
      end
      begin
        while (!done) begin
          bit ready, handshake, last;
          int beats, len;
          len = $urandom_range(0, 5);
          s_arvalid = 1'b1;
          s_arid = reads;
          s_arlen = len;
          do begin
            ready = s_arready;
            @(negedge clk);
          end while (!ready);
          s_arvalid = 1'b0;
          beats = 0;
          do begin
            s_rready = $urandom_range(0, 1);
            handshake = s_rvalid && s_rready;
            last = s_rlast;
            if (handshake && (s_rid != reads[7:0] || s_rresp != 2'b10)) begin
              $error("storm: read %0d answered with id %0d resp %0d", reads, s_rid, s_rresp);
              errors++;
            end
            @(negedge clk);
            if (handshake) beats++;
          end while (!(handshake && last));
          if (beats != len + 1) begin
            $error("storm: read %0d with ARLEN %0d got %0d beats", reads, len, beats);
            errors++;
          end
          reads++;
        end
      end
      begin
        while (!done) begin
          repeat ($urandom_range(20, 200)) @(negedge clk);
          if (!done) begin
            int p;
            p = $urandom_range(0, 7);
            table_write(set_of(pasids[p]) * 4 + p % 4, 1'b1, pasids[p], $urandom_range(0, 5) != 0,
                        1'b0, 8'h06, 8'hFF, $urandom_range(4, 16), 1'b0);
          end
        end
      end
    join
    repeat (20) @(negedge clk);
    storm = 1'b0;
    $display(
        "storm: %0d writes, %0d accepted, %0d malformed, %0d retirements, %0d dequeues, %0d reads",
        storm_b, storm_b_accepted, storm_b_slverr, retired, dequeued, reads);
    if (storm_b != writes || storm_enq != storm_b_accepted || storm_b_accepted < 500) begin
      $error("storm: %0d writes, %0d B responses, %0d accepted, %0d enqueues", writes, storm_b,
             storm_b_accepted, storm_enq);
      errors++;
    end
    for (int i = 0; i < 8; i++) begin
      int r;
      r = set_of(pasids[i]) * 4 + i % 4;
      rows[r].count = storm_row_out[r] - row_left[r];
      check_row(r);
    end
    for (int q = 0; q < 8; q++) m_queued[q] = storm_wq_out[q] - wq_left[q];
    check_depths();
    $display(
        "storm: same-cycle retirement with %0d accepts and %0d retries of its row, %0d accepts with a dequeue",
        cover_accept_retire, cover_retry_retire, cover_accept_deq);
    if (cover_accept_retire == 0 || cover_retry_retire == 0 || cover_accept_deq == 0) begin
      $error("storm: a same-cycle case was not reached");
      errors++;
    end
    if (ev_count[0] != storm_b_accepted || ev_count[2] != storm_b_slverr ||
        ev_count[0] + ev_count[1] + ev_count[2] != storm_b) begin
      $error("storm: events accept %0d retry %0d malformed %0d against %0d writes, %0d accepted",
             ev_count[0], ev_count[1], ev_count[2], storm_b, storm_b_accepted);
      errors++;
    end
    for (int i = 0; i < 4; i++) ev_expected[i] = ev_count[i];
    b_expected.delete();
    enq_expected.delete();
    log_expected.delete();
  endtask

  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "malformed";
    $display("tb_portal: test %s", test_name);
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    case (test_name)
      "malformed": test_malformed();
      "permission": test_permission();
      "queue": test_queue();
      "quota": test_quota();
      "block": test_block();
      "same_cycle": test_same_cycle();
      "table": test_table();
      "back_to_back": test_back_to_back();
      "read": test_read();
      "reset": test_reset();
      "random": test_random();
      "storm": test_storm();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    settle();
    check_events();
    if (errors == 0 && lgz_check_pkg::failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checker failures", errors, lgz_check_pkg::failures);
    $finish;
  end

endmodule

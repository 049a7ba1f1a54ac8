// DMA write issue, data order and response routing

module lgz_dma_write_issue (
    clk,
    rst_n,
    live,
    aw_req,
    aw_addr,
    aw_len,
    aw_pasid,
    aw_priv,
    aw_grant,
    write_id,
    w_valid,
    w_data,
    w_strb,
    w_pop,
    b_mine,
    track_entry,
    ret_valid,
    ret_entry,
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
    m_bid
);
  parameter WRITES = 6;

  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire [WRITES-1:0] aw_req;
  input wire [WRITES*ADDR_W-1:0] aw_addr;
  input wire [WRITES*AXI_LEN_W-1:0] aw_len;
  input wire [WRITES*PASID_W-1:0] aw_pasid;
  input wire [WRITES-1:0] aw_priv;
  output wire [WRITES-1:0] aw_grant;
  input wire [WRITES*MEM_ID_W-1:0] write_id;
  input wire [WRITES-1:0] w_valid;
  input wire [WRITES*BEAT_W-1:0] w_data;
  input wire [WRITES*STRB_W-1:0] w_strb;
  output wire [WRITES-1:0] w_pop;
  output wire [WRITES-1:0] b_mine;
  input wire [WRITES*ATC_ENTRY_W-1:0] track_entry;
  output wire ret_valid;
  output reg [ATC_ENTRY_W-1:0] ret_entry;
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

  localparam [DMA_OUT_W-1:0] WRITES_MAX = DMA_WRITES_MAX[DMA_OUT_W-1:0];
  localparam WQ_ENTRY_W = WRITES + BEATS_W;

  reg [MEM_ID_W-1:0] aw_sel_id;
  reg [ADDR_W-1:0] aw_sel_addr;
  reg [AXI_LEN_W-1:0] aw_sel_len;
  reg [MEM_USER_W-1:0] aw_sel_user;
  wire aw_open;
  wire b_take;
  reg [DMA_OUT_W-1:0] writes_out;

  // Write data order
  wire wq_in_ready;
  wire wq_valid;
  wire [WQ_ENTRY_W-1:0] wq_data;
  wire [WRITES-1:0] wq_port;
  wire [BEATS_W-1:0] wq_last;
  wire w_take;
  wire w_next_valid;
  wire w_next_last;
  reg [BEAT_W-1:0] w_next_data;
  reg [STRB_W-1:0] w_next_strb;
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

  integer i;
  genvar w;

  // Issue writes whose data is buffered
  assign aw_open   = live && (!m_awvalid || m_awready) && (writes_out < WRITES_MAX) && wq_in_ready;
  assign m_awsize  = AXI_SIZE_64;
  assign m_awburst = AXI_BURST_INCR;

  lgz_rr_arb #(
      .N(WRITES)
  ) u_aw_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (aw_req & {WRITES{aw_open}}),
      .grant (aw_grant),
      .accept(aw_open)
  );

  always @(*) begin
    aw_sel_id   = {MEM_ID_W{1'b0}};
    aw_sel_addr = {ADDR_W{1'b0}};
    aw_sel_len  = {AXI_LEN_W{1'b0}};
    aw_sel_user = {MEM_USER_W{1'b0}};
    for (i = 0; i < WRITES; i = i + 1) begin
      aw_sel_id = aw_sel_id | (write_id[i*MEM_ID_W+:MEM_ID_W] & {MEM_ID_W{aw_grant[i]}});
      aw_sel_addr = aw_sel_addr | (aw_addr[i*ADDR_W+:ADDR_W] & {ADDR_W{aw_grant[i]}});
      aw_sel_len = aw_sel_len | (aw_len[i*AXI_LEN_W+:AXI_LEN_W] & {AXI_LEN_W{aw_grant[i]}});
      aw_sel_user = aw_sel_user |
          ({aw_priv[i], aw_pasid[i*PASID_W+:PASID_W]} & {MEM_USER_W{aw_grant[i]}});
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
      m_awid <= aw_sel_id;
      m_awaddr <= aw_sel_addr;
      m_awlen <= aw_sel_len;
      m_awuser <= aw_sel_user;
    end else if (m_awready) begin
      m_awvalid <= 1'b0;
    end
  end

  // Keep write data in address order
  // The queue holds the granted port one-hot, so the W path needs no decoder.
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
      .in_data  ({aw_grant, aw_sel_len[BEATS_W-1:0]}),
      .out_valid(wq_valid),
      .out_ready(w_take && w_next_last),
      .out_data (wq_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wq_port = wq_data[WQ_ENTRY_W-1:BEATS_W];
  assign wq_last = wq_data[BEATS_W-1:0];
  assign w_next_valid = wq_valid && (|(w_valid & wq_port));
  assign w_next_last = (w_beat == wq_last);
  assign w_take = w_next_valid && !dma_wskid_valid_s1;

  always @(*) begin
    w_next_data = {BEAT_W{1'b0}};
    w_next_strb = {STRB_W{1'b0}};
    for (i = 0; i < WRITES; i = i + 1) begin
      w_next_data = w_next_data | (w_data[i*BEAT_W+:BEAT_W] & {BEAT_W{wq_port[i]}});
      w_next_strb = w_next_strb | (w_strb[i*STRB_W+:STRB_W] & {STRB_W{wq_port[i]}});
    end
  end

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
      dma_wout_data_s1 <= w_next_data;
      dma_wout_strb_s1 <= w_next_strb;
      dma_wout_last_s1 <= w_next_last;
    end
  end

  always @(posedge clk) begin
    if (!dma_wout_free && w_take) begin
      dma_wskid_data_s1 <= w_next_data;
      dma_wskid_strb_s1 <= w_next_strb;
      dma_wskid_last_s1 <= w_next_last;
    end
  end

  assign m_wvalid = dma_wout_valid_s1;
  assign m_wdata  = dma_wout_data_s1;
  assign m_wstrb  = dma_wout_strb_s1;
  assign m_wlast  = dma_wout_last_s1;
  assign w_pop    = wq_port & {WRITES{w_take}};

  // Route write responses by ID
  assign m_bready = live;
  assign b_take = m_bvalid && m_bready;
  assign ret_valid = |b_mine;

  generate
    for (w = 0; w < WRITES; w = w + 1) begin : g_b_route
      assign b_mine[w] = b_take && (m_bid == write_id[w*MEM_ID_W+:MEM_ID_W]);
    end
  endgenerate

  always @(*) begin
    ret_entry = {ATC_ENTRY_W{1'b0}};
    for (i = 0; i < WRITES; i = i + 1) begin
      ret_entry = ret_entry | (track_entry[i*ATC_ENTRY_W+:ATC_ENTRY_W] & {ATC_ENTRY_W{b_mine[i]}});
    end
  end

  // Count outstanding bursts and write beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out <= {DMA_OUT_W{1'b0}};
      w_beat <= {BEATS_W{1'b0}};
    end else begin
      writes_out <= writes_out + {{(DMA_OUT_W - 1) {1'b0}}, (|aw_grant)} -
          {{(DMA_OUT_W - 1) {1'b0}}, ret_valid};
      if (w_take) w_beat <= w_next_last ? {BEATS_W{1'b0}} : w_beat + 1'b1;
    end
  end

endmodule

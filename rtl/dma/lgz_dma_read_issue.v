// DMA read issue and data routing

module lgz_dma_read_issue (
    clk,
    rst_n,
    live,
    ar_req,
    ar_addr,
    ar_len,
    ar_pasid,
    ar_priv,
    ar_grant,
    read_id,
    r_mine,
    track_entry,
    ret_valid,
    ret_entry,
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
    m_rlast
);
  parameter READS = 5;

  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire [READS-1:0] ar_req;
  input wire [READS*ADDR_W-1:0] ar_addr;
  input wire [READS*AXI_LEN_W-1:0] ar_len;
  input wire [READS*PASID_W-1:0] ar_pasid;
  input wire [READS-1:0] ar_priv;
  output wire [READS-1:0] ar_grant;
  input wire [READS*MEM_ID_W-1:0] read_id;
  output wire [READS-1:0] r_mine;
  input wire [READS*ATC_ENTRY_W-1:0] track_entry;
  output wire ret_valid;
  output reg [ATC_ENTRY_W-1:0] ret_entry;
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
  input wire m_rlast;

  localparam [DMA_OUT_W-1:0] READS_MAX = DMA_READS_MAX[DMA_OUT_W-1:0];

  reg [MEM_ID_W-1:0] ar_sel_id;
  reg [ADDR_W-1:0] ar_sel_addr;
  reg [AXI_LEN_W-1:0] ar_sel_len;
  reg [MEM_USER_W-1:0] ar_sel_user;
  wire ar_open;
  wire r_take;
  reg [DMA_OUT_W-1:0] reads_out;

  integer i;
  genvar r;

  // Issue reads within the outstanding limit
  assign ar_open   = live && (!m_arvalid || m_arready) && (reads_out < READS_MAX);
  assign m_arsize  = AXI_SIZE_64;
  assign m_arburst = AXI_BURST_INCR;

  lgz_rr_arb #(
      .N(READS)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ar_req & {READS{ar_open}}),
      .grant (ar_grant),
      .accept(ar_open)
  );

  always @(*) begin
    ar_sel_id   = {MEM_ID_W{1'b0}};
    ar_sel_addr = {ADDR_W{1'b0}};
    ar_sel_len  = {AXI_LEN_W{1'b0}};
    ar_sel_user = {MEM_USER_W{1'b0}};
    for (i = 0; i < READS; i = i + 1) begin
      ar_sel_id = ar_sel_id | (read_id[i*MEM_ID_W+:MEM_ID_W] & {MEM_ID_W{ar_grant[i]}});
      ar_sel_addr = ar_sel_addr | (ar_addr[i*ADDR_W+:ADDR_W] & {ADDR_W{ar_grant[i]}});
      ar_sel_len = ar_sel_len | (ar_len[i*AXI_LEN_W+:AXI_LEN_W] & {AXI_LEN_W{ar_grant[i]}});
      ar_sel_user = ar_sel_user |
          ({ar_priv[i], ar_pasid[i*PASID_W+:PASID_W]} & {MEM_USER_W{ar_grant[i]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arvalid <= 1'b0;
      m_arid <= {MEM_ID_W{1'b0}};
      m_araddr <= {ADDR_W{1'b0}};
      m_arlen <= {AXI_LEN_W{1'b0}};
      m_aruser <= {MEM_USER_W{1'b0}};
    end else if (|ar_grant) begin
      m_arvalid <= 1'b1;
      m_arid <= ar_sel_id;
      m_araddr <= ar_sel_addr;
      m_arlen <= ar_sel_len;
      m_aruser <= ar_sel_user;
    end else if (m_arready) begin
      m_arvalid <= 1'b0;
    end
  end

  // Route read data by ID
  assign m_rready = live;
  assign r_take = m_rvalid && m_rready;
  assign ret_valid = (|r_mine) && m_rlast;

  generate
    for (r = 0; r < READS; r = r + 1) begin : g_r_route
      assign r_mine[r] = r_take && (m_rid == read_id[r*MEM_ID_W+:MEM_ID_W]);
    end
  endgenerate

  always @(*) begin
    ret_entry = {ATC_ENTRY_W{1'b0}};
    for (i = 0; i < READS; i = i + 1) begin
      ret_entry = ret_entry | (track_entry[i*ATC_ENTRY_W+:ATC_ENTRY_W] & {ATC_ENTRY_W{r_mine[i]}});
    end
  end

  // Count outstanding bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= {DMA_OUT_W{1'b0}};
    end else begin
      reads_out <= reads_out + {{(DMA_OUT_W - 1) {1'b0}}, (|ar_grant)} -
          {{(DMA_OUT_W - 1) {1'b0}}, ret_valid};
    end
  end

endmodule

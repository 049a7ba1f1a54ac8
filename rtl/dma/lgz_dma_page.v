// DMA page request unit

module lgz_dma_page (
    clk,
    rst_n,
    live,
    cfg_pr_alloc,
    req,
    req_pasid,
    req_priv,
    req_vpn,
    grant,
    rsp_valid,
    rsp_code,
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
    stat_pr_sent,
    stat_pr_failed,
    prlog_valid,
    prlog_tag
);
  parameter DEC_NUM = 2;

  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  // A stream's tag is its AXI ID, so the vectors are indexed by tag and the
  // record's tag and tag 7 stay idle
  localparam TAGS = (DEC_NUM > 1) ? CLIENT_PIPE1 * (DEC_NUM - 1) + PIPE_STREAMS : PIPE_STREAMS + 2;
  localparam COUNT_W = PR_ALLOC_W + 1;

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire [PR_ALLOC_W-1:0] cfg_pr_alloc;
  input wire [TAGS-1:0] req;
  input wire [TAGS*PASID_W-1:0] req_pasid;
  input wire [TAGS-1:0] req_priv;
  input wire [TAGS*VPN_W-1:0] req_vpn;
  output wire [TAGS-1:0] grant;
  output wire [TAGS-1:0] rsp_valid;
  output wire [PR_CODE_W-1:0] rsp_code;
  output reg preq_valid;
  input wire preq_ready;
  output reg [PR_TAG_W-1:0] preq_tag;
  output reg [PASID_W-1:0] preq_pasid;
  output reg preq_priv;
  output reg [VPN_W-1:0] preq_vpn;
  output reg preq_write;
  input wire prsp_valid;
  output wire prsp_ready;
  input wire [PR_TAG_W-1:0] prsp_tag;
  input wire [PR_CODE_W-1:0] prsp_code;
  output reg stat_pr_sent;
  output reg stat_pr_failed;
  output reg prlog_valid;
  output reg [PR_TAG_W-1:0] prlog_tag;

  reg [TAGS-1:0] tag_sent;
  reg [TAGS-1:0] tag_granted;
  reg [COUNT_W-1:0] pr_count;
  wire [TAGS-1:0] eligible;
  wire [TAGS-1:0] tag_write;
  wire [TAGS-1:0] rsp_vec;
  wire open;
  wire load;
  wire send;
  wire answer;
  wire stray;
  wire [TAGS-1:0] sent_vec;
  reg [PR_TAG_W-1:0] sel_tag;
  reg [PASID_W-1:0] sel_pasid;
  reg sel_priv;
  reg [VPN_W-1:0] sel_vpn;
  reg sel_write;

  integer i;
  genvar t;

  // Mark the tags of the write streams
  generate
    for (t = 0; t < TAGS; t = t + 1) begin : g_tag
      localparam integer STREAM = t % CLIENT_PIPE1;
      assign tag_write[t] = (STREAM == CLIENT_HARQ_WR) || (STREAM == CLIENT_OUT_WR) ||
          (STREAM == CLIENT_ENC_WR);
    end
  endgenerate

  // Grant one waiting stream while fewer requests than PR_ALLOC are granted
  // and unanswered. A tag still granted is never granted again.
  assign open = live && (!preq_valid || preq_ready) && (pr_count < {1'b0, cfg_pr_alloc});
  assign eligible = req & ~tag_granted & {TAGS{open}};

  lgz_rr_arb #(
      .N(TAGS)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (eligible),
      .grant (grant),
      .accept(open)
  );

  assign load = |grant;

  always @(*) begin
    sel_tag   = {PR_TAG_W{1'b0}};
    sel_pasid = {PASID_W{1'b0}};
    sel_priv  = 1'b0;
    sel_vpn   = {VPN_W{1'b0}};
    sel_write = 1'b0;
    for (i = 0; i < TAGS; i = i + 1) begin
      sel_tag   = sel_tag | (i[PR_TAG_W-1:0] & {PR_TAG_W{grant[i]}});
      sel_pasid = sel_pasid | (req_pasid[i*PASID_W+:PASID_W] & {PASID_W{grant[i]}});
      sel_priv  = sel_priv | (req_priv[i] & grant[i]);
      sel_vpn   = sel_vpn | (req_vpn[i*VPN_W+:VPN_W] & {VPN_W{grant[i]}});
      sel_write = sel_write | (tag_write[i] & grant[i]);
    end
  end

  // Send the request from registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preq_valid <= 1'b0;
      preq_tag   <= {PR_TAG_W{1'b0}};
      preq_pasid <= {PASID_W{1'b0}};
      preq_priv  <= 1'b0;
      preq_vpn   <= {VPN_W{1'b0}};
      preq_write <= 1'b0;
    end else if (load) begin
      preq_valid <= 1'b1;
      preq_tag   <= sel_tag;
      preq_pasid <= sel_pasid;
      preq_priv  <= sel_priv;
      preq_vpn   <= sel_vpn;
      preq_write <= sel_write;
    end else if (preq_ready) begin
      preq_valid <= 1'b0;
    end
  end

  // Route a response to the stream whose request has had its handshake
  assign prsp_ready = live;
  assign send = preq_valid && preq_ready;
  assign sent_vec = send ? {{(TAGS - 1) {1'b0}}, 1'b1} << preq_tag : {TAGS{1'b0}};
  assign rsp_vec = (prsp_valid && live) ? {{(TAGS - 1) {1'b0}}, 1'b1} << prsp_tag : {TAGS{1'b0}};
  assign rsp_valid = rsp_vec & tag_sent;
  assign rsp_code = prsp_code;
  assign answer = |rsp_valid;
  assign stray = prsp_valid && live && !answer;

  // Track granted and sent tags and count the unanswered requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_granted <= {TAGS{1'b0}};
      tag_sent <= {TAGS{1'b0}};
      pr_count <= {COUNT_W{1'b0}};
    end else begin
      tag_granted <= (tag_granted | grant) & ~rsp_valid;
      tag_sent <= (tag_sent | sent_vec) & ~rsp_valid;
      pr_count <= pr_count + {{(COUNT_W - 1) {1'b0}}, load} - {{(COUNT_W - 1) {1'b0}}, answer};
    end
  end

  // Report sent requests, failed answers and stray responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_pr_sent <= 1'b0;
      stat_pr_failed <= 1'b0;
      prlog_valid <= 1'b0;
      prlog_tag <= {PR_TAG_W{1'b0}};
    end else begin
      stat_pr_sent <= send;
      stat_pr_failed <= answer && (prsp_code != PR_SUCCESS);
      prlog_valid <= stray;
      if (stray) prlog_tag <= prsp_tag;
    end
  end

endmodule

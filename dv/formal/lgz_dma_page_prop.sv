// Page request tag harness

module lgz_dma_page_prop #(
    parameter bit FIXED_ALLOC = 0
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] cfg_pr_alloc,
    input logic [5:0] req,
    input logic preq_ready,
    input logic prsp_valid,
    input logic [3:0] prsp_tag,
    input logic [1:0] prsp_code
);
  localparam int TAGS = 6;

  logic live;
  logic [TAGS-1:0] grant;
  logic [TAGS-1:0] rsp_valid;
  logic [1:0] rsp_code;
  logic preq_valid;
  logic [3:0] preq_tag;
  logic [19:0] preq_pasid;
  logic preq_priv;
  logic [51:0] preq_vpn;
  logic preq_write;
  logic prsp_ready;
  logic stat_pr_sent;
  logic stat_pr_failed;
  logic prlog_valid;
  logic [3:0] prlog_tag;
  logic started;

  // The DMA unit's one-cycle ready delay after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // Six streams of one pipeline, each asking for its own page
  lgz_dma_page #(
      .DEC_NUM(1)
  ) u_page (
      .clk           (clk),
      .rst_n         (rst_n),
      .live          (live),
      .cfg_pr_alloc  (cfg_pr_alloc),
      .req           (req),
      .req_pasid     ({20'd5, 20'd4, 20'd3, 20'd2, 20'd1, 20'd0}),
      .req_priv      (6'b000000),
      .req_vpn       ({52'd5, 52'd4, 52'd3, 52'd2, 52'd1, 52'd0}),
      .grant         (grant),
      .rsp_valid     (rsp_valid),
      .rsp_code      (rsp_code),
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

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Keep PR_ALLOC within 1 to the capacity, and constant in the fixed task
  logic [3:0] alloc_last;
  always @(posedge clk) alloc_last <= cfg_pr_alloc;
  always @(*) begin
    if (started && rst_n) begin
      assume (cfg_pr_alloc != 4'd0 && cfg_pr_alloc <= 4'd6);
      if (FIXED_ALLOC) assume (cfg_pr_alloc == alloc_last);
    end
  end

  // Hold a request on the port until its handshake
  logic offered;
  logic [3:0] offer_tag;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offered <= 1'b0;
    else offered <= preq_valid && !preq_ready;
  end
  always @(posedge clk) offer_tag <= preq_tag;

  // Follow every tag from its grant and its handshake to its response. The
  // environment answers any tag at any time, strays included.
  logic [15:0] granted;
  logic [15:0] sent;
  logic [3:0] granted_count;
  logic [3:0] sent_count;
  logic answer;

  assign answer = prsp_valid && prsp_ready && sent[prsp_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted <= '0;
      sent <= '0;
      granted_count <= '0;
      sent_count <= '0;
    end else begin
      granted <= (granted | {10'd0, grant}) & ~(answer ? 16'd1 << prsp_tag : 16'd0);
      sent <= (sent | ((preq_valid && preq_ready) ? 16'd1 << preq_tag : 16'd0)) &
          ~(answer ? 16'd1 << prsp_tag : 16'd0);
      granted_count <= granted_count + {3'd0, |grant} - {3'd0, answer};
      sent_count <= sent_count + {3'd0, preq_valid && preq_ready} - {3'd0, answer};
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      a_grant_one : assert ((grant & (grant - 1'b1)) == '0);
      a_grant_asked : assert ((grant & ~req) == '0);
      a_grant_below : assert (!(|grant) || (granted_count < cfg_pr_alloc));
      a_tag_once : assert (!(preq_valid && preq_ready) || !sent[preq_tag]);
      a_tag_regrant : assert ((grant & granted[TAGS-1:0]) == '0);
      a_sent_granted : assert ((sent & ~granted) == '0);
      a_rsp_routed : assert (rsp_valid == (answer ? 6'(1 << prsp_tag) : 6'd0));
      a_port_held : assert (!offered || (preq_valid && (preq_tag == offer_tag)));
      a_port_tag : assert (!preq_valid || (preq_tag < 4'd6));
      a_count : assert (u_page.pr_count == {1'b0, granted_count});
      a_quiet_start : assert (live || (!preq_valid && !prsp_ready));
      if (FIXED_ALLOC) a_outstanding : assert (sent_count <= cfg_pr_alloc);
    end
  end

  // Reach every tag outstanding at once, a stray response and an answer
  always @(*) begin
    if (started && rst_n) begin
      c_all_out : cover (sent[5:0] == 6'b111111);
      c_stray : cover (prlog_valid);
      c_answer : cover (|rsp_valid);
    end
  end

endmodule

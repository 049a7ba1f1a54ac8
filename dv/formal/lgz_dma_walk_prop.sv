// Burst walker progress harness

module lgz_dma_walk_prop (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [19:0] start_pasid,
    input logic start_priv,
    input logic [63:0] start_addr,
    input logic [31:0] start_len,
    input logic start_block,
    input logic stop,
    input logic reserve_ok,
    input logic lk_grant,
    input logic answer,
    input logic [1:0] res_kind,
    input logic [51:0] res_ppn,
    input logic [5:0] res_entry,
    input logic [2:0] res_slot,
    input logic wake_cpl_valid,
    input logic [2:0] wake_cpl_slot,
    input logic wake_cpl_fault,
    input logic wake_inst_valid,
    input logic [2:0] wake_inst_slot,
    input logic ch_ready,
    input logic pr_grant,
    input logic pr_answer,
    input logic [1:0] pr_rsp_code
);
  `include "lgz_mem.vh"

  logic [3:0] next_beats;
  logic reserve;
  logic unreserve;
  logic lk_req;
  logic [19:0] lk_pasid;
  logic lk_priv;
  logic [51:0] lk_vpn;
  logic res_valid;
  logic ch_valid;
  logic [63:0] ch_addr;
  logic [7:0] ch_len;
  logic [5:0] ch_entry;
  logic [19:0] ch_pasid;
  logic ch_priv;
  logic busy;
  logic fault;
  logic [63:0] fault_addr;
  logic [31:0] fault_bytes;
  logic [1:0] fault_pr;
  logic lk_force;
  logic pr_req;
  logic pr_rsp_valid;
  logic pr_wait;
  logic started;
  logic [3:0] since;
  logic page_wait;
  logic [9:0] block_end;

  lgz_dma_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_pasid    (start_pasid),
      .start_priv     (start_priv),
      .start_addr     (start_addr),
      .start_len      (start_len),
      .start_block    (start_block),
      .stop           (stop),
      .next_beats     (next_beats),
      .reserve_ok     (reserve_ok),
      .reserve        (reserve),
      .unreserve      (unreserve),
      .lk_req         (lk_req),
      .lk_pasid       (lk_pasid),
      .lk_priv        (lk_priv),
      .lk_vpn         (lk_vpn),
      .lk_force       (lk_force),
      .lk_grant       (lk_grant),
      .res_valid      (res_valid),
      .res_kind       (res_kind),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ch_valid       (ch_valid),
      .ch_ready       (ch_ready),
      .ch_addr        (ch_addr),
      .ch_len         (ch_len),
      .ch_entry       (ch_entry),
      .ch_pasid       (ch_pasid),
      .ch_priv        (ch_priv),
      .busy           (busy),
      .fault          (fault),
      .fault_addr     (fault_addr),
      .fault_bytes    (fault_bytes),
      .fault_pr       (fault_pr),
      .pr_req         (pr_req),
      .pr_grant       (pr_grant),
      .pr_rsp_valid   (pr_rsp_valid),
      .pr_rsp_code    (pr_rsp_code),
      .pr_wait        (pr_wait)
  );

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Start only walks of at least one byte, as the DMA clients do
  always @(*) if (started && rst_n) assume (!start || (start_len != '0));

  // Answer each granted lookup once, after any delay of one cycle or more
  logic granted;
  logic lookup_open;
  logic answered;

  assign granted = lk_req && lk_grant;
  assign res_valid = lookup_open && answer;
  assign answered = res_valid && (res_kind == XL_HIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_open <= 1'b0;
    else if (granted) lookup_open <= 1'b1;
    else if (res_valid) lookup_open <= 1'b0;
  end

  // Grant only a page request that is asked for, and answer each granted one
  // once, a cycle or more later, as the page request unit does
  logic page_open;

  assign pr_rsp_valid = page_open && pr_answer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) page_open <= 1'b0;
    else if (pr_req && pr_grant) page_open <= 1'b1;
    else if (pr_rsp_valid) page_open <= 1'b0;
  end

  always @(*) if (started && rst_n) assume (!pr_grant || pr_req);

  // A WAIT answer is never woken in its own cycle. The cache answers RETRY
  // instead when the slot is freed in that cycle.
  logic wake_now;

  assign wake_now = (wake_cpl_valid && (wake_cpl_slot == res_slot)) ||
                    (wake_inst_valid && (wake_inst_slot == res_slot));

  always @(*) if (started && rst_n) assume (!(res_valid && (res_kind == XL_WAIT) && wake_now));

  // Track what the walker waits for: a WAIT answer until a wake-up of its
  // slot, a reservation from its grant until a burst or a release, and the
  // last HIT answer
  logic sleep_open;
  logic [2:0] sleep_slot;
  logic woken;
  logic held;
  logic hit_open;
  logic [51:0] hit_ppn;
  logic [5:0] hit_entry;

  assign woken = sleep_open && ((wake_cpl_valid && (wake_cpl_slot == sleep_slot)) ||
                                (wake_inst_valid && (wake_inst_slot == sleep_slot)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_open <= 1'b0;
      held <= 1'b0;
      hit_open <= 1'b0;
    end else begin
      if (res_valid && (res_kind == XL_WAIT) && !stop) sleep_open <= 1'b1;
      else if (woken || !busy) sleep_open <= 1'b0;
      if (reserve) held <= 1'b1;
      else if (unreserve || (ch_valid && ch_ready)) held <= 1'b0;
      if (answered) hit_open <= 1'b1;
      else if ((ch_valid && ch_ready) || !busy) hit_open <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (res_valid && (res_kind == XL_WAIT)) sleep_slot <= res_slot;
    if (answered) begin
      hit_ppn   <= res_ppn;
      hit_entry <= res_entry;
    end
  end

  // Count the cycles of a busy walk in which the walker holds no unanswered
  // request, since its start, its last burst, or an answer that makes it wait
  // or ask again (WAIT, RETRY, FAULT, a wake-up or a page response)
  logic waiting;
  logic restart;

  assign waiting = ((u_walk.state == W_RESV) && !reserve_ok && !stop) ||
                   ((u_walk.state == W_ASK) && !lk_grant && !stop) ||
                   ((u_walk.state == W_PEND) && lookup_open && !res_valid) ||
                   ((u_walk.state == W_SLEEP) && sleep_open && !woken && !stop) ||
                   ((u_walk.state == W_OUT) && !ch_ready) ||
                   ((u_walk.state == W_ALLOC) && !pr_grant && !stop) ||
                   ((u_walk.state == W_PAGE) && !pr_rsp_valid);
  assign restart = (res_valid && ((res_kind == XL_WAIT) || (res_kind == XL_RETRY) ||
                                   (res_kind == XL_FAULT))) || woken || pr_rsp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since <= '0;
    else if (!busy || ch_valid || restart) since <= '0;
    else if (!waiting) since <= since + 1'b1;
  end

  // Keep the last burst offered
  logic offered;
  logic [63:0] offer_addr;
  logic [7:0] offer_len;
  logic [5:0] offer_entry;
  logic [19:0] offer_pasid;
  logic offer_priv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offered <= 1'b0;
    else offered <= ch_valid && !ch_ready;
  end

  always @(posedge clk) begin
    offer_addr  <= ch_addr;
    offer_len   <= ch_len;
    offer_entry <= ch_entry;
    offer_pasid <= ch_pasid;
    offer_priv  <= ch_priv;
  end

  assign page_wait = (u_walk.state == W_ALLOC) || (u_walk.state == W_PAGE);

  assign block_end = {1'b0, u_walk.next_addr[8:0]} + {1'b0, u_walk.chunk_bytes};

  always @(*) begin
    if (started && rst_n) begin
      a_burst_bound : assert (since < 4'd5);
      a_burst_size : assert (!ch_valid || (u_walk.chunk_bytes != '0));
      a_block_fill : assert (!ch_valid || u_walk.chunk_last || (block_end == 10'd512));
      a_last_rest :
      assert (!ch_valid || !u_walk.chunk_last || ({22'd0, u_walk.chunk_bytes} == u_walk.remain));
      a_reserve_held :
      assert (!(reserve && held) && !(unreserve && !held) && !(lk_req && !held) && !(ch_valid && !held));
      a_burst_hit :
      assert (!ch_valid || (hit_open && (ch_addr[63:12] == hit_ppn) && (ch_entry == hit_entry)));
      a_burst_held :
      assert (!offered || (ch_valid && (ch_addr == offer_addr) && (ch_len == offer_len) &&
                           (ch_entry == offer_entry) && (ch_pasid == offer_pasid) &&
                           (ch_priv == offer_priv)));
      a_wait_no_count : assert (!page_wait || (!hit_open && !lookup_open && !ch_valid && !lk_req));
      a_wait_flag : assert (!page_wait || pr_wait);
      a_req_alloc : assert (!pr_req || (u_walk.state == W_ALLOC));
      a_page_granted : assert ((u_walk.state != W_PAGE) || page_open);
      a_no_block_wait : assert (u_walk.block || !page_wait);
    end
  end

  // Reach a walk of three bursts, and a burst after a wait for a slot
  logic [1:0] bursts;
  logic slept;
  logic resumed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts <= '0;
      slept <= 1'b0;
      resumed <= 1'b0;
    end else if (start && !busy) begin
      bursts <= '0;
      slept <= 1'b0;
      resumed <= 1'b0;
    end else begin
      if (ch_valid && ch_ready && (bursts != 2'd3)) bursts <= bursts + 1'b1;
      if (woken) slept <= 1'b1;
      if (pr_rsp_valid && (pr_rsp_code == 2'd0)) resumed <= 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      c_three_bursts : cover (ch_valid && ch_ready && u_walk.chunk_last && (bursts == 2'd2));
      c_burst_after_wake : cover (ch_valid && ch_ready && slept && !offered);
      c_burst_after_page : cover (ch_valid && ch_ready && resumed);
      c_fault_after_page : cover (fault && (fault_pr == 2'd3));
    end
  end

endmodule

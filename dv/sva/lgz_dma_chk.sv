// DMA engine checker

module lgz_dma_chk #(
    parameter int DEC_NUM = 2
) (
    input logic clk,
    input logic rst_n,
    input logic m_awvalid,
    input logic m_awready,
    input logic [3:0] m_awid,
    input logic [63:0] m_awaddr,
    input logic [7:0] m_awlen,
    input logic [20:0] m_awuser,
    input logic m_wvalid,
    input logic m_wready,
    input logic [511:0] m_wdata,
    input logic [63:0] m_wstrb,
    input logic m_wlast,
    input logic m_bvalid,
    input logic m_bready,
    input logic [3:0] m_bid,
    input logic m_arvalid,
    input logic m_arready,
    input logic [3:0] m_arid,
    input logic [63:0] m_araddr,
    input logic [7:0] m_arlen,
    input logic [20:0] m_aruser,
    input logic m_rvalid,
    input logic m_rready,
    input logic [3:0] m_rid,
    input logic m_rlast,
    input logic [4*DEC_NUM+2:0] cmd_valid,
    input logic [4*DEC_NUM+2:0] cmd_ready,
    input logic [20*(4*DEC_NUM+3)-1:0] cmd_pasid,
    input logic [4*DEC_NUM+2:0] cmd_priv,
    input logic [2*DEC_NUM:0] ar_grant,
    input logic [2*DEC_NUM+1:0] aw_grant,
    input logic [2*DEC_NUM:0] r_mine,
    input logic [2*DEC_NUM+1:0] b_mine,
    input logic [20*(2*DEC_NUM+1)-1:0] ar_pasid,
    input logic [20*(2*DEC_NUM+2)-1:0] aw_pasid,
    input logic [6:0] ent_inuse[0:63],
    input logic [63:0] ent_visible,
    input logic install,
    input logic [5:0] victim_entry,
    input logic inv_apply,
    input logic [63:0] inv_entry_match,
    input logic inv_req_valid,
    input logic inv_req_ready,
    input logic [19:0] inv_req_pasid,
    input logic inv_req_all,
    input logic [51:0] inv_req_vpn_first,
    input logic [51:0] inv_req_vpn_last,
    input logic inv_cpl_valid,
    input logic inv_cpl_ready,
    input logic [7:0] slot_free,
    input logic preq_valid,
    input logic preq_ready,
    input logic [3:0] preq_tag,
    input logic prsp_valid,
    input logic prsp_ready,
    input logic [3:0] prsp_tag,
    input logic [3:0] cfg_pr_alloc,
    input logic pr_load,
    input logic pr_open,
    input logic [6*DEC_NUM-1:0] pr_rsp_valid,
    input logic live
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  // Streams are numbered as in the client port vectors: rin of every
  // pipeline, then hrd, hwr and owr, then erd, ewr and rec
  localparam int STREAMS = PIPE_STREAMS * DEC_NUM + SHARED_STREAMS;
  localparam int READS = PIPE_READS * DEC_NUM + SHARED_READS;
  localparam int WRITES = PIPE_WRITES * DEC_NUM + SHARED_WRITES;

  typedef struct {
    logic [3:0] id;
    logic [19:0] pasid;
    logic [51:0] vpn;
    int entry;
    int generation;
    longint issued;
  } access_t;

  typedef struct {
    logic [19:0] pasid;
    logic all;
    logic [51:0] first;
    logic [51:0] last;
  } inv_t;

  // The AXI ID of a pipeline's stream, and of a shared stream
  function automatic logic [3:0] stream_id(int stream);
    if (stream >= PIPE_STREAMS * DEC_NUM) return 4'(CLIENT_ENC_RD + stream - PIPE_STREAMS * DEC_NUM);
    return 4'(CLIENT_PIPE1 * (stream % DEC_NUM) + stream / DEC_NUM);
  endfunction

  // The stream of each read and write port of the engine
  function automatic int read_stream(int port);
    if (port == READS - 1) return PIPE_STREAMS * DEC_NUM;
    return (port % PIPE_READS) * DEC_NUM + port / PIPE_READS;
  endfunction

  function automatic int write_stream(int port);
    if (port >= PIPE_WRITES * DEC_NUM) return PIPE_STREAMS * DEC_NUM + 1 + port - PIPE_WRITES * DEC_NUM;
    return (PIPE_READS + port % PIPE_WRITES) * DEC_NUM + port / PIPE_WRITES;
  endfunction

  // Walker state, sleep slot and burst entry of every stream
  logic [3:0] walk_state[0:STREAMS-1];
  logic [2:0] walk_slot[0:STREAMS-1];
  logic [5:0] rd_entry[0:READS-1];
  logic [5:0] wr_entry[0:WRITES-1];
  logic [51:0] rd_vpn[0:READS-1];
  logic [51:0] wr_vpn[0:WRITES-1];

  for (genvar p = 0; p < DEC_NUM; p++) begin : g_pipe
    assign walk_state[p] = lgz_dma.g_pipe[p].u_rin.u_walk.state;
    assign walk_state[DEC_NUM+p] = lgz_dma.g_pipe[p].u_hrd.u_walk.state;
    assign walk_state[2*DEC_NUM+p] = lgz_dma.g_pipe[p].u_hwr.u_walk.state;
    assign walk_state[3*DEC_NUM+p] = lgz_dma.g_pipe[p].u_owr.u_walk.state;
    assign walk_slot[p] = lgz_dma.g_pipe[p].u_rin.u_walk.sleep_slot;
    assign walk_slot[DEC_NUM+p] = lgz_dma.g_pipe[p].u_hrd.u_walk.sleep_slot;
    assign walk_slot[2*DEC_NUM+p] = lgz_dma.g_pipe[p].u_hwr.u_walk.sleep_slot;
    assign walk_slot[3*DEC_NUM+p] = lgz_dma.g_pipe[p].u_owr.u_walk.sleep_slot;
    assign rd_entry[2*p] = lgz_dma.g_pipe[p].u_rin.ch_entry;
    assign rd_entry[2*p+1] = lgz_dma.g_pipe[p].u_hrd.ch_entry;
    assign wr_entry[2*p] = lgz_dma.g_pipe[p].u_hwr.ch_entry;
    assign wr_entry[2*p+1] = lgz_dma.g_pipe[p].u_owr.ch_entry;
    assign rd_vpn[2*p] = lgz_dma.g_pipe[p].u_rin.u_walk.lk_vpn;
    assign rd_vpn[2*p+1] = lgz_dma.g_pipe[p].u_hrd.u_walk.lk_vpn;
    assign wr_vpn[2*p] = lgz_dma.g_pipe[p].u_hwr.u_walk.lk_vpn;
    assign wr_vpn[2*p+1] = lgz_dma.g_pipe[p].u_owr.u_walk.lk_vpn;
  end

  assign walk_state[4*DEC_NUM] = lgz_dma.u_erd.u_walk.state;
  assign walk_state[4*DEC_NUM+1] = lgz_dma.u_ewr.u_walk.state;
  assign walk_state[4*DEC_NUM+2] = lgz_dma.u_rec.u_walk.state;
  assign walk_slot[4*DEC_NUM] = lgz_dma.u_erd.u_walk.sleep_slot;
  assign walk_slot[4*DEC_NUM+1] = lgz_dma.u_ewr.u_walk.sleep_slot;
  assign walk_slot[4*DEC_NUM+2] = lgz_dma.u_rec.u_walk.sleep_slot;
  assign rd_entry[READS-1] = lgz_dma.u_erd.ch_entry;
  assign wr_entry[WRITES-2] = lgz_dma.u_ewr.ch_entry;
  assign wr_entry[WRITES-1] = lgz_dma.u_rec.ch_entry;
  assign rd_vpn[READS-1] = lgz_dma.u_erd.u_walk.lk_vpn;
  assign wr_vpn[WRITES-2] = lgz_dma.u_ewr.u_walk.lk_vpn;
  assign wr_vpn[WRITES-1] = lgz_dma.u_rec.u_walk.lk_vpn;

  int generation[64];
  int matched_generation[64];
  bit [63:0] matched;
  longint apply_cycle;
  longint cycle;
  access_t reads[$];
  access_t writes[$];
  inv_t invs[$];
  int reads_out;
  int writes_out;
  int index;

  function automatic bit old_use(access_t access, inv_t inv);
    bit in_range;
    in_range = access.pasid == inv.pasid &&
        (inv.all || (access.vpn >= inv.first && access.vpn <= inv.last));
    return (in_range && access.issued <= apply_cycle) ||
        (matched[access.entry] && access.generation == matched_generation[access.entry]);
  endfunction

  // Channel handshakes
  lgz_hs_chk #(
      .WIDTH(4 + 64 + 8 + 21)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_awvalid),
      .ready(m_awready),
      .data ({m_awid, m_awaddr, m_awlen, m_awuser})
  );

  lgz_hs_chk #(
      .WIDTH(512 + 64 + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wvalid),
      .ready(m_wready),
      .data ({m_wdata, m_wstrb, m_wlast})
  );

  lgz_hs_chk #(
      .WIDTH(4 + 64 + 8 + 21)
  ) u_ar_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_arvalid),
      .ready(m_arready),
      .data ({m_arid, m_araddr, m_arlen, m_aruser})
  );

  // A stream that waits for a translation waits on a busy slot
  for (genvar s = 0; s < STREAMS; s++) begin : g_walk
    a_sleep_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_state[s] == W_SLEEP |-> !slot_free[walk_slot[s]])
    else begin
      lgz_check_pkg::fail();
      $error("stream with ID %0d waits on slot %0d, which is free", stream_id(s), walk_slot[s]);
    end
  end

  // Each burst carries the ID of its stream and the PASID and privilege
  // that the stream was opened with
  logic [19:0] open_pasid[0:STREAMS-1];
  logic open_priv[0:STREAMS-1];
  logic [3:0] ar_want_id;
  logic [20:0] ar_want_user;
  logic [3:0] aw_want_id;
  logic [20:0] aw_want_user;
  logic [2*DEC_NUM:0] r_want;
  logic [2*DEC_NUM+1:0] b_want;

  always @(posedge clk) begin
    for (int s = 0; s < STREAMS; s++) begin
      if (cmd_valid[s] && cmd_ready[s]) begin
        open_pasid[s] <= cmd_pasid[20*s+:20];
        open_priv[s]  <= cmd_priv[s];
      end
    end
  end

  always_comb begin
    ar_want_id = '0;
    ar_want_user = '0;
    for (int r = 0; r < READS; r++) begin
      if (ar_grant[r]) begin
        ar_want_id = stream_id(read_stream(r));
        ar_want_user = {open_priv[read_stream(r)], open_pasid[read_stream(r)]};
      end
      r_want[r] = m_rvalid && m_rready && (m_rid == stream_id(read_stream(r)));
    end
    aw_want_id = '0;
    aw_want_user = '0;
    for (int w = 0; w < WRITES; w++) begin
      if (aw_grant[w]) begin
        aw_want_id = stream_id(write_stream(w));
        aw_want_user = {open_priv[write_stream(w)], open_pasid[write_stream(w)]};
      end
      b_want[w] = m_bvalid && m_bready && (m_bid == stream_id(write_stream(w)));
    end
  end

  a_ar_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ar_grant))
  else begin
    lgz_check_pkg::fail();
    $error("read bursts of two streams granted at once");
  end

  a_aw_grant_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_grant))
  else begin
    lgz_check_pkg::fail();
    $error("write bursts of two streams granted at once");
  end

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    |ar_grant |=> m_arvalid && m_arid == $past(ar_want_id) && m_aruser == $past(ar_want_user))
  else begin
    lgz_check_pkg::fail();
    $error("read burst with ID %0d and user bits %h, expected %0d and %h", m_arid, m_aruser,
           $past(ar_want_id), $past(ar_want_user));
  end

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    |aw_grant |=> m_awvalid && m_awid == $past(aw_want_id) && m_awuser == $past(aw_want_user))
  else begin
    lgz_check_pkg::fail();
    $error("write burst with ID %0d and user bits %h, expected %0d and %h", m_awid, m_awuser,
           $past(aw_want_id), $past(aw_want_user));
  end

  a_r_route :
  assert property (@(posedge clk) disable iff (!rst_n) r_mine == r_want)
  else begin
    lgz_check_pkg::fail();
    $error("read data with ID %0d delivered to ports %b", m_rid, r_mine);
  end

  a_b_route :
  assert property (@(posedge clk) disable iff (!rst_n) b_mine == b_want)
  else begin
    lgz_check_pkg::fail();
    $error("write response with ID %0d delivered to ports %b", m_bid, b_mine);
  end

  // Burst form
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_arvalid |-> m_araddr[5:0] == 6'd0 && {1'b0, m_araddr[11:6]} + {1'b0, m_arlen[5:0]} < 7'd64
                  && m_arlen < 8'd64)
  else begin
    lgz_check_pkg::fail();
    $error("read burst at %h of %0d beats crosses 4 KB", m_araddr, m_arlen + 1);
  end

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_awvalid |-> m_awaddr[5:0] == 6'd0 && {1'b0, m_awaddr[11:6]} + {1'b0, m_awlen[5:0]} < 7'd64
                  && m_awlen < 8'd64)
  else begin
    lgz_check_pkg::fail();
    $error("write burst at %h of %0d beats crosses 4 KB", m_awaddr, m_awlen + 1);
  end

  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_rready && m_bready)
  else begin
    lgz_check_pkg::fail();
    $error("m_rready or m_bready low outside reset");
  end

  // Outstanding limits and issue under a counted translation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      invs.delete();
      reads_out = 0;
      writes_out = 0;
      matched = '0;
      cycle = 0;
    end else begin
      cycle++;
      if (install) generation[victim_entry]++;
      if (inv_apply) begin
        matched = inv_entry_match;
        apply_cycle = cycle;
        foreach (matched_generation[e]) matched_generation[e] = generation[e];
      end
      for (int r = 0; r < READS; r++) begin
        if (ar_grant[r]) begin
          if (!ent_visible[rd_entry[r]] && ent_inuse[rd_entry[r]] == 0) begin
            lgz_check_pkg::fail();
            $error("read issued with entry %0d, which no count holds", rd_entry[r]);
          end
          reads.push_back('{id: stream_id(read_stream(r)), pasid: ar_pasid[20*r+:20], vpn: rd_vpn[r],
                          entry: rd_entry[r], generation: generation[rd_entry[r]], issued: cycle
                          });
        end
      end
      for (int w = 0; w < WRITES; w++) begin
        if (aw_grant[w]) begin
          if (!ent_visible[wr_entry[w]] && ent_inuse[wr_entry[w]] == 0) begin
            lgz_check_pkg::fail();
            $error("write issued with entry %0d, which no count holds", wr_entry[w]);
          end
          writes.push_back('{id: stream_id(write_stream(w)), pasid: aw_pasid[20*w+:20], vpn: wr_vpn[w],
                           entry: wr_entry[w], generation: generation[wr_entry[w]], issued: cycle
                           });
        end
      end
      if (m_arvalid && m_arready) reads_out++;
      if (m_awvalid && m_awready) writes_out++;
      if (m_rvalid && m_rready && m_rlast) begin
        reads_out--;
        index = -1;
        foreach (reads[i]) if (index < 0 && reads[i].id == m_rid) index = i;
        if (index < 0) begin
          lgz_check_pkg::fail();
          $error("read data for ID %0d with nothing outstanding", m_rid);
        end else reads.delete(index);
      end
      if (m_bvalid && m_bready) begin
        writes_out--;
        index = -1;
        foreach (writes[i]) if (index < 0 && writes[i].id == m_bid) index = i;
        if (index < 0) begin
          lgz_check_pkg::fail();
          $error("write response for ID %0d with nothing outstanding", m_bid);
        end else writes.delete(index);
      end
      if (reads_out > DMA_READS_MAX) begin
        lgz_check_pkg::fail();
        $error("%0d reads outstanding", reads_out);
      end
      if (writes_out > DMA_WRITES_MAX) begin
        lgz_check_pkg::fail();
        $error("%0d writes outstanding", writes_out);
      end
      if (reads.size() > DMA_READS_MAX) begin
        lgz_check_pkg::fail();
        $error("%0d reads issued and not retired", reads.size());
      end
      if (writes.size() > DMA_WRITES_MAX) begin
        lgz_check_pkg::fail();
        $error("%0d writes issued and not retired", writes.size());
      end

      // Nothing issued before the invalidation applied to a page in its range,
      // and nothing that used a matched entry, is outstanding at its completion
      if (inv_req_valid && inv_req_ready) begin
        invs.push_back('{pasid: inv_req_pasid, all: inv_req_all, first: inv_req_vpn_first,
                       last: inv_req_vpn_last});
      end
      if (inv_cpl_valid && inv_cpl_ready && invs.size() != 0) begin
        inv_t inv;
        inv = invs.pop_front();
        foreach (reads[i]) begin
          if (old_use(reads[i], inv)) begin
            lgz_check_pkg::fail();
            $error("invalidation completed while a read of page %h is outstanding", reads[i].vpn);
          end
        end
        foreach (writes[i]) begin
          if (old_use(writes[i], inv)) begin
            lgz_check_pkg::fail();
            $error("invalidation completed while a write of page %h is outstanding", writes[i].vpn);
          end
        end
      end
    end
  end

  // Page requests: at most PR_ALLOC granted and unanswered, one request per
  // tag until its response, and each response to exactly one stream
  localparam int TAGS = 8 * DEC_NUM - 2 - 2 * (DEC_NUM - 1);
  bit tag_sent[16];
  int pr_sent;
  int pr_granted;
  int tag_wait[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (tag_sent[t]) tag_sent[t] = 0;
      pr_sent = 0;
      pr_granted = 0;
    end else begin
      if (pr_load) begin
        if (pr_granted >= cfg_pr_alloc) begin
          lgz_check_pkg::fail();
          $error("page request granted with %0d granted and unanswered, PR_ALLOC %0d", pr_granted,
                 cfg_pr_alloc);
        end
        pr_granted++;
      end
      if (preq_valid && preq_ready) begin
        if (tag_sent[preq_tag]) begin
          lgz_check_pkg::fail();
          $error("page request tag %0d reused before its response", preq_tag);
        end
        tag_sent[preq_tag] = 1;
        pr_sent++;
      end
      if (prsp_valid && prsp_ready && tag_sent[prsp_tag]) begin
        if (pr_rsp_valid != (1 << prsp_tag)) begin
          lgz_check_pkg::fail();
          $error("page response tag %0d delivered to streams %b", prsp_tag, pr_rsp_valid);
        end
        tag_sent[prsp_tag] = 0;
        pr_sent--;
        pr_granted--;
      end else if (pr_rsp_valid != '0) begin
        lgz_check_pkg::fail();
        $error("page response delivered to streams %b with no request of theirs out", pr_rsp_valid);
      end
      if (pr_sent > pr_granted) begin
        lgz_check_pkg::fail();
        $error("%0d page requests sent, %0d granted", pr_sent, pr_granted);
      end
    end
  end

  a_pr_quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n) !live |-> !preq_valid && !prsp_ready)
  else begin
    lgz_check_pkg::fail();
    $error("page request port active in the first cycle after reset");
  end

  // A stream waits for allocation at most one grant of every other stream
  for (genvar s = 0; s < STREAMS - 1; s++) begin : g_alloc_wait
    int open_cycles;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) open_cycles <= 0;
      else if (walk_state[s] != W_ALLOC) open_cycles <= 0;
      else if (pr_open) open_cycles <= open_cycles + 1;
    end

    a_alloc_wait :
    assert property (@(posedge clk) disable iff (!rst_n) open_cycles < STREAMS - 1)
    else begin
      lgz_check_pkg::fail();
      $error("stream with ID %0d waited %0d open cycles for allocation", stream_id(s),
             open_cycles);
    end
  end

endmodule

bind lgz_dma lgz_dma_chk #(
    .DEC_NUM(DEC_NUM)
) u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid(m_awid),
    .m_awaddr(m_awaddr),
    .m_awlen(m_awlen),
    .m_awuser(m_awuser),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wdata(m_wdata),
    .m_wstrb(m_wstrb),
    .m_wlast(m_wlast),
    .m_bvalid(m_bvalid),
    .m_bready(m_bready),
    .m_bid(m_bid),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid(m_arid),
    .m_araddr(m_araddr),
    .m_arlen(m_arlen),
    .m_aruser(m_aruser),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready),
    .m_rid(m_rid),
    .m_rlast(m_rlast),
    .cmd_valid({
      rec_cmd_valid, ewr_cmd_valid, erd_cmd_valid, owr_cmd_valid, hwr_cmd_valid, hrd_cmd_valid,
      rin_cmd_valid
    }),
    .cmd_ready({
      rec_cmd_ready, ewr_cmd_ready, erd_cmd_ready, owr_cmd_ready, hwr_cmd_ready, hrd_cmd_ready,
      rin_cmd_ready
    }),
    .cmd_pasid({
      rec_cmd_pasid, ewr_cmd_pasid, erd_cmd_pasid, owr_cmd_pasid, hwr_cmd_pasid, hrd_cmd_pasid,
      rin_cmd_pasid
    }),
    .cmd_priv({
      rec_cmd_priv, ewr_cmd_priv, erd_cmd_priv, owr_cmd_priv, hwr_cmd_priv, hrd_cmd_priv,
      rin_cmd_priv
    }),
    .ar_grant(ar_grant),
    .aw_grant(aw_grant),
    .r_mine(r_mine),
    .b_mine(b_mine),
    .ar_pasid(ar_pasid),
    .aw_pasid(aw_pasid),
    .ent_inuse(u_atc.ent_inuse),
    .ent_visible(u_atc.ent_visible),
    .install(u_atc.install),
    .victim_entry(u_atc.victim_entry),
    .inv_apply(u_atc.inv_state == 2'd1),
    .inv_entry_match(u_atc.inv_entry_match),
    .inv_req_valid(inv_req_valid),
    .inv_req_ready(inv_req_ready),
    .inv_req_pasid(inv_req_pasid),
    .inv_req_all(inv_req_all),
    .inv_req_vpn_first(inv_req_vpn_first),
    .inv_req_vpn_last(inv_req_vpn_last),
    .inv_cpl_valid(inv_cpl_valid),
    .inv_cpl_ready(inv_cpl_ready),
    .slot_free(u_atc.slot_free_vec),
    .preq_valid(preq_valid),
    .preq_ready(preq_ready),
    .preq_tag(preq_tag),
    .prsp_valid(prsp_valid),
    .prsp_ready(prsp_ready),
    .prsp_tag(prsp_tag),
    .cfg_pr_alloc(cfg_pr_alloc),
    .pr_load(u_page.load),
    .pr_open(u_page.open),
    .pr_rsp_valid(pr_rsp_valid),
    .live(live)
);

// Stream checker of either direction
module lgz_dma_stream_chk #(
    parameter string DIRECTION = "read"
) (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [31:0] cmd_len,
    input logic beat_offered,
    input logic beat_taken,
    input logic done_valid,
    input logic [1:0] done_status,
    input logic [31:0] done_bytes,
    input logic cancel,
    input logic lk_req,
    output logic [32:0] beats,
    output logic [32:0] total
);
  logic open;
  logic cancel_taken;
  logic [31:0] length;

  assign total = ({1'b0, length} + 33'd63) >> 6;

  // Follow the open stream and count its beats
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open  <= 1'b0;
      cancel_taken <= 1'b0;
      beats <= '0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        open   <= 1'b1;
        cancel_taken <= cancel;
        length <= cmd_len;
        beats  <= '0;
      end else begin
        if (beat_taken) beats <= beats + 1'b1;
        if (done_valid) begin
          open <= 1'b0;
          cancel_taken <= 1'b0;
        end
      end
    end
  end

  a_quiet_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    !live |-> !cmd_ready && !beat_offered && !done_valid)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream active in the first cycle after reset", DIRECTION);
  end

  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ready |-> !open || done_valid)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream takes a command while one is open", DIRECTION);
  end

  // A cancel never holds back a command, so a client that cancels the job
  // whose command it offers cannot wait on itself
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    live && cmd_valid && (!open || done_valid) |-> cmd_ready)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream holds back a command with no stream open, cancel %0d", DIRECTION, cancel);
  end

  a_cancel_take_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_ready && cancel |-> ##[1:8] done_valid)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream taken with cancel high has not ended within 8 cycles", DIRECTION);
  end

  a_cancel_take_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) open && cancel_taken |-> !lk_req)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream taken with cancel high asks for a translation", DIRECTION);
  end

  a_cancel_take_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && cancel_taken |-> done_status == 2'd3 && done_bytes == '0)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream taken with cancel high ends with status %0d, %0d bytes", DIRECTION,
           done_status, done_bytes);
  end

  a_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n) beat_offered || done_valid |-> open)
  else begin
    lgz_check_pkg::fail();
    $error("%s beat or end with no stream open", DIRECTION);
  end

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream ends twice", DIRECTION);
  end

  a_ok_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_status == 2'd0 |-> beats == total && done_bytes == length)
  else begin
    lgz_check_pkg::fail();
    $error("%s stream ends OK after %0d of %0d beats, %0d bytes", DIRECTION, beats, total,
           done_bytes);
  end

endmodule

// Read stream checker
module lgz_dma_rd_chk (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [31:0] cmd_len,
    input logic rd_valid,
    input logic rd_ready,
    input logic [511:0] rd_data,
    input logic rd_last,
    input logic done_valid,
    input logic [1:0] done_status,
    input logic [31:0] done_bytes,
    input logic cancel,
    input logic lk_req
);
  logic [32:0] beats;
  logic [32:0] total;

  // Track the stream, offering a beat on valid
  lgz_dma_stream_chk #(
      .DIRECTION("read")
  ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_len     (cmd_len),
      .beat_offered(rd_valid),
      .beat_taken  (rd_valid && rd_ready),
      .done_valid  (done_valid),
      .done_status (done_status),
      .done_bytes  (done_bytes),
      .cancel      (cancel),
      .lk_req      (lk_req),
      .beats       (beats),
      .total       (total)
  );

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready && !cancel |=> (rd_valid && $stable({rd_data, rd_last})) || cancel)
  else begin
    lgz_check_pkg::fail();
    $error("read beat dropped or changed before it was taken");
  end

  a_last_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid && rd_ready |-> rd_last == (beats == total - 1'b1))
  else begin
    lgz_check_pkg::fail();
    $error("rd_last %0d on beat %0d of %0d", rd_last, beats, total);
  end

endmodule

bind lgz_dma_rd lgz_dma_rd_chk u_rd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .live       (live),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd_len    (cmd_len),
    .rd_valid   (rd_valid),
    .rd_ready   (rd_ready),
    .rd_data    (rd_data),
    .rd_last    (rd_last),
    .done_valid (done_valid),
    .done_status(done_status),
    .done_bytes (done_bytes),
    .cancel     (cancel),
    .lk_req     (lk_req)
);

// Write stream checker
module lgz_dma_wr_chk (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic cmd_valid,
    input logic cmd_ready,
    input logic [31:0] cmd_len,
    input logic wr_valid,
    input logic wr_ready,
    input logic done_valid,
    input logic [1:0] done_status,
    input logic [31:0] done_bytes,
    input logic cancel,
    input logic lk_req
);
  logic [32:0] beats;
  logic [32:0] total;

  // Track the stream, offering a beat on ready
  lgz_dma_stream_chk #(
      .DIRECTION("write")
  ) u_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .live        (live),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd_len     (cmd_len),
      .beat_offered(wr_ready),
      .beat_taken  (wr_valid && wr_ready),
      .done_valid  (done_valid),
      .done_status (done_status),
      .done_bytes  (done_bytes),
      .cancel      (cancel),
      .lk_req      (lk_req),
      .beats       (beats),
      .total       (total)
  );

  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ready |-> beats < total)
  else begin
    lgz_check_pkg::fail();
    $error("write stream takes beat %0d of %0d", beats + 1, total);
  end

endmodule

bind lgz_dma_wr lgz_dma_wr_chk u_wr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .live       (live),
    .cmd_valid  (cmd_valid),
    .cmd_ready  (cmd_ready),
    .cmd_len    (cmd_len),
    .wr_valid   (wr_valid),
    .wr_ready   (wr_ready),
    .done_valid (done_valid),
    .done_status(done_status),
    .done_bytes (done_bytes),
    .cancel     (cancel),
    .lk_req     (lk_req)
);

// Burst walker checker
module lgz_dma_walk_chk (
    input logic clk,
    input logic rst_n,
    input logic stop,
    input logic reserve_ok,
    input logic reserve,
    input logic unreserve,
    input logic lk_req,
    input logic lk_grant,
    input logic res_valid,
    input logic [1:0] res_kind,
    input logic [51:0] res_ppn,
    input logic [5:0] res_entry,
    input logic [2:0] res_slot,
    input logic wake_cpl_valid,
    input logic [2:0] wake_cpl_slot,
    input logic wake_inst_valid,
    input logic [2:0] wake_inst_slot,
    input logic ch_valid,
    input logic ch_ready,
    input logic [63:0] ch_addr,
    input logic [7:0] ch_len,
    input logic [5:0] ch_entry,
    input logic [19:0] ch_pasid,
    input logic ch_priv,
    input logic busy,
    input logic [3:0] state,
    input logic [63:0] next_addr,
    input logic [9:0] chunk_bytes,
    input logic chunk_last,
    input logic [31:0] remain,
    input logic pr_req,
    input logic pr_grant,
    input logic pr_rsp_valid,
    input logic pr_wait
);
  `include "lgz_mem.vh"

  logic lookup_open;
  logic sleep_open;
  logic [2:0] sleep_slot;
  logic held;
  logic hit_open;
  logic [51:0] hit_ppn;
  logic [5:0] hit_entry;
  logic woken;
  logic waiting;
  logic restart;
  int since;

  assign woken = sleep_open && ((wake_cpl_valid && (wake_cpl_slot == sleep_slot)) ||
                                (wake_inst_valid && (wake_inst_slot == sleep_slot)));
  assign waiting = ((state == W_RESV) && !reserve_ok && !stop) ||
                   ((state == W_ASK) && !lk_grant && !stop) ||
                   ((state == W_PEND) && lookup_open && !res_valid) ||
                   ((state == W_SLEEP) && sleep_open && !woken && !stop) ||
                   ((state == W_OUT) && !ch_ready) ||
                   ((state == W_ALLOC) && !pr_grant && !stop) ||
                   ((state == W_PAGE) && !pr_rsp_valid);
  assign restart = (res_valid && ((res_kind == XL_WAIT) || (res_kind == XL_RETRY) ||
                                   (res_kind == XL_FAULT))) || woken || pr_rsp_valid;

  // Follow the lookup, the slot wait, the reservation and the hit of the burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_open <= 1'b0;
      sleep_open <= 1'b0;
      held <= 1'b0;
      hit_open <= 1'b0;
      since <= 0;
    end else begin
      if (lk_req && lk_grant) lookup_open <= 1'b1;
      else if (res_valid) lookup_open <= 1'b0;
      if (res_valid && (res_kind == XL_WAIT) && !stop) sleep_open <= 1'b1;
      else if (woken || !busy) sleep_open <= 1'b0;
      if (reserve) held <= 1'b1;
      else if (unreserve || (ch_valid && ch_ready)) held <= 1'b0;
      if (res_valid && (res_kind == XL_HIT)) hit_open <= 1'b1;
      else if ((ch_valid && ch_ready) || !busy) hit_open <= 1'b0;
      if (!busy || ch_valid || restart) since <= 0;
      else if (!waiting) since <= since + 1;
    end
  end

  always @(posedge clk) begin
    if (res_valid && (res_kind == XL_WAIT)) sleep_slot <= res_slot;
    if (res_valid && (res_kind == XL_HIT)) begin
      hit_ppn   <= res_ppn;
      hit_entry <= res_entry;
    end
  end

  // The translation cache answers each granted lookup once, a cycle or more
  // later, and never wakes a slot in the cycle that it answers WAIT on it
  a_result_granted :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> lookup_open)
  else begin
    lgz_check_pkg::fail();
    $error("lookup result without a granted lookup");
  end

  a_wait_not_woken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid && (res_kind == XL_WAIT) |->
                   !((wake_cpl_valid && (wake_cpl_slot == res_slot)) ||
                     (wake_inst_valid && (wake_inst_slot == res_slot))))
  else begin
    lgz_check_pkg::fail();
    $error("slot %0d woken in the cycle of its WAIT answer", res_slot);
  end

  // Progress within five cycles of the last answer
  a_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n) since < 5)
  else begin
    lgz_check_pkg::fail();
    $error("walker made no progress for %0d cycles of its own", since);
  end

  // Burst form
  a_burst_size :
  assert property (@(posedge clk) disable iff (!rst_n) ch_valid |-> chunk_bytes != '0)
  else begin
    lgz_check_pkg::fail();
    $error("burst of zero bytes");
  end

  a_block_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ch_valid && !chunk_last |-> {1'b0, next_addr[8:0]} + chunk_bytes == 10'd512)
  else begin
    lgz_check_pkg::fail();
    $error("burst at %h stops before its 512-byte boundary", next_addr);
  end

  a_last_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ch_valid && chunk_last |-> {22'd0, chunk_bytes} == remain)
  else begin
    lgz_check_pkg::fail();
    $error("last burst of %0d bytes leaves %0d", chunk_bytes, remain);
  end

  // Reservation, translation and hold of each burst
  a_reserve_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(reserve && held) && !(unreserve && !held) && !(lk_req && !held) &&
                   !(ch_valid && !held))
  else begin
    lgz_check_pkg::fail();
    $error("reservation taken twice, released unheld, or missing at a lookup or burst");
  end

  a_burst_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ch_valid |-> hit_open && (ch_addr[63:12] == hit_ppn) && (ch_entry == hit_entry))
  else begin
    lgz_check_pkg::fail();
    $error("burst at %h without the HIT answer of its lookup", ch_addr);
  end

  a_burst_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ch_valid && !ch_ready |=> ch_valid && $stable(
      {ch_addr, ch_len, ch_entry, ch_pasid, ch_priv}
  ))
  else begin
    lgz_check_pkg::fail();
    $error("burst dropped or changed before it was taken");
  end

  // A stream in a page wait holds no translation and issues nothing; it
  // resumes at the burst that faulted
  logic [63:0] fault_addr_seen;
  logic resumed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) resumed <= 1'b0;
    else if (state == W_ALLOC || state == W_PAGE) resumed <= 1'b1;
    else if ((ch_valid && ch_ready) || !busy) resumed <= 1'b0;
  end

  always @(posedge clk) begin
    if (state == W_ALLOC || state == W_PAGE) fault_addr_seen <= next_addr;
  end

  a_wait_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == W_ALLOC || state == W_PAGE) |-> !hit_open && !lookup_open)
  else begin
    lgz_check_pkg::fail();
    $error("stream holds a translation or a lookup while it waits for a page");
  end

  a_wait_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == W_ALLOC || state == W_PAGE) |-> !ch_valid && !lk_req)
  else begin
    lgz_check_pkg::fail();
    $error("stream issues or looks up while it waits for a page");
  end

  a_resume_same :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ch_valid && resumed |-> next_addr == fault_addr_seen)
  else begin
    lgz_check_pkg::fail();
    $error("stream resumed at %h, its fault was at %h", next_addr, fault_addr_seen);
  end

  a_wait_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state == W_ALLOC || state == W_PAGE) |-> pr_wait)
  else begin
    lgz_check_pkg::fail();
    $error("pr_wait low while the stream waits for a page");
  end

  a_req_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) pr_req |-> state == W_ALLOC)
  else begin
    lgz_check_pkg::fail();
    $error("page request outside the wait for allocation");
  end

endmodule

bind lgz_dma_walk lgz_dma_walk_chk u_walk_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .stop           (stop),
    .reserve_ok     (reserve_ok),
    .reserve        (reserve),
    .unreserve      (unreserve),
    .lk_req         (lk_req),
    .lk_grant       (lk_grant),
    .res_valid      (res_valid),
    .res_kind       (res_kind),
    .res_ppn        (res_ppn),
    .res_entry      (res_entry),
    .res_slot       (res_slot),
    .wake_cpl_valid (wake_cpl_valid),
    .wake_cpl_slot  (wake_cpl_slot),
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
    .state          (state),
    .next_addr      (next_addr),
    .chunk_bytes    (chunk_bytes),
    .chunk_last     (chunk_last),
    .remain         (remain),
    .pr_req         (pr_req),
    .pr_grant       (pr_grant),
    .pr_rsp_valid   (pr_rsp_valid),
    .pr_wait        (pr_wait)
);

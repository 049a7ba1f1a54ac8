// DMA write stream

module lgz_dma_wr (
    clk,
    rst_n,
    live,
    cmd_valid,
    cmd_ready,
    cmd_pasid,
    cmd_priv,
    cmd_addr,
    cmd_len,
    cmd_block,
    wr_valid,
    wr_ready,
    wr_data,
    done_valid,
    done_status,
    done_bytes,
    done_addr,
    cancel,
    pr_wait,
    done_pr,
    lk_req,
    lk_pasid,
    lk_priv,
    lk_vpn,
    lk_force,
    lk_grant,
    res_valid,
    res_kind,
    res_ppn,
    res_entry,
    res_slot,
    wake_cpl_valid,
    wake_cpl_slot,
    wake_cpl_fault,
    wake_inst_valid,
    wake_inst_slot,
    aw_req,
    aw_addr,
    aw_len,
    aw_pasid,
    aw_priv,
    aw_grant,
    w_valid,
    w_data,
    w_strb,
    w_pop,
    b_valid,
    b_error,
    ret_entry,
    pr_req,
    pr_grant,
    pr_rsp_valid,
    pr_rsp_code
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;
  input wire live;
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [PASID_W-1:0] cmd_pasid;
  input wire cmd_priv;
  input wire [ADDR_W-1:0] cmd_addr;
  input wire [LEN_W-1:0] cmd_len;
  input wire cmd_block;
  input wire wr_valid;
  output wire wr_ready;
  input wire [BEAT_W-1:0] wr_data;
  output reg done_valid;
  output reg [DMA_STATUS_W-1:0] done_status;
  output reg [LEN_W-1:0] done_bytes;
  output reg [ADDR_W-1:0] done_addr;
  input wire cancel;
  output wire pr_wait;
  output reg [PR_OUT_W-1:0] done_pr;
  output wire lk_req;
  output wire [PASID_W-1:0] lk_pasid;
  output wire lk_priv;
  output wire [VPN_W-1:0] lk_vpn;
  output wire lk_force;
  input wire lk_grant;
  input wire res_valid;
  input wire [XL_KIND_W-1:0] res_kind;
  input wire [VPN_W-1:0] res_ppn;
  input wire [ATC_ENTRY_W-1:0] res_entry;
  input wire [XTAG_W-1:0] res_slot;
  input wire wake_cpl_valid;
  input wire [XTAG_W-1:0] wake_cpl_slot;
  input wire wake_cpl_fault;
  input wire wake_inst_valid;
  input wire [XTAG_W-1:0] wake_inst_slot;
  output wire aw_req;
  output wire [ADDR_W-1:0] aw_addr;
  output wire [AXI_LEN_W-1:0] aw_len;
  output wire [PASID_W-1:0] aw_pasid;
  output wire aw_priv;
  input wire aw_grant;
  output wire w_valid;
  output wire [BEAT_W-1:0] w_data;
  output wire [STRB_W-1:0] w_strb;
  input wire w_pop;
  input wire b_valid;
  input wire b_error;
  output wire [ATC_ENTRY_W-1:0] ret_entry;
  output wire pr_req;
  input wire pr_grant;
  input wire pr_rsp_valid;
  input wire [PR_CODE_W-1:0] pr_rsp_code;

  localparam COUNT_W = LEN_W - BEAT_OFF_W + 1;
  localparam HELD_W = WBUF_ADDR_W + 2;

  reg active;
  reg [2:0] sizing;
  // Only the beat bits of the two rounded sums are needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEN_W/2:0] beat_low;
  reg [LEN_W/2:0] memory_low;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [LEN_W/2:0] beat_high;
  reg [LEN_W/2:0] memory_high;
  reg cancel_seen;
  reg bus_error;
  reg [BEAT_OFF_W-1:0] shift;
  reg [BEAT_OFF_W-1:0] end_offset;
  reg [LEN_W-1:0] length;
  wire [COUNT_W-1:0] in_total;
  wire [COUNT_W-1:0] mem_total;
  reg [COUNT_W-1:0] in_count;
  reg [COUNT_W-1:0] mem_count;
  reg [BEAT_W-1:0] prev_beat;
  reg [HELD_W-1:0] uncommitted;
  reg [HELD_W-1:0] unsent;

  wire cmd_take;
  wire walk_busy;
  wire walk_fault;
  wire [ADDR_W-1:0] walk_fault_addr;
  wire [LEN_W-1:0] walk_fault_bytes;
  wire [PR_OUT_W-1:0] walk_fault_pr;
  wire [BEATS_W-1:0] next_beats;
  wire reserve;
  wire unreserve;
  wire [ATC_ENTRY_W-1:0] ch_entry;
  wire stop;
  wire discard;

  wire buf_in_ready;
  wire buf_valid;
  wire buf_pop;
  wire [BEAT_W+STRB_W-1:0] buf_data;
  wire [WBUF_ADDR_W+1:0] buf_count;
  wire track_valid;
  wire in_open;
  wire flush;
  wire take;
  wire push;
  wire drain;
  wire first_beat;
  wire last_beat;
  wire [STRB_W-1:0] strobe;
  // The lower half of the funnel holds bytes of the previous memory beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*BEAT_W-1:0] funnel;
  /* verilator lint_on UNUSEDSIGNAL */
  wire finish;

  // Take a command even while cancel is high, because a client may cancel the
  // job whose command it still offers. The stream then ends with CANCELLED
  // before its first lookup.
  assign cmd_ready = live && !active && !walk_busy;
  assign cmd_take = cmd_valid && cmd_ready;
  assign in_total = {beat_high, beat_low[LEN_W/2-1:BEAT_OFF_W]};
  assign mem_total = {memory_high, memory_low[LEN_W/2-1:BEAT_OFF_W]};

  assign stop = bus_error || cancel_seen || (active && cancel);
  assign discard = walk_fault || bus_error || cancel_seen;

  // Buffered beats are only promised to a burst once all of its beats are
  // in, so a translation held by a burst never waits on the client.
  lgz_dma_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_take),
      .start_pasid    (cmd_pasid),
      .start_priv     (cmd_priv),
      .start_addr     (cmd_addr),
      .start_len      (cmd_len),
      .start_block    (cmd_block),
      .stop           (stop),
      .next_beats     (next_beats),
      .reserve_ok     (uncommitted >= {{(HELD_W - BEATS_W) {1'b0}}, next_beats}),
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
      .ch_valid       (aw_req),
      .ch_ready       (aw_grant),
      .ch_addr        (aw_addr),
      .ch_len         (aw_len),
      .ch_entry       (ch_entry),
      .ch_pasid       (aw_pasid),
      .ch_priv        (aw_priv),
      .busy           (walk_busy),
      .fault          (walk_fault),
      .fault_addr     (walk_fault_addr),
      .fault_bytes    (walk_fault_bytes),
      .fault_pr       (walk_fault_pr),
      .pr_req         (pr_req),
      .pr_grant       (pr_grant),
      .pr_rsp_valid   (pr_rsp_valid),
      .pr_rsp_code    (pr_rsp_code),
      .pr_wait        (pr_wait)
  );

  // Shift stream beats into memory beats
  assign in_open = active && (sizing == 3'b000) && (in_count != in_total);
  assign flush = active && (sizing == 3'b000) && !discard && !in_open && (mem_count != mem_total);
  assign wr_ready = in_open && (discard || (buf_in_ready && !flush));
  assign take = wr_valid && wr_ready;
  assign push = (take && !discard) || (flush && buf_in_ready);
  assign funnel = flush ? {{BEAT_W{1'b0}}, prev_beat} << {shift, 3'b000} :
      {wr_data, prev_beat} << {shift, 3'b000};

  // Mark the bytes of the stream
  assign first_beat = (mem_count == {COUNT_W{1'b0}});
  assign last_beat = (mem_count == mem_total - 1'b1);
  assign strobe = (first_beat ? ({STRB_W{1'b1}} << shift) : {STRB_W{1'b1}}) &
      ((last_beat && (end_offset != {BEAT_OFF_W{1'b0}})) ? ~({STRB_W{1'b1}} << end_offset) :
       {STRB_W{1'b1}});

  lgz_dma_buf #(
      .WIDTH (BEAT_W + STRB_W),
      .DEPTH (WBUF_DEPTH),
      .ADDR_W(WBUF_ADDR_W)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (buf_in_ready),
      .in_data  ({strobe, funnel[2*BEAT_W-1:BEAT_W]}),
      .out_valid(buf_valid),
      .out_ready(buf_pop),
      .out_data (buf_data),
      .count    (buf_count)
  );

  // Send issued beats and drop the rest after a stop
  assign w_valid = buf_valid && (unsent != {HELD_W{1'b0}});
  assign w_data  = buf_data[BEAT_W-1:0];
  assign w_strb  = buf_data[BEAT_W+STRB_W-1:BEAT_W];
  assign drain   = discard && !walk_busy && (unsent == {HELD_W{1'b0}});
  assign buf_pop = buf_valid && (w_pop || drain);

  /* verilator lint_off PINCONNECTEMPTY */
  // Space is guaranteed by the outstanding-write limit
  lgz_fifo #(
      .WIDTH (ATC_ENTRY_W),
      .DEPTH (WR_TRACK_DEPTH),
      .ADDR_W(WR_TRACK_ADDR_W)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_grant),
      .in_ready (),
      .in_data  (ch_entry),
      .out_valid(track_valid),
      .out_ready(b_valid),
      .out_data (ret_entry),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // End the stream after its last response
  assign finish = active && (sizing == 3'b000) && !walk_busy && !track_valid && (unsent == {HELD_W{1'b0}}) &&
      (buf_count == {(WBUF_ADDR_W + 2) {1'b0}}) && !flush && (!in_open || cancel_seen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cancel_seen <= 1'b0;
      bus_error <= 1'b0;
      in_count <= {COUNT_W{1'b0}};
      mem_count <= {COUNT_W{1'b0}};
      uncommitted <= {HELD_W{1'b0}};
      unsent <= {HELD_W{1'b0}};
      done_valid <= 1'b0;
      done_status <= DMA_OK;
      done_pr <= PR_OUT_NONE;
      sizing <= 3'b000;
    end else begin
      done_valid <= finish;
      sizing <= {sizing[1:0], cmd_take};
      if (cmd_take) begin
        active <= 1'b1;
        cancel_seen <= cancel;
        bus_error <= 1'b0;
        in_count <= {COUNT_W{1'b0}};
        mem_count <= {COUNT_W{1'b0}};
      end else begin
        if (active && cancel) cancel_seen <= 1'b1;
        if (b_valid && b_error) bus_error <= 1'b1;
        if (take) in_count <= in_count + 1'b1;
        if (push) mem_count <= mem_count + 1'b1;
        if (finish) active <= 1'b0;
      end
      uncommitted <= uncommitted + {{(HELD_W - 1) {1'b0}}, push}
          - (reserve ? {{(HELD_W - BEATS_W) {1'b0}}, next_beats} : {HELD_W{1'b0}})
          + (unreserve ? {{(HELD_W - BEATS_W) {1'b0}}, next_beats} : {HELD_W{1'b0}})
          - {{(HELD_W - 1) {1'b0}}, (buf_pop && drain)};
      unsent <= unsent
          + (aw_grant ? {{(HELD_W - BEATS_W) {1'b0}}, next_beats} : {HELD_W{1'b0}})
          - {{(HELD_W - 1) {1'b0}}, (buf_pop && !drain)};
      if (finish) begin
        if (walk_fault) done_status <= DMA_FAULT;
        else if (bus_error) done_status <= DMA_BUS_ERROR;
        else if (cancel_seen) done_status <= DMA_CANCELLED;
        else done_status <= DMA_OK;
        done_pr <= walk_fault ? walk_fault_pr : PR_OUT_NONE;
      end
    end
  end

  // Keep the stream and its report
  always @(posedge clk) begin
    if (cmd_take) begin
      shift <= cmd_addr[BEAT_OFF_W-1:0];
      length <= cmd_len;
      prev_beat <= {BEAT_W{1'b0}};
    end else if (take) begin
      prev_beat <= wr_data;
    end

    // Size the stream over two cycles, off the client's input path
    if (sizing[0]) begin
      end_offset <= shift + length[BEAT_OFF_W-1:0];
      beat_low <= {1'b0, length[LEN_W/2-1:0]} + {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, {BEAT_OFF_W{1'b1}}};
      memory_low <= {1'b0, length[LEN_W/2-1:0]} + {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, shift} +
          {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, {BEAT_OFF_W{1'b1}}};
    end
    if (sizing[1]) begin
      beat_high   <= {1'b0, length[LEN_W-1:LEN_W/2]} + {{(LEN_W / 2) {1'b0}}, beat_low[LEN_W/2]};
      memory_high <= {1'b0, length[LEN_W-1:LEN_W/2]} + {{(LEN_W / 2) {1'b0}}, memory_low[LEN_W/2]};
    end
    if (finish) begin
      done_bytes <= walk_fault ? walk_fault_bytes : (bus_error || cancel_seen) ? {LEN_W{1'b0}} : length;
      done_addr <= walk_fault ? walk_fault_addr : {ADDR_W{1'b0}};
    end
  end

endmodule

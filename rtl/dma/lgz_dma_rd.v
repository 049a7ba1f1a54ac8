// DMA read stream

module lgz_dma_rd (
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
    rd_valid,
    rd_ready,
    rd_data,
    rd_last,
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
    ar_req,
    ar_addr,
    ar_len,
    ar_pasid,
    ar_priv,
    ar_grant,
    r_valid,
    r_data,
    r_error,
    r_last,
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
  output wire rd_valid;
  input wire rd_ready;
  output wire [BEAT_W-1:0] rd_data;
  output wire rd_last;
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
  output wire ar_req;
  output wire [ADDR_W-1:0] ar_addr;
  output wire [AXI_LEN_W-1:0] ar_len;
  output wire [PASID_W-1:0] ar_pasid;
  output wire ar_priv;
  input wire ar_grant;
  input wire r_valid;
  input wire [BEAT_W-1:0] r_data;
  input wire r_error;
  input wire r_last;
  output wire [ATC_ENTRY_W-1:0] ret_entry;
  output wire pr_req;
  input wire pr_grant;
  input wire pr_rsp_valid;
  input wire [PR_CODE_W-1:0] pr_rsp_code;

  localparam COUNT_W = LEN_W - BEAT_OFF_W + 1;
  localparam [LAND_ADDR_W:0] LAND_FULL = LAND_DEPTH[LAND_ADDR_W:0];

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
  reg [LEN_W-1:0] length;
  wire [COUNT_W-1:0] out_total;
  wire [COUNT_W-1:0] mem_total;
  reg [COUNT_W-1:0] out_count;
  reg [COUNT_W-1:0] mem_count;
  reg have_prev;
  reg [BEAT_W-1:0] prev_beat;
  reg [LAND_ADDR_W:0] land_free;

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

  wire land_valid;
  wire [BEAT_W-1:0] land_data;
  wire land_pop;
  wire [LAND_ADDR_W+1:0] land_count;

  wire track_valid;

  wire out_ready;
  wire out_valid;
  wire [BEAT_W:0] out_data;
  wire out_pop;
  wire [1:0] out_count_fifo;
  wire flush;
  wire emit;
  wire emit_last;
  // The upper half of the funnel holds bytes of the next stream beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*BEAT_W-1:0] funnel;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEAT_W-1:0] emit_data;
  wire [STRB_W-1:0] keep;
  wire [BEAT_W-1:0] keep_bits;
  wire delivered;
  wire quiet;
  wire finish;

  genvar b;

  // Take a command even while cancel is high, because a client may cancel the
  // job whose command it still offers. The stream then ends with CANCELLED
  // before its first lookup.
  assign cmd_ready = live && !active && !walk_busy;
  assign cmd_take = cmd_valid && cmd_ready;
  assign out_total = {beat_high, beat_low[LEN_W/2-1:BEAT_OFF_W]};
  assign mem_total = {memory_high, memory_low[LEN_W/2-1:BEAT_OFF_W]};

  assign stop = bus_error || cancel_seen || (active && cancel);
  assign discard = walk_fault || bus_error || cancel_seen;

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
      .reserve_ok     (land_free >= {{(LAND_ADDR_W + 1 - BEATS_W) {1'b0}}, next_beats}),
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
      .ch_valid       (ar_req),
      .ch_ready       (ar_grant),
      .ch_addr        (ar_addr),
      .ch_len         (ar_len),
      .ch_entry       (ch_entry),
      .ch_pasid       (ar_pasid),
      .ch_priv        (ar_priv),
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

  // Track bursts for their retire notices
  /* verilator lint_off PINCONNECTEMPTY */
  // Space is guaranteed by the outstanding-read limit
  lgz_fifo #(
      .WIDTH (ATC_ENTRY_W),
      .DEPTH (RD_TRACK_DEPTH),
      .ADDR_W(RD_TRACK_ADDR_W)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_grant),
      .in_ready (),
      .in_data  (ch_entry),
      .out_valid(track_valid),
      .out_ready(r_valid && r_last),
      .out_data (ret_entry),
      .count    ()
  );

  // Land read data in reserved space
  lgz_dma_buf #(
      .WIDTH (BEAT_W),
      .DEPTH (LAND_DEPTH),
      .ADDR_W(LAND_ADDR_W)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_valid),
      .in_ready (),
      .in_data  (r_data),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data (land_data),
      .count    (land_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Shift memory beats into stream beats
  assign flush = active && !discard && have_prev && (mem_count == mem_total) &&
      (out_count != out_total);
  assign land_pop = land_valid && (discard || (out_ready && !flush));
  assign emit = (flush && out_ready) ||
      (land_pop && !discard && ((shift == {BEAT_OFF_W{1'b0}}) || have_prev));
  assign emit_last = (out_count == out_total - 1'b1);
  assign funnel = flush ? {{BEAT_W{1'b0}}, prev_beat} >> {shift, 3'b000} :
      {land_data, (shift == {BEAT_OFF_W{1'b0}}) ? land_data : prev_beat} >> {shift, 3'b000};

  // Clear the bytes past the end of the stream
  assign keep = (emit_last && (length[BEAT_OFF_W-1:0] != {BEAT_OFF_W{1'b0}})) ?
      ~({STRB_W{1'b1}} << length[BEAT_OFF_W-1:0]) : {STRB_W{1'b1}};
  generate
    for (b = 0; b < STRB_W; b = b + 1) begin : g_keep
      assign keep_bits[8*b+:8] = {8{keep[b]}};
    end
  endgenerate
  assign emit_data = funnel[BEAT_W-1:0] & keep_bits;

  lgz_fifo #(
      .WIDTH (BEAT_W + 1),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (out_ready),
      .in_data  ({emit_last, emit_data}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_data),
      .count    (out_count_fifo)
  );

  // Drop undelivered beats of a cancelled stream
  assign rd_valid = out_valid && !cancel_seen && !(active && cancel);
  assign rd_data = out_data[BEAT_W-1:0];
  assign rd_last = out_data[BEAT_W];
  assign out_pop = out_valid && (rd_ready || cancel_seen || (active && cancel));

  // End the stream
  assign delivered = (out_count == out_total) && (out_count_fifo == 2'd0);
  assign quiet = !walk_busy && !track_valid && (land_count == {(LAND_ADDR_W + 2) {1'b0}}) &&
      (out_count_fifo == 2'd0);
  assign finish = active && (sizing == 3'b000) && quiet && (delivered || discard);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      cancel_seen <= 1'b0;
      bus_error <= 1'b0;
      land_free <= LAND_FULL;
      done_valid <= 1'b0;
      done_status <= DMA_OK;
      done_pr <= PR_OUT_NONE;
      sizing <= 3'b000;
      out_count <= {COUNT_W{1'b0}};
      mem_count <= {COUNT_W{1'b0}};
      have_prev <= 1'b0;
    end else begin
      done_valid <= finish;
      sizing <= {sizing[1:0], cmd_take};
      if (cmd_take) begin
        active <= 1'b1;
        cancel_seen <= cancel;
        bus_error <= 1'b0;
        out_count <= {COUNT_W{1'b0}};
        mem_count <= {COUNT_W{1'b0}};
        have_prev <= 1'b0;
      end else begin
        if (active && cancel) cancel_seen <= 1'b1;
        if (r_valid && r_error) bus_error <= 1'b1;
        if (emit) out_count <= out_count + 1'b1;
        if (land_pop) mem_count <= mem_count + 1'b1;
        if (flush && out_ready) have_prev <= 1'b0;
        else if (land_pop && !discard && (shift != {BEAT_OFF_W{1'b0}})) have_prev <= 1'b1;
        if (finish) active <= 1'b0;
      end
      land_free <= land_free
          - (reserve ? {{(LAND_ADDR_W + 1 - BEATS_W) {1'b0}}, next_beats} : {(LAND_ADDR_W + 1) {1'b0}})
          + (unreserve ? {{(LAND_ADDR_W + 1 - BEATS_W) {1'b0}}, next_beats} : {(LAND_ADDR_W + 1) {1'b0}})
          + {{LAND_ADDR_W{1'b0}}, land_pop};
      if (finish) begin
        if (delivered && !discard) done_status <= DMA_OK;
        else if (walk_fault) done_status <= DMA_FAULT;
        else if (bus_error) done_status <= DMA_BUS_ERROR;
        else done_status <= DMA_CANCELLED;
        done_pr <= (!(delivered && !discard) && walk_fault) ? walk_fault_pr : PR_OUT_NONE;
      end
    end
  end

  // Keep the stream and its report
  always @(posedge clk) begin
    if (cmd_take) begin
      shift  <= cmd_addr[BEAT_OFF_W-1:0];
      length <= cmd_len;
    end

    // Size the stream over two cycles, off the client's input path
    if (sizing[0]) begin
      beat_low <= {1'b0, length[LEN_W/2-1:0]} + {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, {BEAT_OFF_W{1'b1}}};
      memory_low <= {1'b0, length[LEN_W/2-1:0]} + {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, shift} +
          {{(LEN_W / 2 + 1 - BEAT_OFF_W) {1'b0}}, {BEAT_OFF_W{1'b1}}};
    end
    if (sizing[1]) begin
      beat_high   <= {1'b0, length[LEN_W-1:LEN_W/2]} + {{(LEN_W / 2) {1'b0}}, beat_low[LEN_W/2]};
      memory_high <= {1'b0, length[LEN_W-1:LEN_W/2]} + {{(LEN_W / 2) {1'b0}}, memory_low[LEN_W/2]};
    end
    if (land_pop && !discard) prev_beat <= land_data;
    if (finish) begin
      done_bytes <= (delivered && !discard) ? length : walk_fault ? walk_fault_bytes : {LEN_W{1'b0}};
      done_addr <= (!(delivered && !discard) && walk_fault) ? walk_fault_addr : {ADDR_W{1'b0}};
    end
  end

endmodule

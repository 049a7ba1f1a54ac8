// Burst walker with translation

module lgz_dma_walk (
    clk,
    rst_n,
    start,
    start_pasid,
    start_priv,
    start_addr,
    start_len,
    start_block,
    stop,
    next_beats,
    reserve_ok,
    reserve,
    unreserve,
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
    ch_valid,
    ch_ready,
    ch_addr,
    ch_len,
    ch_entry,
    ch_pasid,
    ch_priv,
    busy,
    fault,
    fault_addr,
    fault_bytes,
    fault_pr,
    pr_req,
    pr_grant,
    pr_rsp_valid,
    pr_rsp_code,
    pr_wait
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [PASID_W-1:0] start_pasid;
  input wire start_priv;
  input wire [ADDR_W-1:0] start_addr;
  input wire [LEN_W-1:0] start_len;
  input wire start_block;
  input wire stop;
  output reg [BEATS_W-1:0] next_beats;
  input wire reserve_ok;
  output wire reserve;
  output wire unreserve;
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
  output wire ch_valid;
  input wire ch_ready;
  output wire [ADDR_W-1:0] ch_addr;
  output wire [AXI_LEN_W-1:0] ch_len;
  output reg [ATC_ENTRY_W-1:0] ch_entry;
  output reg [PASID_W-1:0] ch_pasid;
  output reg ch_priv;
  output wire busy;
  output reg fault;
  output reg [ADDR_W-1:0] fault_addr;
  output reg [LEN_W-1:0] fault_bytes;
  output reg [PR_OUT_W-1:0] fault_pr;
  output wire pr_req;
  input wire pr_grant;
  input wire pr_rsp_valid;
  input wire [PR_CODE_W-1:0] pr_rsp_code;
  output wire pr_wait;

  localparam [BURST_OFF_W:0] BURST_ROOM = BURST_BYTES[BURST_OFF_W:0];

  reg [WALK_STATE_W-1:0] state;
  reg [ADDR_W-1:0] first_addr;
  reg [VPN_W-1:0] next_page;
  reg [VPN_W-1:0] page_after;
  reg [VPN_W/2:0] low_after;
  reg [VPN_W/2-1:0] high_after;
  reg [PAGE_OFF_W-1:0] next_offset;
  wire [ADDR_W-1:0] next_addr;
  wire [PAGE_OFF_W:0] offset_sum;
  reg [LEN_W-1:0] remain;
  reg [LEN_W-1:0] offset;
  reg [LEN_W-1:0] remain_after;
  reg [LEN_W-1:0] offset_after;
  reg [LEN_W-1:0] page_start_offset;
  reg [PAGE_OFF_W:0] page_start_low;
  reg [BURST_OFF_W:0] chunk_bytes;
  reg chunk_last;
  reg [VPN_W-1:0] chunk_ppn;
  reg [XTAG_W-1:0] sleep_slot;
  reg block;
  reg forced;
  reg retried;

  wire [BURST_OFF_W:0] room;
  wire fits;
  wire [BURST_OFF_W:0] calc_bytes;
  // Only the beat bits of the burst's last byte are needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BURST_OFF_W-1:0] calc_end;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BEATS_W-1:0] calc_beats;
  wire same_page;
  wire wake_retry;
  wire wake_fault;
  wire take_fault;
  wire pend_fault;
  wire sleep_fault;
  wire recover;
  wire rsp_success;
  wire rsp_end;

  assign next_addr = {next_page, next_offset};
  assign offset_sum = {1'b0, next_offset} + {{(PAGE_OFF_W - BURST_OFF_W) {1'b0}}, chunk_bytes};

  // Size the next burst within its 512-byte block
  assign room = BURST_ROOM - {1'b0, next_addr[BURST_OFF_W-1:0]};
  assign fits = (remain[LEN_W-1:BURST_OFF_W+1] == {(LEN_W - BURST_OFF_W - 1) {1'b0}}) &&
      (remain[BURST_OFF_W:0] <= room);
  assign calc_bytes = fits ? remain[BURST_OFF_W:0] : room;
  assign calc_end = next_addr[BURST_OFF_W-1:0] + calc_bytes[BURST_OFF_W-1:0] - 1'b1;
  assign calc_beats = {1'b0, calc_end[BURST_OFF_W-1:BEAT_OFF_W]} -
      {1'b0, next_addr[BURST_OFF_W-1:BEAT_OFF_W]} + 1'b1;

  assign lk_req = (state == W_ASK) && !stop;
  assign lk_pasid = ch_pasid;
  assign lk_priv = ch_priv;
  assign lk_vpn = next_addr[ADDR_W-1:PAGE_OFF_W];
  assign lk_force = forced;

  assign reserve = (state == W_RESV) && !stop && reserve_ok;
  assign unreserve = ((state == W_ASK) && stop) ||
      ((state == W_SLEEP) && (stop || wake_fault) && !recover) ||
      ((state == W_PEND) && res_valid && (res_kind != XL_HIT) &&
       ((res_kind == XL_FAULT) || stop) && !recover) ||
      ((state == W_ALLOC) && stop) || rsp_end;

  assign ch_valid = (state == W_OUT);
  assign ch_addr = {chunk_ppn, next_addr[PAGE_OFF_W-1:BEAT_OFF_W], {BEAT_OFF_W{1'b0}}};
  assign ch_len = {{(AXI_LEN_W - BEATS_W) {1'b0}}, next_beats - 1'b1};
  assign busy = (state != W_IDLE) && (state != W_END);

  assign wake_retry = (wake_cpl_valid && (wake_cpl_slot == sleep_slot) && !wake_cpl_fault) ||
      (wake_inst_valid && (wake_inst_slot == sleep_slot));
  assign wake_fault = wake_cpl_valid && (wake_cpl_slot == sleep_slot) && wake_cpl_fault;
  // Wait for a page at the first fault of a blocking stream's burst
  // A blocking stream that is stopping ends at a fault with its stop status,
  // as it would in its wait for allocation.
  assign pend_fault = (state == W_PEND) && res_valid && (res_kind == XL_FAULT);
  assign sleep_fault = (state == W_SLEEP) && wake_fault;
  assign recover = (pend_fault || sleep_fault) && block && !retried && !stop;
  assign rsp_success = (pr_rsp_code == PR_SUCCESS);
  assign rsp_end = (state == W_PAGE) && pr_rsp_valid && (!rsp_success || stop);
  assign take_fault = (pend_fault && !(block && stop) && !recover) ||
      (sleep_fault && !stop && !recover) || (rsp_end && !stop);

  assign pr_req = (state == W_ALLOC) && !stop;
  assign pr_wait = (state == W_ALLOC) || (state == W_PAGE) || (retried && busy);

  // The fault names the first stream byte in the denied 4 KB page
  assign same_page = (next_addr[ADDR_W-1:PAGE_OFF_W] == first_addr[ADDR_W-1:PAGE_OFF_W]);

  // Walk the stream
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= W_IDLE;
      fault <= 1'b0;
      fault_pr <= PR_OUT_NONE;
      block <= 1'b0;
      forced <= 1'b0;
      retried <= 1'b0;
    end else begin
      case (state)
        W_IDLE, W_END: begin
          if (start) begin
            state <= W_CALC;
            fault <= 1'b0;
            fault_pr <= PR_OUT_NONE;
            block <= start_block;
            forced <= 1'b0;
            retried <= 1'b0;
          end
        end
        W_CALC: state <= W_RESV;
        W_RESV: begin
          if (stop) state <= W_END;
          else if (reserve_ok) state <= W_ASK;
        end
        W_ASK: begin
          if (stop) state <= W_END;
          else if (lk_grant) state <= W_PEND;
        end
        W_PEND: begin
          if (res_valid) begin
            case (res_kind)
              XL_HIT:   state <= W_OUT;
              XL_WAIT:  state <= stop ? W_END : W_SLEEP;
              XL_RETRY: state <= stop ? W_END : W_ASK;
              default:  state <= recover ? W_ALLOC : W_END;
            endcase
          end
        end
        W_SLEEP: begin
          if (recover) state <= W_ALLOC;
          else if (stop || wake_fault) state <= W_END;
          else if (wake_retry) state <= W_ASK;
        end
        W_ALLOC: begin
          if (stop) state <= W_END;
          else if (pr_grant) state <= W_PAGE;
        end
        W_PAGE: begin
          if (pr_rsp_valid) state <= rsp_end ? W_END : W_ASK;
        end
        default: begin
          if (ch_ready) state <= chunk_last ? W_END : W_CALC;
        end
      endcase
      if (take_fault) begin
        fault <= 1'b1;
        if (rsp_end) fault_pr <= (pr_rsp_code == PR_INVALID) ? PR_OUT_INVALID : PR_OUT_FAILURE;
        else if (retried) fault_pr <= PR_OUT_DENIED;
      end

      // Force the first lookup after SUCCESS, and allow one request per fault
      if ((state == W_PAGE) && pr_rsp_valid && !rsp_end) begin
        forced  <= 1'b1;
        retried <= 1'b1;
      end
      if ((state == W_PEND) && res_valid && (res_kind != XL_RETRY)) forced <= 1'b0;
      if ((state == W_OUT) && ch_ready) retried <= 1'b0;
    end
  end

  // Track the stream position
  always @(posedge clk) begin
    if (start && ((state == W_IDLE) || (state == W_END))) begin
      ch_pasid <= start_pasid;
      ch_priv <= start_priv;
      first_addr <= start_addr;
      next_page <= start_addr[ADDR_W-1:PAGE_OFF_W];
      next_offset <= start_addr[PAGE_OFF_W-1:0];
      remain <= start_len;
      offset <= {LEN_W{1'b0}};
    end else if ((state == W_OUT) && ch_ready) begin
      next_offset <= offset_sum[PAGE_OFF_W-1:0];
      if (offset_sum[PAGE_OFF_W]) next_page <= page_after;
      remain <= remain_after;
      offset <= offset_after;
    end
    // Keep the next page number ready in two halves over two cycles, since a
    // burst never follows its predecessor within four cycles
    low_after <= {1'b0, next_page[VPN_W/2-1:0]} + 1'b1;
    high_after <= next_page[VPN_W-1:VPN_W/2] + 1'b1;
    page_after <= {
      low_after[VPN_W/2] ? high_after : next_page[VPN_W-1:VPN_W/2], low_after[VPN_W/2-1:0]
    };
    // Prepare the next position while the burst is translated
    if (state == W_RESV) begin
      remain_after <= remain - {{(LEN_W - BURST_OFF_W - 1) {1'b0}}, chunk_bytes};
      offset_after <= offset + {{(LEN_W - BURST_OFF_W - 1) {1'b0}}, chunk_bytes};
      page_start_offset <= {
        offset[LEN_W-1:PAGE_OFF_W] - {{(LEN_W - PAGE_OFF_W - 1) {1'b0}}, page_start_low[PAGE_OFF_W]},
        page_start_low[PAGE_OFF_W-1:0]
      };
    end
    if (state == W_CALC) begin
      page_start_low <= {1'b0, offset[PAGE_OFF_W-1:0]} - {1'b0, next_offset};
      chunk_bytes <= calc_bytes;
      chunk_last <= fits;
      next_beats <= calc_beats;
    end
    if ((state == W_PEND) && res_valid) begin
      chunk_ppn  <= res_ppn;
      ch_entry   <= res_entry;
      sleep_slot <= res_slot;
    end
    if (take_fault) begin
      fault_addr  <= same_page ? first_addr : {next_addr[ADDR_W-1:PAGE_OFF_W], {PAGE_OFF_W{1'b0}}};
      fault_bytes <= same_page ? {LEN_W{1'b0}} : page_start_offset;
    end
  end

endmodule

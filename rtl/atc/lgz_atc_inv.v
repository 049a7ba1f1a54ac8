// Translation cache invalidation sequencer

module lgz_atc_inv (
    clk,
    rst_n,
    live,
    inv_req_valid,
    inv_req_ready,
    inv_req_tag,
    inv_req_pasid,
    inv_req_all,
    inv_req_vpn_first,
    inv_req_vpn_last,
    inv_cpl_valid,
    inv_cpl_ready,
    inv_cpl_tag,
    drained,
    inv_state,
    inv_pasid,
    inv_all,
    inv_first,
    inv_last
);
  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  localparam INV_STATE_W = 2;
  localparam [INV_STATE_W-1:0] INV_IDLE = 2'd0;
  localparam [INV_STATE_W-1:0] INV_APPLY = 2'd1;
  localparam [INV_STATE_W-1:0] INV_WAIT = 2'd2;
  localparam [INV_STATE_W-1:0] INV_CPL = 2'd3;

  localparam INV_FIFO_W = ITAG_W + PASID_W + 1 + 2 * VPN_W;

  input wire clk;
  input wire rst_n;
  input wire live;

  input wire inv_req_valid;
  output wire inv_req_ready;
  input wire [ITAG_W-1:0] inv_req_tag;
  input wire [PASID_W-1:0] inv_req_pasid;
  input wire inv_req_all;
  input wire [VPN_W-1:0] inv_req_vpn_first;
  input wire [VPN_W-1:0] inv_req_vpn_last;

  output reg inv_cpl_valid;
  input wire inv_cpl_ready;
  output reg [ITAG_W-1:0] inv_cpl_tag;

  input wire drained;
  output reg [INV_STATE_W-1:0] inv_state;
  output reg [PASID_W-1:0] inv_pasid;
  output reg inv_all;
  output reg [VPN_W-1:0] inv_first;
  output reg [VPN_W-1:0] inv_last;

  reg [ITAG_W-1:0] inv_tag;

  wire inv_fifo_in_ready;
  wire inv_fifo_out_valid;
  wire [INV_FIFO_W-1:0] inv_fifo_out_data;
  wire inv_fifo_pop;

  // Queue invalidation requests
  assign inv_req_ready = live && inv_fifo_in_ready;
  assign inv_fifo_pop  = (inv_state == INV_IDLE) && inv_fifo_out_valid;

  /* verilator lint_off PINCONNECTEMPTY */
  // The queue's fill count is not needed here
  lgz_fifo #(
      .WIDTH (INV_FIFO_W),
      .DEPTH (ATC_INV_DEPTH),
      .ADDR_W(ATC_INV_ADDR_W)
  ) u_inv_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inv_req_valid && live),
      .in_ready (inv_fifo_in_ready),
      .in_data  ({inv_req_tag, inv_req_pasid, inv_req_all, inv_req_vpn_first, inv_req_vpn_last}),
      .out_valid(inv_fifo_out_valid),
      .out_ready(inv_fifo_pop),
      .out_data (inv_fifo_out_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Run one invalidation at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_state <= INV_IDLE;
      inv_cpl_valid <= 1'b0;
      inv_cpl_tag <= {ITAG_W{1'b0}};
    end else begin
      case (inv_state)
        INV_IDLE:  if (inv_fifo_pop) inv_state <= INV_APPLY;
        INV_APPLY: inv_state <= INV_WAIT;
        INV_WAIT: begin
          if (drained) begin
            inv_state <= INV_CPL;
            inv_cpl_valid <= 1'b1;
            inv_cpl_tag <= inv_tag;
          end
        end
        default: begin
          if (inv_cpl_ready) begin
            inv_state <= INV_IDLE;
            inv_cpl_valid <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (inv_fifo_pop) begin
      {inv_tag, inv_pasid, inv_all, inv_first, inv_last} <= inv_fifo_out_data;
    end
  end

endmodule

// DMA lookup arbitration

module lgz_dma_lookup (
    clk,
    rst_n,
    req,
    req_pasid,
    req_priv,
    req_vpn,
    req_write,
    req_force,
    grant,
    lk_valid,
    lk_client,
    lk_pasid,
    lk_priv,
    lk_vpn,
    lk_write,
    lk_force
);
  parameter CLIENTS = 11;

  `include "lgz_params.vh"
  `include "lgz_mem.vh"

  input wire clk;
  input wire rst_n;
  input wire [CLIENTS-1:0] req;
  input wire [CLIENTS*PASID_W-1:0] req_pasid;
  input wire [CLIENTS-1:0] req_priv;
  input wire [CLIENTS*VPN_W-1:0] req_vpn;
  input wire [CLIENTS-1:0] req_write;
  input wire [CLIENTS-1:0] req_force;
  output wire [CLIENTS-1:0] grant;
  output reg lk_valid;
  output reg [CLIENT_W-1:0] lk_client;
  output reg [PASID_W-1:0] lk_pasid;
  output reg lk_priv;
  output reg [VPN_W-1:0] lk_vpn;
  output reg lk_write;
  output reg lk_force;

  reg [CLIENT_W-1:0] sel_client;
  reg [PASID_W-1:0] sel_pasid;
  reg sel_priv;
  reg [VPN_W-1:0] sel_vpn;

  integer i;

  // Grant one stream per cycle
  lgz_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (req),
      .grant (grant),
      .accept(|req)
  );

  // Select the winner's fields
  always @(*) begin
    sel_client = {CLIENT_W{1'b0}};
    sel_pasid = {PASID_W{1'b0}};
    sel_priv = 1'b0;
    sel_vpn = {VPN_W{1'b0}};
    for (i = 0; i < CLIENTS; i = i + 1) begin
      sel_client = sel_client | (i[CLIENT_W-1:0] & {CLIENT_W{grant[i]}});
      sel_pasid = sel_pasid | (req_pasid[i*PASID_W+:PASID_W] & {PASID_W{grant[i]}});
      sel_priv = sel_priv | (req_priv[i] & grant[i]);
      sel_vpn = sel_vpn | (req_vpn[i*VPN_W+:VPN_W] & {VPN_W{grant[i]}});
    end
  end

  // Register the lookup for the translation cache
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) lk_valid <= 1'b0;
    else lk_valid <= |req;
  end

  always @(posedge clk) begin
    lk_client <= sel_client;
    lk_pasid <= sel_pasid;
    lk_priv <= sel_priv;
    lk_vpn <= sel_vpn;
    lk_write <= |(grant & req_write);
    lk_force <= |(grant & req_force);
  end

endmodule

// Burst walker progress harness

module lgz_dma_walk_prop (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [19:0] start_pasid,
    input logic start_priv,
    input logic [63:0] start_addr,
    input logic [31:0] start_len,
    input logic stop,
    input logic res_fault,
    input logic [51:0] res_ppn,
    input logic [5:0] res_entry,
    input logic [2:0] res_slot,
    input logic wake_cpl_valid,
    input logic [2:0] wake_cpl_slot,
    input logic wake_cpl_fault,
    input logic wake_inst_valid,
    input logic [2:0] wake_inst_slot
);
  localparam logic [1:0] HIT = 2'd0;
  localparam logic [1:0] FAULT = 2'd3;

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
  logic started;
  logic asked;
  logic [3:0] since;
  logic [9:0] block_end;

  lgz_dma_walk u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_pasid    (start_pasid),
      .start_priv     (start_priv),
      .start_addr     (start_addr),
      .start_len      (start_len),
      .stop           (stop),
      .next_beats     (next_beats),
      .reserve_ok     (1'b1),
      .reserve        (reserve),
      .unreserve      (unreserve),
      .lk_req         (lk_req),
      .lk_pasid       (lk_pasid),
      .lk_priv        (lk_priv),
      .lk_vpn         (lk_vpn),
      .lk_grant       (1'b1),
      .res_valid      (res_valid),
      .res_kind       (res_fault ? FAULT : HIT),
      .res_ppn        (res_ppn),
      .res_entry      (res_entry),
      .res_slot       (res_slot),
      .wake_cpl_valid (wake_cpl_valid),
      .wake_cpl_slot  (wake_cpl_slot),
      .wake_cpl_fault (wake_cpl_fault),
      .wake_inst_valid(wake_inst_valid),
      .wake_inst_slot (wake_inst_slot),
      .ch_valid       (ch_valid),
      .ch_ready       (1'b1),
      .ch_addr        (ch_addr),
      .ch_len         (ch_len),
      .ch_entry       (ch_entry),
      .ch_pasid       (ch_pasid),
      .ch_priv        (ch_priv),
      .busy           (busy),
      .fault          (fault),
      .fault_addr     (fault_addr),
      .fault_bytes    (fault_bytes)
  );

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Start only walks of at least one byte, as the DMA clients do
  always @(*) if (started && rst_n) assume (!start || (start_len != '0));

  // Answer every lookup in the next cycle, with a hit or a fault
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) asked <= 1'b0;
    else asked <= lk_req;
  end

  assign res_valid = asked;

  // Count cycles of a busy walk since its start or its last burst
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since <= '0;
    else if (!busy || ch_valid) since <= '0;
    else since <= since + 1'b1;
  end

  assign block_end = {1'b0, u_walk.next_addr[8:0]} + {1'b0, u_walk.chunk_bytes};

  always @(*) begin
    if (started && rst_n) begin
      a_burst_bound : assert (since < 4'd5);
      a_burst_size : assert (!ch_valid || (u_walk.chunk_bytes != '0));
      a_block_fill : assert (!ch_valid || u_walk.chunk_last || (block_end == 10'd512));
      a_last_rest :
      assert (!ch_valid || !u_walk.chunk_last || ({22'd0, u_walk.chunk_bytes} == u_walk.remain));
    end
  end

  // Reach a walk of three bursts
  logic [1:0] bursts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bursts <= '0;
    else if (start && !busy) bursts <= '0;
    else if (ch_valid && (bursts != 2'd3)) bursts <= bursts + 1'b1;
  end

  always @(*) begin
    if (started && rst_n) c_three_bursts : cover (ch_valid && u_walk.chunk_last && (bursts == 2'd2));
  end

endmodule

// Descriptor slot free list

module lgz_sfq_free (
    clk,
    rst_n,
    alloc,
    alloc_valid,
    alloc_slot,
    release_valid,
    release_slot
);
  `include "lgz_params.vh"
  input wire clk;
  input wire rst_n;
  input wire alloc;
  output wire alloc_valid;
  output wire [SLOT_W-1:0] alloc_slot;
  input wire release_valid;
  input wire [SLOT_W-1:0] release_slot;

  localparam COUNT_W = SLOT_W + 1;
  localparam [COUNT_W-1:0] ALL_SLOTS = SLOT_NUM;
  localparam BUFFER_DEPTH = 4;
  localparam BUFFER_ADDR_W = 2;
  localparam [BUFFER_ADDR_W:0] BUFFER_LAST = BUFFER_DEPTH - 1;

  reg [COUNT_W-1:0] fresh;
  reg [SLOT_W-1:0] write_ptr;
  reg [SLOT_W-1:0] read_ptr;
  reg [COUNT_W-1:0] stored;
  reg read_pending;
  wire [SLOT_W-1:0] ram_rdata;
  wire buffer_valid;
  wire buffer_ready;
  wire [SLOT_W-1:0] buffer_slot;
  wire [BUFFER_ADDR_W:0] buffer_count;
  wire [BUFFER_ADDR_W:0] buffer_next;
  wire take_buffer;
  wire take_arrival;
  wire take_fresh;
  wire push_arrival;
  wire push_release;
  wire ram_write;
  wire ram_read;

  // Hand out a buffered slot, then one arriving from the RAM, then a slot
  // never used since reset
  assign take_buffer = alloc && buffer_valid;
  assign take_arrival = alloc && !buffer_valid && read_pending;
  assign take_fresh = alloc && !buffer_valid && !read_pending;
  assign alloc_valid = buffer_valid || read_pending || (fresh != ALL_SLOTS);
  assign alloc_slot = buffer_valid ? buffer_slot : read_pending ? ram_rdata : fresh[SLOT_W-1:0];

  // Buffer an arriving slot first and a released one if there is room.
  // A released slot that misses the buffer goes to the RAM. The buffer then
  // still holds a slot and the RAM is read before it runs dry, so every slot
  // that the portal counts as free can be handed out in the next cycle.
  assign push_arrival = read_pending && !take_arrival;
  assign push_release = release_valid && !push_arrival && buffer_ready;
  assign ram_write = release_valid && !push_release;

  // Read ahead while an arrival would still fit
  assign buffer_next = buffer_count - {{BUFFER_ADDR_W{1'b0}}, take_buffer} +
      {{BUFFER_ADDR_W{1'b0}}, push_arrival} + {{BUFFER_ADDR_W{1'b0}}, push_release};
  assign ram_read = (stored != {COUNT_W{1'b0}}) && (buffer_next <= BUFFER_LAST);

  lgz_ram_1r1w #(
      .DEPTH (SLOT_NUM),
      .WIDTH (SLOT_W),
      .ADDR_W(SLOT_W)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (ram_write),
      .waddr(write_ptr),
      .wdata(release_slot)
  );

  lgz_fifo #(
      .WIDTH (SLOT_W),
      .DEPTH (BUFFER_DEPTH),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_arrival || push_release),
      .in_ready (buffer_ready),
      .in_data  (push_arrival ? ram_rdata : release_slot),
      .out_valid(buffer_valid),
      .out_ready(take_buffer),
      .out_data (buffer_slot),
      .count    (buffer_count)
  );

  // Track fresh slots and the ring in the RAM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= {COUNT_W{1'b0}};
      write_ptr <= {SLOT_W{1'b0}};
      read_ptr <= {SLOT_W{1'b0}};
      stored <= {COUNT_W{1'b0}};
      read_pending <= 1'b0;
    end else begin
      if (take_fresh) fresh <= fresh + 1'b1;
      if (ram_write) write_ptr <= write_ptr + 1'b1;
      if (ram_read) read_ptr <= read_ptr + 1'b1;
      if (ram_write && !ram_read) stored <= stored + 1'b1;
      else if (ram_read && !ram_write) stored <= stored - 1'b1;
      read_pending <= ram_read;
    end
  end

endmodule

// One-read one-write RAM wrapper

module lgz_ram_1r1w (
  clk,
  re,
  raddr,
  rdata,
  we,
  waddr,
  wdata
);
  parameter DEPTH = 192;
  parameter WIDTH = 144;
  parameter ADDR_W = 8;

  input wire clk;
  input wire re;
  input wire [ADDR_W-1:0] raddr;
  output wire [WIDTH-1:0] rdata;
  input wire we;
  input wire [ADDR_W-1:0] waddr;
  input wire [WIDTH-1:0] wdata;

`ifdef LGZ_MACROS
  localparam BITS = DEPTH * WIDTH;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_AW = 7;
  localparam ROW_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COL_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam SEL_W = (ADDR_W > MACRO_AW) ? ADDR_W - MACRO_AW : 1;
`endif

`ifdef LGZ_MACROS
  localparam USE_MACRO = (BITS > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef LGZ_MACROS
      wire [COL_TILES*MACRO_WIDTH-1:0] tile_rdata[0:ROW_TILES-1];
      wire [COL_TILES*MACRO_WIDTH-1:0] wdata_wide;
      wire [MACRO_AW-1:0] tile_raddr;
      wire [MACRO_AW-1:0] tile_waddr;
      wire [SEL_W-1:0] tile_rsel;
      wire [SEL_W-1:0] tile_wsel;
      reg [SEL_W-1:0] tile_rsel_q;
      genvar row;
      genvar col;

      // Split the addresses into tile and row
      assign wdata_wide = {{(COL_TILES * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      if (ADDR_W > MACRO_AW) begin : g_deep
        assign tile_raddr = raddr[MACRO_AW-1:0];
        assign tile_waddr = waddr[MACRO_AW-1:0];
        assign tile_rsel  = raddr[ADDR_W-1:MACRO_AW];
        assign tile_wsel  = waddr[ADDR_W-1:MACRO_AW];
      end else begin : g_shallow
        assign tile_raddr = {{(MACRO_AW - ADDR_W) {1'b0}}, raddr};
        assign tile_waddr = {{(MACRO_AW - ADDR_W) {1'b0}}, waddr};
        assign tile_rsel  = {SEL_W{1'b0}};
        assign tile_wsel  = {SEL_W{1'b0}};
      end

      always @(posedge clk) begin
        if (re) tile_rsel_q <= tile_rsel;
      end

      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (re && (tile_rsel == row)),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (we && (tile_wsel == row)),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      assign rdata = tile_rdata[tile_rsel_q][WIDTH-1:0];
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      wire [WIDTH-1:0] row_rdata;

      // Read zero past the last row
      // The bound checker keeps every read below DEPTH. The zero only gives
      // such a read a defined value, so that the netlist can be proved equal.
      if (DEPTH < (1 << ADDR_W)) begin : g_part
        wire [31:0] row_index;

        assign row_index = {{(32 - ADDR_W) {1'b0}}, raddr};
        assign row_rdata = (row_index < DEPTH) ? mem[raddr] : {WIDTH{1'b0}};
      end else begin : g_full
        assign row_rdata = mem[raddr];
      end

      // Read the old value on a same-address write
      always @(posedge clk) begin
        if (re) rdata_q <= row_rdata;
        if (we) mem[waddr] <= wdata;
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule

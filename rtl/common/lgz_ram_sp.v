// Single-port RAM wrapper

module lgz_ram_sp (
  clk,
  ce,
  we,
  addr,
  wdata,
  rdata
);
  parameter DEPTH = 192;
  parameter WIDTH = 128;
  parameter ADDR_W = 8;

  input wire clk;
  input wire ce;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

`ifdef LGZ_MACROS
  localparam BITS = DEPTH * WIDTH;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_WIDTH = 256;
  localparam MACRO_AW = 8;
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
      wire [MACRO_AW-1:0] tile_addr;
      wire [SEL_W-1:0] tile_sel;
      reg [SEL_W-1:0] tile_sel_q;
      genvar row;
      genvar col;

      // Split the address into tile and row
      assign wdata_wide = {{(COL_TILES * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      if (ADDR_W > MACRO_AW) begin : g_deep
        assign tile_addr = addr[MACRO_AW-1:0];
        assign tile_sel  = addr[ADDR_W-1:MACRO_AW];
      end else begin : g_shallow
        assign tile_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
        assign tile_sel  = {SEL_W{1'b0}};
      end

      always @(posedge clk) begin
        if (ce && !we) tile_sel_q <= tile_sel;
      end

      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row
        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col
          fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (ce && (tile_sel == row)),
            .we_in  (we),
            .addr_in(tile_addr),
            .wd_in  (wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (tile_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = tile_rdata[tile_sel_q][WIDTH-1:0];
`endif
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      wire [WIDTH-1:0] row_rdata;

      // Read zero past the last row
      // The bound checker keeps every access below DEPTH. The zero only
      // gives such a read a defined value, so that the netlist can be
      // proved equal.
      if (DEPTH < (1 << ADDR_W)) begin : g_part
        wire [31:0] row_index;

        assign row_index = {{(32 - ADDR_W) {1'b0}}, addr};
        assign row_rdata = (row_index < DEPTH) ? mem[addr] : {WIDTH{1'b0}};
      end else begin : g_full
        assign row_rdata = mem[addr];
      end

      // Write or read one row
      always @(posedge clk) begin
        if (ce) begin
          if (we) mem[addr] <= wdata;
          else rdata_q <= row_rdata;
        end
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule

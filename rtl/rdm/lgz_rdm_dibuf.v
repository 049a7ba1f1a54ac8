// Deinterleave buffer

module lgz_rdm_dibuf (
    clk,
    rst_n,
    sweep,
    sweep_addr,
    fold_mode,
    put_valid,
    put_region,
    put_col,
    put_off,
    put_mask,
    put_data,
    front_busy,
    rd_valid,
    rd_stream,
    rd_pos,
    rd_len,
    seg_valid,
    seg_data
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire sweep;
  input wire [RDM_ADDR_W-1:0] sweep_addr;
  input wire fold_mode;
  input wire put_valid;
  input wire put_region;
  input wire [4:0] put_col;
  input wire [RDM_OFF_W-1:0] put_off;
  input wire [RDM_SLOTS-1:0] put_mask;
  input wire [RDM_SLOTS*LLR_W-1:0] put_data;
  output wire front_busy;
  input wire rd_valid;
  input wire [1:0] rd_stream;
  input wire [K_W-1:0] rd_pos;
  input wire [RDM_LEN_W-1:0] rd_len;
  output reg seg_valid;
  output reg [RDM_SLOTS*LLR_W-1:0] seg_data;

  localparam CELLS = RDM_STREAMS * RDM_BANKS;
  localparam CELL_W = 7;
  localparam [LLR_W-1:0] SAT_POS = 8'd127;
  localparam [LLR_W-1:0] SAT_NEG = 8'h81;

  // Find the bank of a row and column
  // Since 32 = -1 modulo 33, bank (32 row + column) mod 33 is column - row[4:0] +
  // row[7:5] brought into 0 to 32 by one add or subtract, with no divider chain.
  function [RDM_BANK_W-1:0] bank_of;
    input [4:0] column;
    input [RDM_ADDR_W-1:0] row;
    reg [7:0] sum;
    begin
      sum = {3'd0, column} - {3'd0, row[4:0]} + {5'd0, row[7:5]};
      if (sum[7]) sum = sum + 8'd33;
      else if (sum >= 8'd33) sum = sum - 8'd33;
      bank_of = sum[RDM_BANK_W-1:0];
    end
  endfunction

  // Rotate within 0 to 32
  function [RDM_BANK_W-1:0] sub33;
    input [RDM_BANK_W-1:0] left;
    input [RDM_BANK_W-1:0] right;
    begin
      sub33 = (left >= right) ? left - right : left + RDM_BANKS[RDM_BANK_W-1:0] - right;
    end
  endfunction

  // Add two LLRs and saturate to 127
  function [LLR_W-1:0] sat_add;
    input [LLR_W-1:0] left;
    input [LLR_W-1:0] right;
    reg [LLR_W:0] sum;
    begin
      sum = {left[LLR_W-1], left} + {right[LLR_W-1], right};
      if (!sum[LLR_W] && (sum[LLR_W-1:0] > SAT_POS)) sat_add = SAT_POS;
      else if (sum[LLR_W] && (sum[LLR_W-1:0] < SAT_NEG)) sat_add = SAT_NEG;
      else sat_add = sum[LLR_W-1:0];
    end
  endfunction

  // Stage 1: stream rows and rotations
  reg p1_valid;
  reg p1_region;
  reg p1_half;
  reg [RDM_SLOTS-1:0] p1_mask;
  reg [RDM_SLOTS*LLR_W-1:0] p1_data;
  reg [RDM_ADDR_W-1:0] p1_row[0:RDM_STREAMS-1];
  reg [RDM_BANK_W-1:0] p1_rot[0:RDM_STREAMS-1];

  // Stage 2: bank reads
  reg [CELLS-1:0] p2_hit;
  reg [RDM_ADDR_W-1:0] p2_addr[0:CELLS-1];
  reg [LLR_W-1:0] p2_data[0:CELLS-1];

  // Stage 3: bank writes
  reg [CELLS-1:0] p3_hit;
  reg [RDM_ADDR_W-1:0] p3_addr[0:CELLS-1];
  reg [LLR_W-1:0] p3_data[0:CELLS-1];
  reg [CELLS-1:0] last_we;
  reg [RDM_ADDR_W-1:0] last_addr[0:CELLS-1];
  reg [LLR_W-1:0] last_data[0:CELLS-1];

  // Fold read stages
  reg f1_valid;
  reg [1:0] f1_stream;
  reg [RDM_ADDR_W-1:0] f1_row;
  reg [4:0] f1_col;
  reg [RDM_BANK_W-1:0] f1_bank;
  reg [RDM_LEN_W-1:0] f1_len;
  reg [RDM_BANKS-1:0] f2_hit;
  reg [RDM_ADDR_W-1:0] f2_addr[0:RDM_BANKS-1];
  reg f2_valid;
  reg [1:0] f2_stream;
  reg [RDM_BANK_W-1:0] f2_bank;
  reg f3_valid;
  reg [CELL_W-1:0] f3_cell[0:RDM_SLOTS-1];

  wire [4:0] perm;
  wire [RDM_ADDR_W-1:0] row_even;
  reg [4:0] col_s[0:RDM_STREAMS-1];
  reg [RDM_ADDR_W-1:0] row_s[0:RDM_STREAMS-1];
  wire [RDM_ADDR_W-1:0] rd_row;
  wire [4:0] rd_col;

  wire [LLR_W-1:0] rdata[0:CELLS-1];
  wire [CELLS-1:0] ram_re;
  wire [CELLS-1:0] ram_we;
  wire [RDM_ADDR_W-1:0] ram_raddr[0:CELLS-1];
  wire [RDM_ADDR_W-1:0] ram_waddr[0:CELLS-1];
  wire [LLR_W-1:0] ram_wdata[0:CELLS-1];

  reg [RDM_BANK_W-1:0] entry;
  reg [4:0] slot;
  reg [CELLS-1:0] hit_next;
  reg [RDM_ADDR_W-1:0] addr_next[0:CELLS-1];
  reg [LLR_W-1:0] data_next[0:CELLS-1];
  reg [RDM_BANK_W-1:0] fold_index;
  reg [RDM_BANK_W-1:0] seg_index;
  reg [CELL_W-1:0] cell_next[0:RDM_SLOTS-1];
  reg [RDM_BANKS-1:0] f_hit_next;
  reg [RDM_ADDR_W-1:0] f_addr_next[0:RDM_BANKS-1];
  reg [RDM_SLOTS*LLR_W-1:0] seg_next;
  integer s;
  integer b;
  integer n;

  assign front_busy = p1_valid || (|p2_hit) || (|p3_hit);

  // Place each stream's first row and column
  assign perm = {put_col[0], put_col[1], put_col[2], put_col[3], put_col[4]};
  assign row_even = put_off[RDM_ADDR_W:1];

  always @* begin
    col_s[0] = perm;
    row_s[0] = put_off[RDM_ADDR_W-1:0];
    col_s[1] = perm;
    row_s[1] = row_even + {7'd0, put_off[0]};
    if (perm == 5'd31) begin
      col_s[2] = 5'd0;
      row_s[2] = row_even + 1'b1;
    end else begin
      col_s[2] = perm + 1'b1;
      row_s[2] = row_even;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) p1_valid <= 1'b0;
    else p1_valid <= put_valid;
  end

  always @(posedge clk) begin
    if (put_valid) begin
      p1_region <= put_region;
      p1_half   <= put_off[0];
      p1_mask   <= put_mask;
      p1_data   <= put_data;
      for (s = 0; s < RDM_STREAMS; s = s + 1) begin
        p1_row[s] <= row_s[s];
        p1_rot[s] <= bank_of(col_s[s], row_s[s]);
      end
    end
  end

  // Route slots to banks
  always @* begin
    for (s = 0; s < RDM_STREAMS; s = s + 1) begin
      for (b = 0; b < RDM_BANKS; b = b + 1) begin
        entry = sub33(p1_rot[s], b[RDM_BANK_W-1:0]);
        if (s == 0) slot = entry[4:0];
        else if (s == 1) slot = {entry[3:0], p1_half};
        else slot = {entry[3:0], !p1_half};
        hit_next[s*RDM_BANKS+b] = p1_valid && ((s == 0) ? !p1_region && (entry < 6'd32) :
                                               p1_region && (entry < 6'd16)) &&
                                  p1_mask[slot];
        addr_next[s*RDM_BANKS+b] = p1_row[s] + {2'd0, entry};
        data_next[s*RDM_BANKS+b] = p1_data[slot*LLR_W+:LLR_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_hit  <= {CELLS{1'b0}};
      p3_hit  <= {CELLS{1'b0}};
      last_we <= {CELLS{1'b0}};
    end else begin
      p2_hit  <= hit_next;
      last_we <= ram_we;
      p3_hit  <= p2_hit;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < CELLS; n = n + 1) begin
      p2_addr[n]   <= addr_next[n];
      p2_data[n]   <= data_next[n];
      p3_addr[n]   <= p2_addr[n];
      p3_data[n]   <= p2_data[n];
      last_addr[n] <= ram_waddr[n];
      last_data[n] <= ram_wdata[n];
    end
  end

  // Split the fold position into row, column and bank
  assign rd_row = rd_pos[K_W-1:5];
  assign rd_col = rd_pos[4:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      f3_valid <= 1'b0;
      f2_hit <= {RDM_BANKS{1'b0}};
      seg_valid <= 1'b0;
    end else begin
      f1_valid <= rd_valid;
      f2_valid <= f1_valid;
      f3_valid <= f2_valid;
      seg_valid <= f3_valid;
      f2_hit <= f_hit_next;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      f1_stream <= rd_stream;
      f1_row <= rd_row;
      f1_col <= rd_col;
      f1_bank <= bank_of(rd_col, rd_row);
      f1_len <= rd_len;
    end
    f2_stream <= f1_stream;
    f2_bank   <= f1_bank;
    for (b = 0; b < RDM_SLOTS; b = b + 1) f3_cell[b] <= cell_next[b];
    for (b = 0; b < RDM_BANKS; b = b + 1) f2_addr[b] <= f_addr_next[b];
    if (f3_valid) seg_data <= seg_next;
  end

  // Find each bank's place in the segment
  always @* begin
    for (b = 0; b < RDM_BANKS; b = b + 1) begin
      fold_index = sub33(b[RDM_BANK_W-1:0], f1_bank);
      f_hit_next[b] = f1_valid && ({1'b0, fold_index} < {1'b0, f1_len});
      f_addr_next[b] = f1_row + {7'd0, ({1'b0, f1_col} + {1'b0, fold_index[4:0]} > 6'd31)};
    end
  end

  // Work out each slot's bank a cycle ahead of the data
  always @* begin
    for (b = 0; b < RDM_SLOTS; b = b + 1) begin
      if (f2_bank + b[RDM_BANK_W-1:0] > 6'd32) seg_index = f2_bank + b[RDM_BANK_W-1:0] - 6'd33;
      else seg_index = f2_bank + b[RDM_BANK_W-1:0];
      cell_next[b] = f2_stream * RDM_BANKS[CELL_W-1:0] + {1'b0, seg_index};
    end
  end

  // Rotate the banks back into segment order
  // A cell past the last bank (stream 3 at the port, or a power-up bank
  // above 32) reads zero rather than an unknown value.
  always @* begin
    seg_next = {RDM_SLOTS * LLR_W{1'b0}};
    for (b = 0; b < RDM_SLOTS; b = b + 1) begin
      if (f3_cell[b] < CELLS[CELL_W-1:0]) seg_next[b*LLR_W+:LLR_W] = rdata[f3_cell[b]];
    end
  end

  // Banks of the three streams
  genvar bank_id;
  generate
    for (bank_id = 0; bank_id < CELLS; bank_id = bank_id + 1) begin : g_cell
      localparam integer STREAM_INDEX = bank_id / RDM_BANKS;
      localparam [1:0] STREAM = STREAM_INDEX[1:0];
      wire fold_hit;
      wire [LLR_W-1:0] old_value;

      assign fold_hit = fold_mode && f2_valid && (f2_stream == STREAM) && f2_hit[bank_id%RDM_BANKS];
      // Forward the previous write, because a read in the cycle of a write to the
      // same address returns the old value. Circles shorter than the pipeline need it.
      assign old_value = (last_we[bank_id] && (last_addr[bank_id] == p3_addr[bank_id])) ?
                         last_data[bank_id] : rdata[bank_id];
      assign ram_re[bank_id] = fold_mode ? fold_hit : p2_hit[bank_id];
      assign ram_raddr[bank_id] = fold_mode ? f2_addr[bank_id%RDM_BANKS] : p2_addr[bank_id];
      assign ram_we[bank_id] = sweep || (fold_mode ? fold_hit : p3_hit[bank_id]);
      assign ram_waddr[bank_id] = sweep ? sweep_addr :
                               fold_mode ? f2_addr[bank_id%RDM_BANKS] : p3_addr[bank_id];
      assign ram_wdata[bank_id] = (sweep || fold_mode) ? {LLR_W{1'b0}} : sat_add(
          old_value, p3_data[bank_id]
      );

      lgz_ram_1r1w #(
          .DEPTH (RDM_DEPTH),
          .WIDTH (LLR_W),
          .ADDR_W(RDM_ADDR_W)
      ) u_bank (
          .clk  (clk),
          .re   (ram_re[bank_id]),
          .raddr(ram_raddr[bank_id]),
          .rdata(rdata[bank_id]),
          .we   (ram_we[bank_id]),
          .waddr(ram_waddr[bank_id]),
          .wdata(ram_wdata[bank_id])
      );
    end
  endgenerate

endmodule

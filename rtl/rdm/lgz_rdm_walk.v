// Circular-buffer walker

module lgz_rdm_walk (
    clk,
    rst_n,
    clear,
    start,
    cfg_rows,
    cfg_kpi,
    cfg_ncb,
    cfg_k0,
    cfg_e,
    cfg_nd,
    cfg_ndf,
    grp_valid,
    grp_ready,
    grp_region,
    grp_col,
    grp_off,
    grp_mask,
    grp_index,
    grp_count,
    finished
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [RDM_ADDR_W-1:0] cfg_rows;
  input wire [RDM_POS_W-1:0] cfg_kpi;
  input wire [RDM_POS_W-1:0] cfg_ncb;
  input wire [RDM_POS_W-1:0] cfg_k0;
  input wire [E_W-1:0] cfg_e;
  input wire [4:0] cfg_nd;
  input wire [6:0] cfg_ndf;
  output reg grp_valid;
  input wire grp_ready;
  output reg grp_region;
  output reg [4:0] grp_col;
  output reg [RDM_OFF_W-1:0] grp_off;
  output reg [RDM_SLOTS-1:0] grp_mask;
  output reg [RDM_SLOTS*5-1:0] grp_index;
  output reg [RDM_LEN_W-1:0] grp_count;
  output wire finished;

  localparam [RDM_POS_W-1:0] SLOTS_POS = RDM_SLOTS;
  localparam [RDM_OFF_W-1:0] SLOTS_OFF = RDM_SLOTS;

  // Walker position
  reg dividing;
  reg [2:0] div_step;
  reg running;
  reg done_q;
  reg region;
  reg [4:0] col;
  reg [RDM_OFF_W-1:0] off;
  reg [RDM_OFF_W-1:0] room_col;
  reg [RDM_POS_W-1:0] room_ncb;
  reg [RDM_POS_W-1:0] rem;
  reg [RDM_OFF_W-1:0] divisor;
  reg [E_W-1:0] remaining;

  // Stage 1: group geometry
  reg s1_valid;
  reg s1_region;
  reg [4:0] s1_col;
  reg [RDM_OFF_W-1:0] s1_off;
  reg [RDM_LEN_W-1:0] s1_len;

  // Stage 2: slot mask and prefix counts
  reg s2_valid;
  reg s2_region;
  reg [4:0] s2_col;
  reg [RDM_OFF_W-1:0] s2_off;
  reg [RDM_SLOTS-1:0] s2_mask;
  reg [RDM_SLOTS*5-1:0] s2_index;
  reg [RDM_LEN_W-1:0] s2_pop;

  wire advance;
  wire [RDM_POS_W-1:0] ncb_after_col;
  wire [RDM_LEN_W-1:0] len;
  wire hit_ncb;
  wire hit_col;
  wire [RDM_POS_W-1:0] div_sub;
  wire [RDM_POS_W-1:0] rem_next;
  wire last_group;
  wire [4:0] perm;
  wire [1:0] null_rows;
  wire null_rows_d2;
  wire [2:0] null_even;
  wire [2:0] skip_low;
  wire [1:0] skip_d2;
  wire wrap_null;
  reg [RDM_SLOTS-1:0] mask_next;
  reg [RDM_SLOTS*5-1:0] index_next;
  reg [RDM_LEN_W-1:0] pop_next;
  reg [RDM_SLOTS-1:0] trunc_mask;
  reg [RDM_LEN_W-1:0] count_next;
  reg slot_null;
  reg [3:0] part_count[0:3];
  reg [5:0] part_base;
  integer i;
  integer q;

  assign advance = !grp_valid || grp_ready;
  assign finished = done_q && !grp_valid;

  // Size the next group
  assign hit_ncb = (room_ncb <= SLOTS_POS) && (room_ncb <= {6'd0, room_col});
  assign hit_col = ({6'd0, room_col} <= SLOTS_POS) && !hit_ncb;
  assign len = hit_ncb ? room_ncb[RDM_LEN_W-1:0] :
               hit_col ? room_col[RDM_LEN_W-1:0] : RDM_SLOTS[RDM_LEN_W-1:0];
  assign ncb_after_col = room_ncb - {6'd0, room_col};

  // Drop the last d2 entry of column 31, which wraps to the dummy at position 0
  assign wrap_null = region && (col == 5'd31) && ({6'd0, room_col} <= room_ncb) &&
                     ({6'd0, room_col} <= SLOTS_POS);
  assign div_sub = {{(RDM_POS_W - RDM_OFF_W) {1'b0}}, divisor} << div_step;
  assign rem_next = (rem >= div_sub) ? rem - div_sub : rem;
  assign last_group = s2_valid && advance && (remaining <= {11'd0, s2_pop});

  // Walk the circular buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividing <= 1'b0;
      div_step <= 3'd0;
      running <= 1'b0;
      done_q <= 1'b0;
      region <= 1'b0;
      col <= 5'd0;
      off <= {RDM_OFF_W{1'b0}};
      room_col <= {RDM_OFF_W{1'b0}};
      room_ncb <= {RDM_POS_W{1'b0}};
      rem <= {RDM_POS_W{1'b0}};
      divisor <= {RDM_OFF_W{1'b0}};
      s1_valid <= 1'b0;
      s1_region <= 1'b0;
      s1_col <= 5'd0;
      s1_off <= {RDM_OFF_W{1'b0}};
      s1_len <= {RDM_LEN_W{1'b0}};
    end else if (clear) begin
      dividing <= 1'b0;
      running  <= 1'b0;
      done_q   <= 1'b0;
      s1_valid <= 1'b0;
    end else if (last_group) begin
      s1_valid <= 1'b0;
      done_q   <= 1'b1;
    end else if (start) begin
      dividing <= 1'b1;
      div_step <= RDM_DIV_STEPS - 1;
      running <= 1'b0;
      done_q <= 1'b0;
      col <= 5'd0;
      room_ncb <= cfg_ncb - cfg_k0;
      if (cfg_k0 >= cfg_kpi) begin
        region <= 1'b1;
        rem <= cfg_k0 - cfg_kpi;
        divisor <= {cfg_rows, 1'b0};
      end else begin
        region <= 1'b0;
        rem <= cfg_k0;
        divisor <= {1'b0, cfg_rows};
      end
    end else if (dividing) begin
      // Find the start column by shift and subtract
      if (rem >= div_sub) col[div_step] <= 1'b1;
      rem <= rem_next;
      if (div_step == 3'd0) begin
        dividing <= 1'b0;
        running <= 1'b1;
        off <= rem_next[RDM_OFF_W-1:0];
        room_col <= divisor - rem_next[RDM_OFF_W-1:0];
      end else begin
        div_step <= div_step - 1'b1;
      end
    end else if (running && !done_q && advance) begin
      s1_valid <= 1'b1;
      s1_region <= region;
      s1_col <= col;
      s1_off <= off;
      s1_len <= len - {5'd0, wrap_null};
      if (hit_ncb) begin
        region <= 1'b0;
        col <= 5'd0;
        off <= {RDM_OFF_W{1'b0}};
        room_col <= {1'b0, cfg_rows};
        room_ncb <= cfg_ncb;
      end else if (hit_col) begin
        off <= {RDM_OFF_W{1'b0}};
        col <= col + 1'b1;
        room_ncb <= ncb_after_col;
        if (region || (col == 5'd31)) begin
          region   <= 1'b1;
          room_col <= {cfg_rows, 1'b0};
        end else begin
          room_col <= {1'b0, cfg_rows};
        end
      end else begin
        // Neither end is within reach, so the group is a full 32.
        off <= off + SLOTS_OFF;
        room_col <= room_col - SLOTS_OFF;
        room_ncb <= room_ncb - SLOTS_POS;
      end
    end else if (advance) begin
      s1_valid <= 1'b0;
    end
  end

  // Mark the NULL slots
  assign perm = {s1_col[0], s1_col[1], s1_col[2], s1_col[3], s1_col[4]};
  assign null_rows = ({2'd0, perm} + 7'd64 < cfg_ndf) ? 2'd3 :
                     ({2'd0, perm} + 7'd32 < cfg_ndf) ? 2'd2 :
                     ({2'd0, perm} < cfg_ndf) ? 2'd1 : 2'd0;
  assign null_rows_d2 = ({1'b0, perm} + 6'd1 < {1'b0, cfg_nd});
  assign null_even = {null_rows, 1'b0};
  assign skip_low = (s1_off < {6'd0, s1_region ? null_even : {1'b0, null_rows}}) ?
      ((s1_region ? null_even : {1'b0, null_rows}) - s1_off[2:0]) : 3'd0;
  assign skip_d2 = (null_rows_d2 && (s1_off < 9'd2)) ? (2'd2 - s1_off[1:0]) : 2'd0;

  // Compare each slot with the few NULL limits of its column
  always @* begin
    mask_next = {RDM_SLOTS{1'b0}};
    for (i = 0; i < RDM_SLOTS; i = i + 1) begin
      if (s1_region && (s1_off[0] ^ i[0])) begin
        slot_null = (i < skip_d2);
      end else begin
        slot_null = (i < skip_low);
      end
      mask_next[i] = (i < s1_len) && !slot_null;
    end
  end

  // Count the slots before each one in four parts of eight
  always @* begin
    index_next = {RDM_SLOTS * 5{1'b0}};
    for (q = 0; q < 4; q = q + 1) begin
      part_count[q] = 4'd0;
      for (i = 0; i < 8; i = i + 1) begin
        index_next[(q*8+i)*5+:5] = {1'b0, part_count[q]};
        part_count[q] = part_count[q] + {3'd0, mask_next[q*8+i]};
      end
    end
    part_base = 6'd0;
    for (q = 0; q < 4; q = q + 1) begin
      for (i = 0; i < 8; i = i + 1) begin
        index_next[(q*8+i)*5+:5] = index_next[(q*8+i)*5+:5] + part_base[4:0];
      end
      part_base = part_base + {2'd0, part_count[q]};
    end
    pop_next = part_base;
  end

  // Stop at the last input LLR
  always @* begin
    for (i = 0; i < RDM_SLOTS; i = i + 1) begin
      trunc_mask[i] = s2_mask[i] && ((remaining > 17'd31) ||
                                     ({12'd0, s2_index[i*5+:5]} < remaining));
    end
    count_next = (remaining < {11'd0, s2_pop}) ? remaining[RDM_LEN_W-1:0] : s2_pop;
  end

  // Move the later stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_region <= 1'b0;
      s2_col <= 5'd0;
      s2_off <= {RDM_OFF_W{1'b0}};
      s2_mask <= {RDM_SLOTS{1'b0}};
      s2_index <= {RDM_SLOTS * 5{1'b0}};
      s2_pop <= {RDM_LEN_W{1'b0}};
      remaining <= {E_W{1'b0}};
      grp_valid <= 1'b0;
      grp_region <= 1'b0;
      grp_col <= 5'd0;
      grp_off <= {RDM_OFF_W{1'b0}};
      grp_mask <= {RDM_SLOTS{1'b0}};
      grp_index <= {RDM_SLOTS * 5{1'b0}};
      grp_count <= {RDM_LEN_W{1'b0}};
    end else if (clear) begin
      s2_valid  <= 1'b0;
      grp_valid <= 1'b0;
    end else if (start) begin
      s2_valid  <= 1'b0;
      remaining <= cfg_e;
    end else if (advance) begin
      s2_valid <= s1_valid && !done_q && !last_group;
      s2_region <= s1_region;
      s2_col <= s1_col;
      s2_off <= s1_off;
      s2_mask <= mask_next;
      s2_index <= index_next;
      s2_pop <= pop_next;
      grp_valid <= s2_valid && (count_next != {RDM_LEN_W{1'b0}});
      grp_region <= s2_region;
      grp_col <= s2_col;
      grp_off <= s2_off;
      grp_mask <= trunc_mask;
      grp_index <= s2_index;
      grp_count <= count_next;
      if (s2_valid) remaining <= remaining - {11'd0, count_next};
    end
  end

endmodule

// Folding and HARQ combine

module lgz_rdm_fold (
    clk,
    rst_n,
    clear,
    start,
    cfg_nd,
    cfg_k,
    cfg_f,
    cfg_sub,
    cfg_lanes_log2,
    cfg_harq_in,
    cfg_harq_out,
    cfg_buf,
    finished,
    rd_valid,
    rd_stream,
    rd_pos,
    rd_len,
    seg_valid,
    seg_data,
    hin_valid,
    hin_data,
    hin_take,
    hin_words,
    hin_flush,
    hout_valid,
    hout_size,
    hout_data,
    hout_room,
    hout_flush,
    inw_valid,
    inw_buf,
    inw_sel,
    inw_row,
    inw_data,
    tail_valid,
    tail_buf,
    tail_data
);
  `include "lgz_params.vh"
  `include "lgz_rdm.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [4:0] cfg_nd;
  input wire [K_W-1:0] cfg_k;
  input wire [F_W-1:0] cfg_f;
  input wire [SUB_W-1:0] cfg_sub;
  input wire [2:0] cfg_lanes_log2;
  input wire cfg_harq_in;
  input wire cfg_harq_out;
  input wire cfg_buf;
  output wire finished;
  output reg rd_valid;
  output reg [1:0] rd_stream;
  output reg [K_W-1:0] rd_pos;
  output reg [RDM_LEN_W-1:0] rd_len;
  input wire seg_valid;
  input wire [RDM_SLOTS*LLR_W-1:0] seg_data;
  input wire hin_valid;
  input wire [RDM_CHUNK_BYTES*8-1:0] hin_data;
  output wire hin_take;
  output wire [3:0] hin_words;
  output wire hin_flush;
  output reg hout_valid;
  output reg [RDM_SIZE_W:0] hout_size;
  output reg [RDM_CHUNK_BYTES*8-1:0] hout_data;
  input wire hout_room;
  output wire hout_flush;
  output reg inw_valid;
  output reg inw_buf;
  output reg [1:0] inw_sel;
  output reg [ROW_W-1:0] inw_row;
  output reg [255:0] inw_data;
  output reg tail_valid;
  output reg tail_buf;
  output reg [95:0] tail_data;

  localparam SEG_LAT = 4;
  localparam TAG_W = 10;
  localparam CT_BUFS = 3;
  localparam CT_SLOTS = 4;
  localparam CT_ROW_W = LANES * LLR_W;
  localparam CT_BITS = RDM_SLOTS * CT_ROW_W;
  localparam [1:0] CT_LAST = CT_BUFS - 1;
  localparam [1:0] CT_EMPTY = 2'd0;
  localparam [1:0] CT_FILLING = 2'd1;
  localparam [1:0] CT_FULL = 2'd2;
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_RUN = 3'd1;
  localparam [2:0] F_TAIL_READ = 3'd2;
  localparam [2:0] F_TAIL_WAIT = 3'd3;
  localparam [2:0] F_TAIL_LOW = 3'd4;
  localparam [2:0] F_TAIL_HIGH = 3'd5;
  localparam [2:0] F_FLUSH = 3'd6;
  localparam [2:0] F_DONE = 3'd7;
  localparam [LLR_W-1:0] SAT_POS = 8'd127;
  localparam [LLR_W-1:0] SAT_NEG = 8'h81;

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

  reg [2:0] state;
  reg [K_W-1:0] lane_base[0:LANES-1];
  wire [LANE_W:0] lanes;
  wire [LANE_W-1:0] last_lane;

  // Reader position
  reg r_active;
  reg [1:0] r_stream;
  reg [3:0] r_w;
  reg [LANE_W-1:0] r_j;
  reg [K_W-1:0] r_pos;
  reg [K_W-1:0] r_wbase;
  reg [SUB_W-1:0] r_left;
  reg [1:0] r_buf;
  wire [RDM_LEN_W-1:0] r_len;
  wire r_issue;
  wire r_last_w;
  reg [1:0] tail_count;

  // Segment tags in flight
  reg [TAG_W-1:0] rd_tag;
  reg [TAG_W-1:0] tag_pipe[0:SEG_LAT-1];
  wire [TAG_W-1:0] tag_out;
  wire tag_tail;
  wire tag_last;
  wire [1:0] tag_buf;
  wire [LANE_W-1:0] tag_lane;
  wire [1:0] tag_stream;

  // Corner-turn buffers
  reg [CT_BITS-1:0] ct_data0;
  reg [CT_BITS-1:0] ct_data1;
  reg [CT_BITS-1:0] ct_data2;
  reg [CT_BITS-1:0] ct_read;
  reg [1:0] ct_state[0:CT_SLOTS-1];
  reg [1:0] ct_stream[0:CT_SLOTS-1];
  reg [3:0] ct_w[0:CT_SLOTS-1];
  reg [RDM_LEN_W-1:0] ct_len[0:CT_SLOTS-1];

  // Writeout position
  reg [1:0] wo_buf;
  reg [3:0] wo_q;
  wire wo_ready;
  wire wo_step;
  wire wo_last_pair;
  wire [1:0] wo_stream;
  wire [SUB_W-1:0] wo_offset;
  reg [LANES*LLR_W-1:0] c_even;
  reg [LANES*LLR_W-1:0] c_odd;
  reg [LANES*LLR_W-1:0] h_even;
  reg [LANES*LLR_W-1:0] h_odd;
  reg [LANES-1:0] force_even;
  reg [LANES-1:0] force_odd;

  // Combine stage
  reg x_valid;
  reg [1:0] x_stream;
  reg [ROW_W-1:0] x_row;
  reg [LANES*LLR_W-1:0] x_a_even;
  reg [LANES*LLR_W-1:0] x_a_odd;
  reg [LANES*LLR_W-1:0] x_h_even;
  reg [LANES*LLR_W-1:0] x_h_odd;
  reg [LANES-1:0] x_force_even;
  reg [LANES-1:0] x_force_odd;
  reg [RDM_CHUNK_BYTES*8-1:0] pair_chunk;
  reg [255:0] parity_row;
  reg [K_W:0] filler_pos;

  // Tail values
  reg [LLR_W-1:0] tail_acc[0:11];
  reg [95:0] tail_comb;
  wire tail_step;
  integer i;
  integer t;

  assign lanes = 5'd1 << cfg_lanes_log2;
  assign last_lane = lanes[LANE_W-1:0] - 1'b1;
  assign finished = (state == F_DONE);

  // Work out each lane's first position
  always @(posedge clk) begin
    if (start) begin
      for (i = 0; i < LANES; i = i + 1) lane_base[i] <= {4'd0, cfg_sub} * i[K_W-1:0];
    end
  end

  // Issue one segment read per cycle
  assign r_len = (r_left > 9'd31) ? 6'd32 : r_left[RDM_LEN_W-1:0];
  assign r_last_w = (r_left <= 9'd32);
  assign r_issue = (state == F_RUN) && r_active && ((r_j != 4'd0) || (ct_state[r_buf] == CT_EMPTY));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= F_IDLE;
      r_active <= 1'b0;
      r_stream <= 2'd0;
      r_w <= 4'd0;
      r_j <= 4'd0;
      r_pos <= {K_W{1'b0}};
      r_wbase <= {K_W{1'b0}};
      r_left <= {SUB_W{1'b0}};
      r_buf <= 2'd0;
      tail_count <= 2'd0;
      rd_valid <= 1'b0;
      rd_stream <= 2'd0;
      rd_pos <= {K_W{1'b0}};
      rd_len <= {RDM_LEN_W{1'b0}};
      rd_tag <= {TAG_W{1'b0}};
    end else if (clear) begin
      state <= F_IDLE;
      r_active <= 1'b0;
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= 1'b0;
      case (state)
        F_IDLE: begin
          if (start) begin
            state <= F_RUN;
            r_active <= 1'b1;
            r_stream <= 2'd0;
            r_w <= 4'd0;
            r_j <= 4'd0;
            r_pos <= {8'd0, cfg_nd};
            r_wbase <= {8'd0, cfg_nd};
            r_left <= cfg_sub;
            r_buf <= 2'd0;
          end
        end
        F_RUN: begin
          if (r_issue) begin
            rd_valid <= 1'b1;
            rd_stream <= r_stream;
            rd_pos <= r_pos;
            rd_len <= r_len;
            rd_tag <= {1'b0, r_j == last_lane, r_buf, r_j, r_stream};
            if (r_j != last_lane) begin
              r_j   <= r_j + 1'b1;
              r_pos <= r_pos + {4'd0, cfg_sub};
            end else begin
              r_j   <= 4'd0;
              r_buf <= (r_buf == CT_LAST) ? 2'd0 : r_buf + 1'b1;
              if (!r_last_w) begin
                r_w <= r_w + 1'b1;
                r_left <= r_left - 9'd32;
                r_wbase <= r_wbase + 13'd32;
                r_pos <= r_wbase + 13'd32;
              end else begin
                r_w <= 4'd0;
                r_left <= cfg_sub;
                r_wbase <= {8'd0, cfg_nd};
                r_pos <= {8'd0, cfg_nd};
                if (r_stream == 2'd2) r_active <= 1'b0;
                else r_stream <= r_stream + 1'b1;
              end
            end
          end
          if (!r_active && (ct_state[0] == CT_EMPTY) && (ct_state[1] == CT_EMPTY) &&
              (ct_state[2] == CT_EMPTY) && !x_valid && !inw_valid) begin
            state <= F_TAIL_READ;
            tail_count <= 2'd0;
          end
        end
        F_TAIL_READ: begin
          rd_valid <= 1'b1;
          rd_stream <= tail_count;
          rd_pos <= {8'd0, cfg_nd} + cfg_k;
          rd_len <= 6'd4;
          rd_tag <= {4'b1000, 4'd0, tail_count};
          if (tail_count == 2'd2) state <= F_TAIL_WAIT;
          tail_count <= tail_count + 1'b1;
        end
        F_TAIL_WAIT: begin
          if (seg_valid && tag_tail && (tag_stream == 2'd2)) state <= F_TAIL_LOW;
        end
        F_TAIL_LOW: begin
          if (tail_step) state <= F_TAIL_HIGH;
        end
        F_TAIL_HIGH: begin
          if (tail_step) state <= F_FLUSH;
        end
        F_FLUSH: begin
          state <= F_DONE;
        end
        default: begin
          state <= F_IDLE;
        end
      endcase
    end
  end

  // Tag each read so its data finds its place
  assign tag_out = tag_pipe[SEG_LAT-1];
  assign tag_tail = tag_out[9];
  assign tag_last = tag_out[8];
  assign tag_buf = tag_out[7:6];
  assign tag_lane = tag_out[5:2];
  assign tag_stream = tag_out[1:0];

  always @(posedge clk) begin
    tag_pipe[0] <= rd_tag;
    for (i = 1; i < SEG_LAT; i = i + 1) tag_pipe[i] <= tag_pipe[i-1];
  end

  // Turn each segment into a column
  always @(posedge clk) begin
    if (seg_valid && !tag_tail) begin
      for (i = 0; i < RDM_SLOTS; i = i + 1) begin
        case (tag_buf)
          2'd0: ct_data0[i*CT_ROW_W+tag_lane*LLR_W+:LLR_W] <= seg_data[i*LLR_W+:LLR_W];
          2'd1: ct_data1[i*CT_ROW_W+tag_lane*LLR_W+:LLR_W] <= seg_data[i*LLR_W+:LLR_W];
          default: ct_data2[i*CT_ROW_W+tag_lane*LLR_W+:LLR_W] <= seg_data[i*LLR_W+:LLR_W];
        endcase
      end
    end
    if (seg_valid && tag_tail) begin
      for (t = 0; t < 4; t = t + 1) begin
        case (tag_stream)
          2'd0: tail_acc[t] <= seg_data[t*LLR_W+:LLR_W];
          2'd1: tail_acc[4+t] <= seg_data[t*LLR_W+:LLR_W];
          default: tail_acc[8+t] <= seg_data[t*LLR_W+:LLR_W];
        endcase
      end
    end
  end

  // Track the buffers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CT_SLOTS; i = i + 1) begin
        ct_state[i] <= CT_EMPTY;
        ct_stream[i] <= 2'd0;
        ct_w[i] <= 4'd0;
        ct_len[i] <= {RDM_LEN_W{1'b0}};
      end
      wo_buf <= 2'd0;
      wo_q   <= 4'd0;
    end else if (clear || start) begin
      for (i = 0; i < CT_SLOTS; i = i + 1) ct_state[i] <= CT_EMPTY;
      wo_buf <= 2'd0;
      wo_q   <= 4'd0;
    end else begin
      if (r_issue && (r_j == 4'd0)) begin
        ct_state[r_buf] <= CT_FILLING;
        ct_stream[r_buf] <= r_stream;
        ct_w[r_buf] <= r_w;
        ct_len[r_buf] <= r_len;
      end
      if (seg_valid && !tag_tail && tag_last) ct_state[tag_buf] <= CT_FULL;
      if (wo_step) begin
        if (wo_last_pair) begin
          wo_q <= 4'd0;
          ct_state[wo_buf] <= CT_EMPTY;
          wo_buf <= (wo_buf == CT_LAST) ? 2'd0 : wo_buf + 1'b1;
        end else begin
          wo_q <= wo_q + 1'b1;
        end
      end
    end
  end

  // Combine one pair of offsets
  assign wo_stream = ct_stream[wo_buf];
  assign wo_offset = {ct_w[wo_buf], wo_q, 1'b0};
  assign wo_ready = (state == F_RUN) && (ct_state[wo_buf] == CT_FULL) &&
                    (!cfg_harq_in || hin_valid) && (!cfg_harq_out || hout_room);
  assign wo_step = wo_ready;
  assign wo_last_pair = ({2'd0, wo_q, 1'b0} + 7'd2 >= {1'b0, ct_len[wo_buf]});

  // Latch the pair, its HARQ bytes and its filler flags
  always @* begin
    case (wo_buf)
      2'd0: ct_read = ct_data0;
      2'd1: ct_read = ct_data1;
      default: ct_read = ct_data2;
    endcase
    h_even = {LANES * LLR_W{1'b0}};
    h_odd = {LANES * LLR_W{1'b0}};
    force_even = {LANES{1'b0}};
    force_odd = {LANES{1'b0}};
    filler_pos = {(K_W + 1) {1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      h_even[i*LLR_W+:LLR_W] = hin_data[i*LLR_W+:LLR_W];
      case (cfg_lanes_log2)
        3'd4: h_odd[i*LLR_W+:LLR_W] = hin_data[(16+i)*LLR_W+:LLR_W];
        3'd3: h_odd[i*LLR_W+:LLR_W] = hin_data[(8+i)*LLR_W+:LLR_W];
        default: h_odd[i*LLR_W+:LLR_W] = hin_data[(4+i)*LLR_W+:LLR_W];
      endcase
      filler_pos = {1'b0, lane_base[i]} + {5'd0, wo_offset};
      force_even[i] = (wo_stream != 2'd2) && (filler_pos < {8'd0, cfg_f});
      force_odd[i] = (wo_stream != 2'd2) && (filler_pos + 1'b1 < {8'd0, cfg_f});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) x_valid <= 1'b0;
    else x_valid <= wo_step && !clear;
  end

  always @(posedge clk) begin
    if (wo_step) begin
      x_stream <= wo_stream;
      x_row <= {ct_w[wo_buf], wo_q};
      x_a_even <= ct_read[{wo_q, 1'b0}*CT_ROW_W+:CT_ROW_W];
      x_a_odd <= ct_read[{wo_q, 1'b1}*CT_ROW_W+:CT_ROW_W];
      x_h_even <= cfg_harq_in ? h_even : {LANES * LLR_W{1'b0}};
      x_h_odd <= cfg_harq_in ? h_odd : {LANES * LLR_W{1'b0}};
      x_force_even <= force_even;
      x_force_odd <= force_odd;
    end
  end

  // Add the HARQ values and force the filler
  always @* begin
    c_even = {LANES * LLR_W{1'b0}};
    c_odd = {LANES * LLR_W{1'b0}};
    pair_chunk = {RDM_CHUNK_BYTES * 8{1'b0}};
    parity_row = 256'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      if (i < lanes) begin
        c_even[i*LLR_W+:LLR_W] = sat_add(x_a_even[i*LLR_W+:LLR_W], x_h_even[i*LLR_W+:LLR_W]);
        c_odd[i*LLR_W+:LLR_W]  = sat_add(x_a_odd[i*LLR_W+:LLR_W], x_h_odd[i*LLR_W+:LLR_W]);
        if (x_force_even[i]) c_even[i*LLR_W+:LLR_W] = (x_stream == 2'd0) ? SAT_POS : 8'd0;
        if (x_force_odd[i]) c_odd[i*LLR_W+:LLR_W] = (x_stream == 2'd0) ? SAT_POS : 8'd0;
        pair_chunk[i*LLR_W+:LLR_W] = c_even[i*LLR_W+:LLR_W];
        case (cfg_lanes_log2)
          3'd4: pair_chunk[(16+i)*LLR_W+:LLR_W] = c_odd[i*LLR_W+:LLR_W];
          3'd3: pair_chunk[(8+i)*LLR_W+:LLR_W] = c_odd[i*LLR_W+:LLR_W];
          default: pair_chunk[(4+i)*LLR_W+:LLR_W] = c_odd[i*LLR_W+:LLR_W];
        endcase
      end
      parity_row[i*16+:LLR_W] = c_even[i*LLR_W+:LLR_W];
      parity_row[i*16+LLR_W+:LLR_W] = c_odd[i*LLR_W+:LLR_W];
    end
  end

  // Combine the twelve tail values
  assign tail_step = ((state == F_TAIL_LOW) || (state == F_TAIL_HIGH)) &&
                     (!cfg_harq_in || hin_valid) && (!cfg_harq_out || hout_room);

  always @* begin
    for (t = 0; t < 12; t = t + 1) begin
      if (t < 8) begin
        tail_comb[t*LLR_W+:LLR_W] =
            sat_add(tail_acc[t], cfg_harq_in ? hin_data[t*LLR_W+:LLR_W] : 8'd0);
      end else begin
        tail_comb[t*LLR_W+:LLR_W] =
            sat_add(tail_acc[t], cfg_harq_in ? hin_data[(t-8)*LLR_W+:LLR_W] : 8'd0);
      end
    end
  end

  assign hin_take   = cfg_harq_in && (wo_step || tail_step);
  assign hin_words  = tail_step ? ((state == F_TAIL_LOW) ? 4'd2 : 4'd1) : lanes[4:1];
  assign hin_flush  = cfg_harq_in && (state == F_FLUSH);
  assign hout_flush = cfg_harq_out && (state == F_FLUSH);

  // Drive the input buffer and the image writer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inw_valid  <= 1'b0;
      tail_valid <= 1'b0;
      hout_valid <= 1'b0;
    end else begin
      inw_valid  <= x_valid && !clear;
      tail_valid <= tail_step && (state == F_TAIL_HIGH) && !clear;
      hout_valid <= cfg_harq_out && !clear && (x_valid || tail_step);
    end
  end

  always @(posedge clk) begin
    if (x_valid) begin
      inw_buf <= cfg_buf;
      inw_row <= x_row;
      if (x_stream == 2'd0) begin
        inw_sel  <= 2'd0;
        inw_data <= {c_odd, c_even};
      end else begin
        inw_sel  <= {1'b1, x_stream == 2'd2};
        inw_data <= parity_row;
      end
      hout_size <= {1'b0, lanes, 1'b0};
      hout_data <= pair_chunk;
    end
    if (tail_step) begin
      if (state == F_TAIL_LOW) begin
        tail_data[63:0] <= tail_comb[63:0];
        hout_size <= 7'd8;
        hout_data <= {192'd0, tail_comb[63:0]};
      end else begin
        tail_buf <= cfg_buf;
        tail_data[95:64] <= tail_comb[95:64];
        hout_size <= 7'd4;
        hout_data <= {224'd0, tail_comb[95:64]};
      end
    end
  end

endmodule

// Encoder rate matcher

module lgz_enc_rm (
    clk,
    rst_n,
    rm_job_valid,
    rm_job_ready,
    rm_job_k,
    rm_job_f,
    rm_job_e,
    rm_job_k0,
    rm_job_ncb,
    cw_valid,
    cw_index,
    cw_d0,
    cw_d1,
    cw_d2,
    cw_tail_valid,
    cw_tail,
    rm_load_drop,
    om_valid,
    om_ready,
    om_data,
    om_last,
    rm_out_drop
);
  `include "lgz_params.vh"
  `include "lgz_enc_rm.vh"
  `include "lgz_enc_cost.vh"

  input wire clk;
  input wire rst_n;
  input wire rm_job_valid;
  output wire rm_job_ready;
  input wire [K_W-1:0] rm_job_k;
  input wire [F_W-1:0] rm_job_f;
  input wire [E_W-1:0] rm_job_e;
  input wire [NCB_W-1:0] rm_job_k0;
  input wire [NCB_W-1:0] rm_job_ncb;
  input wire cw_valid;
  input wire [RM_GROUP_W-1:0] cw_index;
  input wire [7:0] cw_d0;
  input wire [7:0] cw_d1;
  input wire [7:0] cw_d2;
  input wire cw_tail_valid;
  input wire [RM_TAIL_W-1:0] cw_tail;
  input wire rm_load_drop;
  output wire om_valid;
  input wire om_ready;
  output wire [RM_WORD-1:0] om_data;
  output wire om_last;
  input wire rm_out_drop;

  localparam [4:0] ND_BASE = 5'd28;
  localparam [RM_INFLIGHT_W:0] ISSUE_LIMIT = RM_FIFO_DEPTH - 2;

  // Stores and their jobs
  reg [1:0] store_state[0:1];
  reg load_sel;
  reg out_sel;
  reg [F_W-1:0] job_f[0:1];
  reg [E_W-1:0] job_e[0:1];
  reg [NCB_W-1:0] job_k0[0:1];
  reg [NCB_W-1:0] job_ncb[0:1];
  reg [RM_ROW_W-1:0] job_rows[0:1];
  reg [RM_ND_W-1:0] job_nd[0:1];
  reg [1:0] job_copy;

  // Load stage 1: one group or the tail
  reg l1_group;
  reg l1_tail;
  reg [RM_GROUP_W-1:0] l1_index;
  reg [7:0] l1_d0;
  reg [7:0] l1_d1;
  reg [7:0] l1_d2;
  reg [RM_TAIL_W-1:0] l1_tail_bits;

  // Load stage 2: one matrix row in read order
  reg [RM_COLS-1:0] row_d0;
  reg [RM_COLS-1:0] row_d1;
  reg [RM_COLS-1:0] row_d2;
  wire wr_req;
  reg wr_en;
  reg wr_last;
  reg [RM_COLS-1:0] wr_d0;
  reg [RM_COLS-1:0] wr_d1;
  reg [RM_COLS-1:0] wr_d2;

  // Output engine
  reg [1:0] out_state;
  reg [RM_ROW_W-1:0] cfg_rows;
  reg [RM_POS_W-1:0] cfg_kpi;
  reg [RM_POS_W-1:0] cfg_ncb;
  reg [RM_POS_W-1:0] cfg_k0;
  reg [RM_ND_W-1:0] cfg_nd;
  reg [RM_NDF_W-1:0] cfg_ndf;
  reg [RM_WORDS_W-1:0] cfg_words;
  reg [RM_LEN_W-1:0] cfg_last_count;
  reg cfg_copy;
  reg [RM_INFLIGHT_W-1:0] inflight;

  wire job_take;
  wire loading;
  wire load_drop;
  wire [4:0] claim_nd;
  wire [RM_ROW_W-1:0] claim_rows;
  wire [NCB_W-1:0] claim_real;
  wire [RM_GROUP_W-1:0] group_oct;
  wire [RM_ROW_W-1:0] group_row;
  wire [1:0] group_quarter;
  reg [RM_COLS-1:0] full_d0;
  reg [RM_COLS-1:0] full_d1;
  reg [RM_COLS-1:0] full_d2;
  reg row_done;
  reg [RM_ROW_W-1:0] row_index;
  wire [E_W-1:0] last_bit;
  wire out_busy;
  wire out_drop;
  wire last_pop;
  wire pipe_clear;
  wire run_start;
  wire issue_ok;

  wire grp_issue;
  wire issue_region;
  wire [RM_COL_W-1:0] issue_col_a;
  wire [RM_COL_W-1:0] issue_col_b;
  wire grp_valid;
  wire grp_region;
  wire [RM_ROW_W-1:0] grp_row;
  wire [RM_LEN_W-1:0] grp_len_a;
  wire [RM_LEN_W-1:0] grp_len_b;
  wire [1:0] grp_null_xa;
  wire [1:0] grp_null_xb;
  wire grp_null_ya;
  wire grp_null_yb;
  wire grp_ytail;
  wire [RM_COL_W-1:0] grp_ytail_idx;
  wire grp_skip_first;
  wire grp_skip_last;
  wire grp_end;
  wire [RM_ROWS-1:0] st0_xa;
  wire [RM_ROWS-1:0] st0_ya;
  wire [RM_WORD-1:0] st0_xb;
  wire [RM_PAIRS-1:0] st0_yb;
  wire [RM_ROWS-1:0] st1_xa;
  wire [RM_ROWS-1:0] st1_ya;
  wire [RM_WORD-1:0] st1_xb;
  wire [RM_PAIRS-1:0] st1_yb;
  wire win_valid;
  wire [RM_WORD-1:0] win_data;
  wire [RM_WORD-1:0] win_mask;
  wire win_end;
  wire line_we;
  wire [RM_LINE_AW-1:0] line_waddr;
  wire [RM_WORD-1:0] line_wdata;
  wire line_start;
  wire [RM_LINE_BITS_W-1:0] line_size;
  wire lin_issue;
  wire lin_valid;
  wire [RM_WORD-1:0] lin_bits;
  wire [RM_LEN_W-1:0] lin_count;
  wire take;
  wire done;
  wire [RM_FIFO_AW:0] fifo_count;
  integer j;

  // Claim the free store
  assign rm_job_ready = (store_state[load_sel] == RM_ST_FREE);
  assign job_take = rm_job_valid && rm_job_ready;
  assign loading = (store_state[load_sel] == RM_ST_LOAD);
  assign load_drop = rm_load_drop && loading;

  // Derive the dummy count and the rows from K. Every LTE size is a
  // multiple of 8, so K + 4 never fills its last row.
  assign claim_nd = ND_BASE - rm_job_k[4:0];
  assign claim_rows = rm_job_k[K_W-1:5] + 1'b1;

  // Use the copy exactly where the encoder cost charges it: a small matrix
  // with E above the cost's bound on N', so no walk from the store wraps.
  assign claim_real = lgz_enc_cost_real(rm_job_k, rm_job_f, rm_job_ncb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_copy <= 2'b00;
    else if (job_take) job_copy[load_sel] <= lgz_enc_cost_copy(rm_job_k, rm_job_e, claim_real);
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_f[load_sel] <= rm_job_f;
      job_e[load_sel] <= rm_job_e;
      job_k0[load_sel] <= rm_job_k0;
      job_ncb[load_sel] <= rm_job_ncb;
      job_rows[load_sel] <= claim_rows;
      job_nd[load_sel] <= claim_nd;
    end
  end

  // Take the groups and the tail of the loading job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_group <= 1'b0;
      l1_tail  <= 1'b0;
    end else if (load_drop) begin
      l1_group <= 1'b0;
      l1_tail  <= 1'b0;
    end else begin
      l1_group <= cw_valid && loading;
      l1_tail  <= cw_tail_valid && loading;
    end
  end

  always @(posedge clk) begin
    if (cw_valid) begin
      l1_index <= cw_index;
      l1_d0 <= cw_d0;
      l1_d1 <= cw_d1;
      l1_d2 <= cw_d2;
    end
    if (cw_tail_valid) l1_tail_bits <= cw_tail;
  end

  // Place the group in the matrix. The dummy count is 4 mod 8, so a group
  // starts at column 4, 12, 20 or 28, and the group at 28 ends its row.
  assign group_oct = l1_index + {8'd0, job_nd[load_sel][4:3]};
  assign group_row = group_oct[RM_GROUP_W-1:2];
  assign group_quarter = group_oct[1:0];

  always @* begin
    full_d0   = row_d0;
    full_d1   = row_d1;
    full_d2   = row_d2;
    row_done  = 1'b0;
    row_index = group_row;
    if (l1_tail) begin
      full_d0[31:28] = l1_tail_bits[3:0];
      full_d1[31:28] = l1_tail_bits[7:4];
      full_d2[31:28] = l1_tail_bits[11:8];
      row_done = 1'b1;
      row_index = job_rows[load_sel] - 1'b1;
    end else if (l1_group) begin
      case (group_quarter)
        2'd0: begin
          full_d0[11:4] = l1_d0;
          full_d1[11:4] = l1_d1;
          full_d2[11:4] = l1_d2;
        end
        2'd1: begin
          full_d0[19:12] = l1_d0;
          full_d1[19:12] = l1_d1;
          full_d2[19:12] = l1_d2;
        end
        2'd2: begin
          full_d0[27:20] = l1_d0;
          full_d1[27:20] = l1_d1;
          full_d2[27:20] = l1_d2;
        end
        default: begin
          full_d0[31:28] = l1_d0[3:0];
          full_d1[31:28] = l1_d1[3:0];
          full_d2[31:28] = l1_d2[3:0];
          row_done = 1'b1;
        end
      endcase
    end
  end

  // Keep the partial row, and start the next row with the group's top half
  always @(posedge clk) begin
    if (l1_group && row_done) begin
      row_d0[3:0] <= l1_d0[7:4];
      row_d1[3:0] <= l1_d1[7:4];
      row_d2[3:0] <= l1_d2[7:4];
    end else if (l1_group) begin
      row_d0 <= full_d0;
      row_d1 <= full_d1;
      row_d2 <= full_d2;
    end
  end

  // Write finished rows with the columns in permuted order
  assign wr_req = (l1_group || l1_tail) && row_done && !load_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en   <= 1'b0;
      wr_last <= 1'b0;
    end else if (load_drop) begin
      wr_en   <= 1'b0;
      wr_last <= 1'b0;
    end else begin
      wr_en   <= wr_req;
      wr_last <= l1_tail;
    end
  end

  always @(posedge clk) begin
    if ((l1_group || l1_tail) && row_done) begin
      for (j = 0; j < RM_COLS; j = j + 1) begin
        wr_d0[j] <= full_d0[{j[0], j[1], j[2], j[3], j[4]}];
        wr_d1[j] <= full_d1[{j[0], j[1], j[2], j[3], j[4]}];
        wr_d2[j] <= full_d2[{j[0], j[1], j[2], j[3], j[4]}+5'd1];
      end
    end
  end

  // Track the stores
  assign out_busy = (store_state[out_sel] == RM_ST_FULL) || (store_state[out_sel] == RM_ST_OUT);
  assign out_drop = rm_out_drop && out_busy;
  assign last_pop = om_valid && om_ready && om_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_state[0] <= RM_ST_FREE;
      store_state[1] <= RM_ST_FREE;
      load_sel <= 1'b0;
      out_sel <= 1'b0;
    end else begin
      if (job_take) store_state[load_sel] <= RM_ST_LOAD;
      if (load_drop) begin
        store_state[load_sel] <= RM_ST_FREE;
      end else if (wr_en && wr_last) begin
        store_state[load_sel] <= RM_ST_FULL;
        load_sel <= !load_sel;
      end
      if (out_drop || last_pop) begin
        store_state[out_sel] <= RM_ST_FREE;
        out_sel <= !out_sel;
      end else if ((out_state == RM_OS_IDLE) && (store_state[out_sel] == RM_ST_FULL)) begin
        store_state[out_sel] <= RM_ST_OUT;
      end
    end
  end

  // Set up the output job from its store
  assign last_bit = job_e[out_sel] - 1'b1;

  always @(posedge clk) begin
    if ((out_state == RM_OS_IDLE) && (store_state[out_sel] == RM_ST_FULL)) begin
      cfg_rows <= job_rows[out_sel];
      cfg_kpi <= {2'b00, job_rows[out_sel], 5'd0};
      cfg_ncb <= job_ncb[out_sel];
      cfg_k0 <= job_k0[out_sel];
      cfg_nd <= job_nd[out_sel];
      cfg_ndf <= {2'b00, job_nd[out_sel]} + {1'b0, job_f[out_sel]};
      cfg_words <= last_bit[E_W-1:RM_WORD_LOG] + 1'b1;
      cfg_last_count <= {1'b0, last_bit[RM_WORD_LOG-1:0]} + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_copy <= 1'b0;
    end else if ((out_state == RM_OS_IDLE) && (store_state[out_sel] == RM_ST_FULL)) begin
      cfg_copy <= job_copy[out_sel];
    end
  end

  // Run the output job until its last word leaves. The pipeline is already
  // clear when the last word leaves, because the packer's done clears it.
  assign pipe_clear = out_drop || done;
  assign run_start  = (out_state == RM_OS_START) && !out_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_state <= RM_OS_IDLE;
    end else if (out_drop || last_pop) begin
      out_state <= RM_OS_IDLE;
    end else begin
      case (out_state)
        RM_OS_IDLE: if (store_state[out_sel] == RM_ST_FULL) out_state <= RM_OS_START;
        RM_OS_START: out_state <= RM_OS_RUN;
        RM_OS_RUN: if (done) out_state <= RM_OS_LAST;
        default: out_state <= RM_OS_LAST;
      endcase
    end
  end

  // Issue a group only while the queue has room for every word in flight
  assign issue_ok = ({1'b0, fifo_count} + {1'b0, inflight}) <= ISSUE_LIMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= {RM_INFLIGHT_W{1'b0}};
    end else if (pipe_clear) begin
      inflight <= {RM_INFLIGHT_W{1'b0}};
    end else begin
      inflight <= inflight + {{(RM_INFLIGHT_W - 1) {1'b0}}, grp_issue || lin_issue} -
          {{(RM_INFLIGHT_W - 1) {1'b0}}, take};
    end
  end

  lgz_enc_rm_store u_store0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_req    (wr_req && !load_sel),
      .wr_req_row(row_index),
      .wr_d0     (wr_d0),
      .wr_d1     (wr_d1),
      .wr_d2     (wr_d2),
      .rd_enable (!out_sel),
      .rd_region (issue_region),
      .rd_col_a  (issue_col_a),
      .rd_col_b  (issue_col_b),
      .rd_xa     (st0_xa),
      .rd_ya     (st0_ya),
      .rd_xb     (st0_xb),
      .rd_yb     (st0_yb)
  );

  lgz_enc_rm_store u_store1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_req    (wr_req && load_sel),
      .wr_req_row(row_index),
      .wr_d0     (wr_d0),
      .wr_d1     (wr_d1),
      .wr_d2     (wr_d2),
      .rd_enable (out_sel),
      .rd_region (issue_region),
      .rd_col_a  (issue_col_a),
      .rd_col_b  (issue_col_b),
      .rd_xa     (st1_xa),
      .rd_ya     (st1_ya),
      .rd_xb     (st1_xb),
      .rd_yb     (st1_yb)
  );

  lgz_enc_rm_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (pipe_clear),
      .start         (run_start),
      .cfg_rows      (cfg_rows),
      .cfg_kpi       (cfg_kpi),
      .cfg_ncb       (cfg_ncb),
      .cfg_k0        (cfg_k0),
      .cfg_nd        (cfg_nd),
      .cfg_ndf       (cfg_ndf),
      .cfg_circle    (cfg_copy),
      .issue_ok      (issue_ok),
      .grp_issue     (grp_issue),
      .issue_region  (issue_region),
      .issue_col_a   (issue_col_a),
      .issue_col_b   (issue_col_b),
      .grp_valid     (grp_valid),
      .grp_region    (grp_region),
      .grp_row       (grp_row),
      .grp_len_a     (grp_len_a),
      .grp_len_b     (grp_len_b),
      .grp_null_xa   (grp_null_xa),
      .grp_null_xb   (grp_null_xb),
      .grp_null_ya   (grp_null_ya),
      .grp_null_yb   (grp_null_yb),
      .grp_ytail     (grp_ytail),
      .grp_ytail_idx (grp_ytail_idx),
      .grp_skip_first(grp_skip_first),
      .grp_skip_last (grp_skip_last),
      .grp_end       (grp_end)
  );

  lgz_enc_rm_sel u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (pipe_clear),
      .grp_valid     (grp_valid),
      .grp_region    (grp_region),
      .grp_row       (grp_row),
      .grp_len_a     (grp_len_a),
      .grp_len_b     (grp_len_b),
      .grp_null_xa   (grp_null_xa),
      .grp_null_xb   (grp_null_xb),
      .grp_null_ya   (grp_null_ya),
      .grp_null_yb   (grp_null_yb),
      .grp_ytail     (grp_ytail),
      .grp_ytail_idx (grp_ytail_idx),
      .grp_skip_first(grp_skip_first),
      .grp_skip_last (grp_skip_last),
      .grp_end       (grp_end),
      .rd_xa         (st0_xa | st1_xa),
      .rd_ya         (st0_ya | st1_ya),
      .rd_xb         (st0_xb | st1_xb),
      .rd_yb         (st0_yb | st1_yb),
      .win_valid     (win_valid),
      .win_data      (win_data),
      .win_mask      (win_mask),
      .win_end       (win_end)
  );

  lgz_enc_rm_pack u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (pipe_clear),
      .flush         (out_drop),
      .start         (run_start),
      .cfg_copy      (cfg_copy),
      .cfg_words     (cfg_words),
      .cfg_last_count(cfg_last_count),
      .win_valid     (win_valid),
      .win_data      (win_data),
      .win_mask      (win_mask),
      .win_end       (win_end),
      .lin_valid     (lin_valid),
      .lin_bits      (lin_bits),
      .lin_count     (lin_count),
      .take          (take),
      .done          (done),
      .fifo_count    (fifo_count),
      .line_we       (line_we),
      .line_waddr    (line_waddr),
      .line_wdata    (line_wdata),
      .line_start    (line_start),
      .line_size     (line_size),
      .om_valid      (om_valid),
      .om_ready      (om_ready),
      .om_data       (om_data),
      .om_last       (om_last)
  );

  lgz_enc_rm_line u_line (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pipe_clear),
      .wr_en    (line_we),
      .wr_addr  (line_waddr),
      .wr_data  (line_wdata),
      .start    (line_start),
      .size     (line_size),
      .issue_ok (issue_ok),
      .lin_issue(lin_issue),
      .lin_valid(lin_valid),
      .lin_bits (lin_bits),
      .lin_count(lin_count)
  );

endmodule

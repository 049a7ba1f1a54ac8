// Descriptor checks

module lgz_job_check (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_words,
    in_encode,
    in_pr_enable,
    in_pasid,
    in_handle,
    abort_hit,
    abort_wq,
    close_valid,
    close_handle,
    out_valid,
    out_status,
    out_field,
    busy,
    job_handle
);
  `include "lgz_params.vh"
  `include "lgz_desc.vh"
  `include "lgz_rec.vh"
  `include "lgz_job.vh"

  localparam WORDS_W = 256;
  localparam CTX_NUM = 16;
  localparam CTX_W = 4;
  localparam ROWS_W = 9;
  localparam BASE_W = 15;
  localparam COL_W = 5;

  localparam [2:0] V_IDLE = 3'd0;
  localparam [2:0] V_SHAPE = 3'd1;
  localparam [2:0] V_LIMIT = 3'd2;
  localparam [2:0] V_WALK = 3'd3;
  localparam [2:0] V_DECIDE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WORDS_W-1:0] in_words;
  input wire in_encode;
  input wire in_pr_enable;
  input wire [PASID_W-1:0] in_pasid;
  input wire [HANDLE_W-1:0] in_handle;
  input wire abort_hit;
  input wire abort_wq;
  input wire close_valid;
  input wire [HANDLE_W-1:0] close_handle;
  output reg out_valid;
  output reg [7:0] out_status;
  output reg [7:0] out_field;
  output wire busy;
  output wire [HANDLE_W-1:0] job_handle;

  reg [2:0] state;
  reg [WORDS_W-1:0] words;
  reg [PASID_W-1:0] pasid;
  reg [HANDLE_W-1:0] handle;
  reg encode;
  reg pr_enable;
  reg aborted;
  reg row_aborted;

  // Descriptor fields
  wire [DESC_OPCODE_W-1:0] opcode = words[DESC_OPCODE_LSB+:DESC_OPCODE_W];
  wire [DESC_STOP_W-1:0] stop = words[DESC_STOP_LSB+:DESC_STOP_W];
  wire tb_first = words[DESC_TB_FIRST];
  wire tb_last = words[DESC_TB_LAST];
  wire tb_member = words[DESC_TB];
  wire [CTX_W-1:0] tb_ctx = words[DESC_TB_CTX_LSB+:DESC_TB_CTX_W];
  wire [K_W-1:0] k_size = words[DESC_K_LSB+:K_W];
  wire [F_W-1:0] filler = words[DESC_F_LSB+:F_W];
  wire [HI_W-1:0] half_iters = words[DESC_HI_LSB+:HI_W];
  wire [K_W-1:0] f1 = words[DESC_F1_LSB+:K_W];
  wire [K_W-1:0] f2 = words[DESC_F2_LSB+:K_W];
  wire [E_W-1:0] e_len = words[DESC_E_LSB+:E_W];
  wire [WIN_W-1:0] window = words[DESC_WIN_LSB+:WIN_W];
  wire [NCB_W-1:0] k0 = words[DESC_K0_LSB+:NCB_W];
  wire [NCB_W-1:0] ncb = words[DESC_NCB_LSB+:NCB_W];
  wire crc_attach = words[DESC_CRC_ATTACH];
  wire block_on_fault = words[DESC_BLOCK_ON_FAULT];

  // Field checks that need no arithmetic
  reg bad_opcode;
  reg bad_k;
  reg bad_f;
  reg bad_e;
  reg bad_ncb;
  reg bad_empty;
  reg bad_k0;
  reg bad_half_iters;
  reg bad_window;
  reg bad_reserved;
  reg bad_stop;
  reg bad_qpp;
  reg bad_pr;

  // Circular-buffer shape
  reg [ROWS_W-1:0] rows;
  reg [BASE_W-1:0] null_limit;
  reg [COL_W-1:0] column;
  reg [BASE_W-1:0] base;

  // TB contexts
  reg [CTX_NUM-1:0] ctx_open;
  reg [PASID_W-1:0] ctx_pasid[0:CTX_NUM-1];
  reg [HANDLE_W-1:0] ctx_handle[0:CTX_NUM-1];

  wire k_in_range;
  wire k_on_step;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the row count above bit 5 is kept.
  wire [K_W:0] k_padded;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BASE_W-1:0] k_pi;
  wire [BASE_W-1:0] ncb_max;
  wire [BASE_W-1:0] dummies;
  wire [COL_W-1:0] column_perm;
  wire signed [BASE_W:0] column_gap;
  wire [1:0] column_nulls;
  wire column_empty;
  wire [BASE_W-1:0] first_position;
  wire ctx_ok;
  wire decide_ok;
  wire row_hit;
  wire ctx_apply;
  integer ci;

  assign in_ready = (state == V_IDLE);
  assign busy = (state != V_IDLE);
  assign job_handle = handle;

  // LTE block sizes by range and step
  assign k_in_range = (k_size >= 13'd40) && (k_size <= 13'd6144);
  assign k_on_step  = (k_size <= 13'd512)  ? (k_size[2:0] == 3'd0) :
                      (k_size <= 13'd1024) ? (k_size[3:0] == 4'd0) :
                      (k_size <= 13'd2048) ? (k_size[4:0] == 5'd0) :
                                             (k_size[5:0] == 6'd0);

  // Sub-block interleaver rows and limits
  assign k_padded = {1'b0, k_size} + 14'd35;
  assign k_pi = {1'b0, rows, 5'd0};
  assign ncb_max = k_pi + {rows, 6'd0};
  assign dummies = k_pi - {2'b00, k_size} - 15'd4;

  // NULL rows of one permuted column, at most three below the limit
  assign column_perm = {column[0], column[1], column[2], column[3], column[4]};
  assign column_gap = $signed({1'b0, null_limit}) - $signed({11'd0, column_perm});
  assign column_nulls = (column_gap <= 0)  ? 2'd0 :
                        (column_gap <= 32) ? 2'd1 :
                        (column_gap <= 64) ? 2'd2 : 2'd3;
  assign column_empty = ({7'd0, column_nulls} >= rows);
  assign first_position = base + {13'd0, column_nulls};

  // TB context rule
  assign ctx_ok = !tb_member ? !(tb_first || tb_last) :
                  tb_first ? !ctx_open[tb_ctx] :
                  (ctx_open[tb_ctx] && (ctx_pasid[tb_ctx] == pasid));
  assign decide_ok = !(bad_opcode || bad_k || bad_f || bad_e || bad_ncb || bad_empty ||
                       bad_k0 || bad_half_iters || bad_window || bad_reserved || bad_stop ||
                       !ctx_ok || bad_qpp || bad_pr);

  // Apply the context rules also to a job that a work-queue abort ends here.
  // A row abort closes its PASID's contexts, so a job it hits opens none.
  // The abort of the job's row counts from its command cycle, because the
  // close then misses a context that this job opens in the same cycle.
  assign row_hit = (abort_hit && !abort_wq) || (close_valid && (close_handle == handle));
  assign ctx_apply = tb_member && decide_ok && !(row_aborted || row_hit);

  // Sequence the checks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= V_IDLE;
      aborted <= 1'b0;
      row_aborted <= 1'b0;
      out_valid <= 1'b0;
      out_status <= ST_OK;
      out_field <= 8'd0;
    end else begin
      out_valid <= 1'b0;
      if (busy && abort_hit) aborted <= 1'b1;
      if (busy && row_hit) row_aborted <= 1'b1;
      case (state)
        V_IDLE: begin
          if (in_valid) begin
            aborted <= 1'b0;
            row_aborted <= 1'b0;
            state <= V_SHAPE;
          end
        end
        V_SHAPE: state <= V_LIMIT;
        V_LIMIT: state <= (bad_opcode || bad_k || bad_f || bad_e) ? V_DECIDE : V_WALK;
        V_WALK: begin
          if (!column_empty || (column == 5'd31) || bad_ncb) state <= V_DECIDE;
        end
        default: begin
          out_valid <= 1'b1;
          state <= V_IDLE;
          if (aborted || abort_hit) begin
            out_status <= ST_ABORTED;
            out_field  <= 8'd0;
          end else if (decide_ok) begin
            out_status <= ST_OK;
            out_field  <= 8'd0;
          end else begin
            out_status <= ST_DESC_ERROR;
            if (bad_opcode) out_field <= FIELD_OPCODE;
            else if (bad_k) out_field <= FIELD_K;
            else if (bad_f) out_field <= FIELD_F;
            else if (bad_e) out_field <= FIELD_E;
            else if (bad_ncb) out_field <= FIELD_NCB;
            else if (bad_empty) out_field <= FIELD_NCB_EMPTY;
            else if (bad_k0) out_field <= FIELD_K0;
            else if (bad_half_iters) out_field <= FIELD_HALF_ITERS;
            else if (bad_window) out_field <= FIELD_WINDOW;
            else if (bad_reserved) out_field <= FIELD_RESERVED;
            else if (bad_stop) out_field <= FIELD_STOP;
            else if (!ctx_ok) out_field <= FIELD_TB_CTX;
            else if (bad_qpp) out_field <= FIELD_QPP;
            else out_field <= FIELD_PR;
          end
        end
      endcase
    end
  end

  // Capture the job
  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      words <= in_words;
      pasid <= in_pasid;
      handle <= in_handle;
      encode <= in_encode;
      pr_enable <= in_pr_enable;
    end
  end

  // Evaluate the fields
  always @(posedge clk) begin
    case (state)
      V_SHAPE: begin
        bad_opcode <= (opcode != (encode ? OP_ENCODE : OP_DECODE));
        bad_k <= !(k_in_range && k_on_step);
        bad_f <= ({7'd0, filler} >= k_size) ||
                 (encode && crc_attach && (({7'd0, filler} + 13'd24) >= k_size));
        bad_e <= (e_len == {E_W{1'b0}});
        bad_half_iters <= !encode && ((half_iters < 5'd2) || (half_iters > 5'd16));
        bad_window <= !encode && (window[0] || (window < 7'd16) || (window > 7'd64));
        bad_reserved <= (|(words & DESC_RSVD_MASK)) ||
                        (encode && (|(words[31:0] & DESC_DEC_ONLY_MASK)));
        bad_stop <= (stop == 2'd3) || ((stop == STOP_TB) && !(tb_member && tb_last));
        bad_qpp <= (f1 >= k_size) || (f2 >= k_size);
        bad_pr <= block_on_fault && !pr_enable;
        bad_empty <= 1'b0;
        rows <= k_padded[K_W:5];
        column <= {COL_W{1'b0}};
        base <= {BASE_W{1'b0}};
      end
      V_LIMIT: begin
        bad_ncb <= (ncb == {NCB_W{1'b0}}) || (ncb > ncb_max);
        bad_k0 <= (k0 >= ncb);
        null_limit <= dummies + {9'd0, filler};
      end
      V_WALK: begin
        if (!column_empty || (column == 5'd31)) begin
          bad_empty <= (ncb <= first_position);
        end else begin
          base   <= base + {6'd0, rows};
          column <= column + 1'b1;
        end
      end
      default: ;
    endcase
  end

  // Open and close TB contexts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open <= {CTX_NUM{1'b0}};
    end else begin
      if ((state == V_DECIDE) && ctx_apply) begin
        if (tb_first || tb_last) ctx_open[tb_ctx] <= tb_first && !tb_last;
      end
      if (close_valid) begin
        for (ci = 0; ci < CTX_NUM; ci = ci + 1) begin
          if (ctx_handle[ci] == close_handle) ctx_open[ci] <= 1'b0;
        end
      end
    end
  end

  // Record the owner
  always @(posedge clk) begin
    if ((state == V_DECIDE) && ctx_apply && tb_first) begin
      ctx_pasid[tb_ctx]  <= pasid;
      ctx_handle[tb_ctx] <= handle;
    end
  end

endmodule

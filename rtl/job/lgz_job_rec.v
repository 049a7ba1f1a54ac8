// Completion record writer

module lgz_job_rec (
    clk,
    rst_n,
    start_valid,
    start_ready,
    job_handle,
    job_pasid,
    job_priv,
    job_wq,
    job_rec_addr,
    job_irq,
    job_vector,
    job_tag,
    job_status,
    job_field,
    job_flags,
    job_pr,
    job_half_iters,
    job_bytes,
    job_addr,
    job_cycles,
    retire,
    rec_cmd_valid,
    rec_cmd_ready,
    rec_cmd_pasid,
    rec_cmd_priv,
    rec_cmd_addr,
    rec_cmd_len,
    rec_wr_valid,
    rec_wr_ready,
    rec_wr_data,
    rec_done_valid,
    rec_done_status,
    rec_cancel,
    ret_valid,
    ret_handle,
    ev_record,
    ev_status,
    ev_half_iters,
    jlog_valid,
    jlog_code,
    jlog_reason,
    jlog_wq,
    jlog_pasid,
    irq_valid,
    irq_ready,
    irq_vector,
    irq_pasid,
    cfg_err_vector,
    cfg_err_enable
);
  `include "lgz_params.vh"
  `include "lgz_rec.vh"

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_CMD = 3'd1;
  localparam [2:0] R_DATA = 3'd2;
  localparam [2:0] R_WAIT = 3'd3;
  localparam [2:0] R_NOTE = 3'd4;
  localparam [2:0] R_IRQ = 3'd5;
  localparam [2:0] R_ERR_IRQ = 3'd6;
  localparam [LEN_W-1:0] REC_BYTES = 32;

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  output wire start_ready;
  input wire [HANDLE_W-1:0] job_handle;
  input wire [PASID_W-1:0] job_pasid;
  input wire job_priv;
  input wire [WQ_W-1:0] job_wq;
  input wire [ADDR_W-1:0] job_rec_addr;
  input wire job_irq;
  input wire [VECTOR_W-1:0] job_vector;
  input wire [31:0] job_tag;
  input wire [7:0] job_status;
  input wire [7:0] job_field;
  input wire [3:0] job_flags;
  input wire [PR_OUT_W-1:0] job_pr;
  input wire [HI_W-1:0] job_half_iters;
  input wire [31:0] job_bytes;
  input wire [ADDR_W-1:0] job_addr;
  input wire [31:0] job_cycles;
  output wire retire;
  output wire rec_cmd_valid;
  input wire rec_cmd_ready;
  output wire [PASID_W-1:0] rec_cmd_pasid;
  output wire rec_cmd_priv;
  output wire [ADDR_W-1:0] rec_cmd_addr;
  output wire [LEN_W-1:0] rec_cmd_len;
  output wire rec_wr_valid;
  input wire rec_wr_ready;
  output wire [BEAT_W-1:0] rec_wr_data;
  input wire rec_done_valid;
  input wire [DMA_STATUS_W-1:0] rec_done_status;
  output wire rec_cancel;
  output reg ret_valid;
  output reg [HANDLE_W-1:0] ret_handle;
  output reg ev_record;
  output reg [7:0] ev_status;
  output reg [HI_W-1:0] ev_half_iters;
  output reg jlog_valid;
  output reg [7:0] jlog_code;
  output reg [3:0] jlog_reason;
  output reg [WQ_W-1:0] jlog_wq;
  output reg [PASID_W-1:0] jlog_pasid;
  output wire irq_valid;
  input wire irq_ready;
  output wire [VECTOR_W-1:0] irq_vector;
  output wire [PASID_W-1:0] irq_pasid;
  input wire [VECTOR_W-1:0] cfg_err_vector;
  input wire cfg_err_enable;

  reg [2:0] state;
  reg [REC_W-1:0] record;
  reg [HANDLE_W-1:0] handle;
  reg [PASID_W-1:0] pasid;
  reg priv;
  reg [WQ_W-1:0] wq;
  reg [ADDR_W-1:0] rec_addr;
  reg irq_wanted;
  reg [VECTOR_W-1:0] vector;
  reg write_failed;

  wire err_irq_wanted = write_failed && cfg_err_enable;
  wire [REC_W-1:0] record_next;

  // Lay out the record
  assign record_next[REC_STATUS_LSB+:8] = job_status;
  assign record_next[REC_FIELD_LSB+:8] = job_field;
  assign record_next[REC_FLAGS_LSB+:4] = job_flags;
  assign record_next[REC_PR_LSB+:REC_PR_W] = job_pr;
  assign record_next[23:22] = 2'd0;
  assign record_next[REC_HI_LSB+:HI_W] = job_half_iters;
  assign record_next[30:29] = 2'd0;
  assign record_next[REC_DONE] = 1'b1;
  assign record_next[REC_BYTES_LSB+:32] = job_bytes;
  assign record_next[REC_FAULT_ADDR_LSB+:ADDR_W] = job_addr;
  assign record_next[REC_CYCLES_LSB+:32] = job_cycles;
  assign record_next[REC_TAG_LSB+:32] = job_tag;
  assign record_next[REC_PASID_LSB+:PASID_W] = job_pasid;
  assign record_next[215:212] = 4'd0;
  assign record_next[REC_WQ_LSB+:WQ_W] = job_wq;
  assign record_next[REC_W-1:219] = {(REC_W - 219) {1'b0}};

  // Free the entry in the cycle the last step ends
  assign retire = ((state == R_NOTE) && !irq_wanted && !err_irq_wanted) ||
                  ((state == R_IRQ) && irq_ready && !err_irq_wanted) ||
                  ((state == R_ERR_IRQ) && irq_ready);

  // Record stream
  assign start_ready = (state == R_IDLE);
  assign rec_cmd_valid = (state == R_CMD);
  assign rec_cmd_pasid = pasid;
  assign rec_cmd_priv = priv;
  assign rec_cmd_addr = rec_addr;
  assign rec_cmd_len = REC_BYTES;
  assign rec_wr_valid = (state == R_DATA);
  assign rec_wr_data = {{(BEAT_W - REC_W) {1'b0}}, record};
  assign rec_cancel = 1'b0;

  // Interrupt messages
  assign irq_valid = (state == R_IRQ) || (state == R_ERR_IRQ);
  assign irq_vector = (state == R_ERR_IRQ) ? cfg_err_vector : vector;
  assign irq_pasid = (state == R_ERR_IRQ) ? {PASID_W{1'b0}} : pasid;

  // Capture the retiring job
  always @(posedge clk) begin
    if (start_valid && start_ready) begin
      record <= record_next;
      handle <= job_handle;
      pasid <= job_pasid;
      priv <= job_priv;
      wq <= job_wq;
      rec_addr <= job_rec_addr;
      irq_wanted <= job_irq;
      vector <= job_vector;
    end
  end

  // Step through write, notice and interrupts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= R_IDLE;
      write_failed <= 1'b0;
      ret_valid <= 1'b0;
      ret_handle <= {HANDLE_W{1'b0}};
      ev_record <= 1'b0;
      ev_status <= 8'd0;
      ev_half_iters <= {HI_W{1'b0}};
      jlog_valid <= 1'b0;
      jlog_code <= 8'd0;
      jlog_reason <= 4'd0;
      jlog_wq <= {WQ_W{1'b0}};
      jlog_pasid <= {PASID_W{1'b0}};
    end else begin
      ret_valid  <= 1'b0;
      ev_record  <= 1'b0;
      jlog_valid <= 1'b0;
      case (state)
        R_IDLE: begin
          if (start_valid) state <= R_CMD;
        end
        R_CMD: begin
          if (rec_cmd_ready) state <= R_DATA;
        end
        R_DATA: begin
          if (rec_wr_ready) state <= R_WAIT;
        end
        R_WAIT: begin
          if (rec_done_valid) begin
            write_failed <= (rec_done_status != DMA_OK);
            ret_valid <= 1'b1;
            ret_handle <= handle;
            ev_record <= 1'b1;
            ev_status <= record[REC_STATUS_LSB+:8];
            ev_half_iters <= record[REC_HI_LSB+:HI_W];
            if (rec_done_status != DMA_OK) begin
              jlog_valid <= 1'b1;
              jlog_code <= (rec_done_status == DMA_FAULT) ? LOG_REC_FAULT : LOG_REC_BUS_ERROR;
              jlog_reason <= 4'd0;
              jlog_wq <= wq;
              jlog_pasid <= pasid;
            end
            state <= R_NOTE;
          end
        end
        R_NOTE: begin
          if (irq_wanted) state <= R_IRQ;
          else if (err_irq_wanted) state <= R_ERR_IRQ;
          else state <= R_IDLE;
        end
        R_IRQ: begin
          if (irq_ready) begin
            if (err_irq_wanted) state <= R_ERR_IRQ;
            else state <= R_IDLE;
          end
        end
        default: begin
          if (irq_ready) state <= R_IDLE;
        end
      endcase
    end
  end

endmodule

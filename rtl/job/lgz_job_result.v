// Job outcomes for the records

module lgz_job_result (
    clk,
    check_sel,
    check_status,
    check_field,
    abort_sel,
    rdm_end_sel,
    rdm_done_aborted,
    rdm_done_status,
    rdm_done_stream,
    rdm_done_bytes,
    rdm_done_addr,
    rdm_done_pr,
    dec_end_sel,
    dec_done_aborted,
    dec_done_status,
    dec_done_flags,
    dec_done_half_iters,
    dec_done_cycles,
    dec_done_bytes,
    dec_done_addr,
    dec_done_pr,
    enc_end_sel,
    enc_done_aborted,
    enc_done_status,
    enc_done_stream,
    enc_done_cycles,
    enc_done_bytes,
    enc_done_addr,
    enc_done_pr,
    read_entry,
    read_status,
    read_field,
    read_flags,
    read_half_iters,
    read_bytes,
    read_addr,
    read_cycles,
    read_pr
);
  `include "lgz_params.vh"
  `include "lgz_rec.vh"

  parameter DEC_NUM = 2;
  parameter ENTRY_NUM = JOB_NUM;

  input wire clk;
  input wire [ENTRY_NUM-1:0] check_sel;
  input wire [7:0] check_status;
  input wire [7:0] check_field;
  input wire [ENTRY_NUM-1:0] abort_sel;
  input wire [DEC_NUM*ENTRY_NUM-1:0] rdm_end_sel;
  input wire [DEC_NUM-1:0] rdm_done_aborted;
  input wire [DEC_NUM*DMA_STATUS_W-1:0] rdm_done_status;
  input wire [DEC_NUM*8-1:0] rdm_done_stream;
  input wire [DEC_NUM*32-1:0] rdm_done_bytes;
  input wire [DEC_NUM*ADDR_W-1:0] rdm_done_addr;
  input wire [DEC_NUM*PR_OUT_W-1:0] rdm_done_pr;
  input wire [DEC_NUM*ENTRY_NUM-1:0] dec_end_sel;
  input wire [DEC_NUM-1:0] dec_done_aborted;
  input wire [DEC_NUM*DMA_STATUS_W-1:0] dec_done_status;
  input wire [DEC_NUM*4-1:0] dec_done_flags;
  input wire [DEC_NUM*HI_W-1:0] dec_done_half_iters;
  input wire [DEC_NUM*32-1:0] dec_done_cycles;
  input wire [DEC_NUM*32-1:0] dec_done_bytes;
  input wire [DEC_NUM*ADDR_W-1:0] dec_done_addr;
  input wire [DEC_NUM*PR_OUT_W-1:0] dec_done_pr;
  input wire [ENTRY_NUM-1:0] enc_end_sel;
  input wire enc_done_aborted;
  input wire [DMA_STATUS_W-1:0] enc_done_status;
  input wire [7:0] enc_done_stream;
  input wire [31:0] enc_done_cycles;
  input wire [31:0] enc_done_bytes;
  input wire [ADDR_W-1:0] enc_done_addr;
  input wire [PR_OUT_W-1:0] enc_done_pr;
  input wire [JOB_W-1:0] read_entry;
  output wire [7:0] read_status;
  output wire [7:0] read_field;
  output wire [3:0] read_flags;
  output wire [HI_W-1:0] read_half_iters;
  output wire [31:0] read_bytes;
  output wire [ADDR_W-1:0] read_addr;
  output wire [31:0] read_cycles;
  output wire [PR_OUT_W-1:0] read_pr;

  reg [7:0] entry_status[0:ENTRY_NUM-1];
  reg [7:0] entry_field[0:ENTRY_NUM-1];
  reg [3:0] entry_flags[0:ENTRY_NUM-1];
  reg [HI_W-1:0] entry_half_iters[0:ENTRY_NUM-1];
  reg [31:0] entry_bytes[0:ENTRY_NUM-1];
  reg [ADDR_W-1:0] entry_addr[0:ENTRY_NUM-1];
  reg [31:0] entry_cycles[0:ENTRY_NUM-1];
  reg [PR_OUT_W-1:0] entry_pr[0:ENTRY_NUM-1];
  integer i;
  integer p;

  assign read_status = entry_status[read_entry];
  assign read_field = entry_field[read_entry];
  assign read_flags = entry_flags[read_entry];
  assign read_half_iters = entry_half_iters[read_entry];
  assign read_bytes = entry_bytes[read_entry];
  assign read_addr = entry_addr[read_entry];
  assign read_cycles = entry_cycles[read_entry];
  assign read_pr = entry_pr[read_entry];

  // Record each job's outcome. A FAULT keeps the page request outcome of
  // its stream; every other status has pr 0.
  always @(posedge clk) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      if (abort_sel[i]) entry_status[i] <= ST_ABORTED;
      if (check_sel[i]) begin
        entry_status[i] <= check_status;
        entry_field[i] <= check_field;
        entry_flags[i] <= 4'd0;
        entry_half_iters[i] <= {HI_W{1'b0}};
        entry_bytes[i] <= 32'd0;
        entry_addr[i] <= {ADDR_W{1'b0}};
        entry_cycles[i] <= 32'd0;
        entry_pr[i] <= PR_OUT_NONE;
      end
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (rdm_end_sel[p*ENTRY_NUM+i]) begin
          if (rdm_done_aborted[p]) begin
            entry_status[i] <= ST_ABORTED;
          end else if (rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_FAULT) begin
            entry_status[i] <= ST_FAULT;
            entry_field[i]  <= rdm_done_stream[p*8+:8];
            entry_bytes[i]  <= rdm_done_bytes[p*32+:32];
            entry_addr[i]   <= rdm_done_addr[p*ADDR_W+:ADDR_W];
            entry_pr[i]     <= rdm_done_pr[p*PR_OUT_W+:PR_OUT_W];
          end else if (rdm_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_BUS_ERROR) begin
            entry_status[i] <= ST_BUS_ERROR;
            entry_field[i]  <= rdm_done_stream[p*8+:8];
          end
        end
        if (dec_end_sel[p*ENTRY_NUM+i]) begin
          if (dec_done_aborted[p]) begin
            entry_status[i] <= ST_ABORTED;
          end else if (dec_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_FAULT) begin
            entry_status[i] <= ST_FAULT;
            entry_field[i]  <= STREAM_OUTPUT;
            entry_bytes[i]  <= dec_done_bytes[p*32+:32];
            entry_addr[i]   <= dec_done_addr[p*ADDR_W+:ADDR_W];
            entry_pr[i]     <= dec_done_pr[p*PR_OUT_W+:PR_OUT_W];
          end else if (dec_done_status[p*DMA_STATUS_W+:DMA_STATUS_W] == DMA_BUS_ERROR) begin
            entry_status[i] <= ST_BUS_ERROR;
            entry_field[i]  <= STREAM_OUTPUT;
          end else begin
            entry_status[i] <= ST_OK;
            entry_flags[i] <= dec_done_flags[p*4+:4];
            entry_half_iters[i] <= dec_done_half_iters[p*HI_W+:HI_W];
            entry_cycles[i] <= dec_done_cycles[p*32+:32];
            entry_bytes[i] <= dec_done_bytes[p*32+:32];
          end
        end
      end
      if (enc_end_sel[i]) begin
        if (enc_done_aborted) begin
          entry_status[i] <= ST_ABORTED;
        end else if (enc_done_status == DMA_FAULT) begin
          entry_status[i] <= ST_FAULT;
          entry_field[i]  <= enc_done_stream;
          entry_bytes[i]  <= enc_done_bytes;
          entry_addr[i]   <= enc_done_addr;
          entry_pr[i]     <= enc_done_pr;
        end else if (enc_done_status == DMA_BUS_ERROR) begin
          entry_status[i] <= ST_BUS_ERROR;
          entry_field[i]  <= enc_done_stream;
        end else begin
          entry_status[i] <= ST_OK;
          entry_cycles[i] <= enc_done_cycles;
          entry_bytes[i]  <= enc_done_bytes;
        end
      end
    end
  end

endmodule

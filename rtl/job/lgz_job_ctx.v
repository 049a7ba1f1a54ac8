// Transport-block CRC contexts

module lgz_job_ctx (
    clk,
    rst_n,
    join_valid,
    join_entry,
    join_ctx,
    join_first,
    done_valid,
    done_entry,
    done_crc,
    done_shift,
    ended,
    pending,
    clear,
    read_entry,
    read_value
);
  `include "lgz_params.vh"

  parameter DEC_NUM = 2;
  parameter ENTRY_NUM = JOB_NUM;

  localparam CTX_NUM = 16;
  localparam CTX_W = 4;
  localparam CRC_W = 24;
  localparam [CRC_W-1:0] POLY = 24'h864CFB;
  localparam [ENTRY_NUM-1:0] ONE_HOT = 1;

  input wire clk;
  input wire rst_n;
  input wire join_valid;
  input wire [JOB_W-1:0] join_entry;
  input wire [CTX_W-1:0] join_ctx;
  input wire join_first;
  input wire [DEC_NUM-1:0] done_valid;
  input wire [DEC_NUM*JOB_W-1:0] done_entry;
  input wire [DEC_NUM*CRC_W-1:0] done_crc;
  input wire [DEC_NUM*CRC_W-1:0] done_shift;
  input wire [ENTRY_NUM-1:0] ended;
  output reg [ENTRY_NUM-1:0] pending;
  output wire [ENTRY_NUM-1:0] clear;
  input wire [JOB_W-1:0] read_entry;
  output wire [CRC_W-1:0] read_value;

  // Running values
  reg [CRC_W-1:0] ctx_value[0:CTX_NUM-1];

  // Per entry: its context, the earlier entries it waits for, its result
  reg [CTX_W-1:0] entry_ctx[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] entry_first;
  reg [ENTRY_NUM-1:0] entry_fold;
  reg [ENTRY_NUM-1:0] wait_mask[0:ENTRY_NUM-1];
  reg [CRC_W-1:0] entry_crc[0:ENTRY_NUM-1];
  reg [CRC_W-1:0] entry_shift[0:ENTRY_NUM-1];

  // Event in its second cycle
  reg event_valid;
  reg [ENTRY_NUM-1:0] event_sel;
  reg event_fold;
  reg [CTX_W-1:0] event_ctx;
  reg [CRC_W-1:0] event_base;
  reg [CRC_W-1:0] event_shift;
  reg [CRC_W-1:0] event_crc;

  wire [ENTRY_NUM-1:0] join_sel = join_valid ? (ONE_HOT << join_entry) : {ENTRY_NUM{1'b0}};
  wire [ENTRY_NUM-1:0] settle_sel = event_valid ? event_sel : {ENTRY_NUM{1'b0}};
  wire [ENTRY_NUM-1:0] same_ctx;
  wire [ENTRY_NUM-1:0] due;
  wire [ENTRY_NUM-1:0] pick;
  reg [CTX_W-1:0] pick_ctx;
  reg [CRC_W-1:0] pick_crc;
  reg [CRC_W-1:0] pick_shift;
  reg pick_fold;
  reg pick_first;
  integer i;
  integer p;

  `include "lgz_gf2.vh"

  // Find the entries whose turn it is
  genvar e;
  generate
    for (e = 0; e < ENTRY_NUM; e = e + 1) begin : g_entry
      assign same_ctx[e] = pending[e] && (entry_ctx[e] == join_ctx);
      assign clear[e] = (wait_mask[e] == {ENTRY_NUM{1'b0}});
      assign due[e] = pending[e] && ended[e] && clear[e] && !settle_sel[e];
    end
  endgenerate
  assign read_value = ctx_value[entry_ctx[read_entry]];

  // Take the lowest due entry; due entries never share a context
  assign pick = due & (~due + 1'b1);

  always @(*) begin
    pick_ctx   = {CTX_W{1'b0}};
    pick_crc   = {CRC_W{1'b0}};
    pick_shift = {CRC_W{1'b0}};
    pick_fold  = 1'b0;
    pick_first = 1'b0;
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      if (pick[i]) begin
        pick_ctx   = pick_ctx | entry_ctx[i];
        pick_crc   = pick_crc | entry_crc[i];
        pick_shift = pick_shift | entry_shift[i];
        pick_fold  = pick_fold | entry_fold[i];
        pick_first = pick_first | entry_first[i];
      end
    end
  end

  // Join, wait, fold or settle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {ENTRY_NUM{1'b0}};
      entry_fold <= {ENTRY_NUM{1'b0}};
      entry_first <= {ENTRY_NUM{1'b0}};
      event_valid <= 1'b0;
      event_sel <= {ENTRY_NUM{1'b0}};
      event_fold <= 1'b0;
      event_ctx <= {CTX_W{1'b0}};
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        wait_mask[i] <= {ENTRY_NUM{1'b0}};
        entry_ctx[i] <= {CTX_W{1'b0}};
      end
      for (i = 0; i < CTX_NUM; i = i + 1) ctx_value[i] <= {CRC_W{1'b0}};
    end else begin
      pending <= (pending & ~settle_sel) | join_sel;
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (join_sel[i]) begin
          wait_mask[i]   <= same_ctx & ~settle_sel & ~join_sel;
          entry_ctx[i]   <= join_ctx;
          entry_first[i] <= join_first;
          entry_fold[i]  <= 1'b0;
        end else begin
          wait_mask[i] <= wait_mask[i] & ~settle_sel;
        end
        for (p = 0; p < DEC_NUM; p = p + 1) begin
          if (done_valid[p] && (done_entry[p*JOB_W+:JOB_W] == i[JOB_W-1:0])) entry_fold[i] <= 1'b1;
        end
      end
      event_valid <= |pick;
      event_sel   <= pick;
      event_fold  <= pick_fold;
      event_ctx   <= pick_ctx;
      if (event_valid && event_fold) begin
        ctx_value[event_ctx] <= gf_mul(event_base, event_shift, POLY) ^ event_crc;
      end
    end
  end

  // Keep each result until its turn
  always @(posedge clk) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      for (p = 0; p < DEC_NUM; p = p + 1) begin
        if (done_valid[p] && (done_entry[p*JOB_W+:JOB_W] == i[JOB_W-1:0])) begin
          entry_crc[i]   <= done_crc[p*CRC_W+:CRC_W];
          entry_shift[i] <= done_shift[p*CRC_W+:CRC_W];
        end
      end
    end
    event_base  <= pick_first ? {CRC_W{1'b0}} : ctx_value[pick_ctx];
    event_shift <= pick_shift;
    event_crc   <= pick_crc;
  end

endmodule

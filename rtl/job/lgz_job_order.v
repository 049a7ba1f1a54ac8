// Job table age and flow order

module lgz_job_order (
    clk,
    rst_n,
    alloc_valid,
    alloc_entry,
    alloc_live,
    alloc_flow,
    retire_valid,
    retire_entry,
    pick_mask,
    pick_sel,
    flow_clear
);
  `include "lgz_params.vh"

  parameter ENTRY_NUM = JOB_NUM;
  parameter PICKS = 1;

  localparam [ENTRY_NUM-1:0] ONE_HOT = 1;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire [JOB_W-1:0] alloc_entry;
  input wire [ENTRY_NUM-1:0] alloc_live;
  input wire [ENTRY_NUM-1:0] alloc_flow;
  input wire retire_valid;
  input wire [JOB_W-1:0] retire_entry;
  input wire [PICKS*ENTRY_NUM-1:0] pick_mask;
  output wire [PICKS*ENTRY_NUM-1:0] pick_sel;
  output wire [ENTRY_NUM-1:0] flow_clear;

  // Entries older than each entry, and the older ones of its own flow
  reg [ENTRY_NUM-1:0] older[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] flow_wait[0:ENTRY_NUM-1];

  wire [ENTRY_NUM-1:0] alloc_sel = alloc_valid ? (ONE_HOT << alloc_entry) : {ENTRY_NUM{1'b0}};
  wire [ENTRY_NUM-1:0] retire_sel = retire_valid ? (ONE_HOT << retire_entry) : {ENTRY_NUM{1'b0}};
  integer i;

  // Pick the entry of a mask that no other entry of the mask is older than
  genvar g;
  genvar e;
  generate
    for (g = 0; g < PICKS; g = g + 1) begin : g_pick
      for (e = 0; e < ENTRY_NUM; e = e + 1) begin : g_entry
        assign pick_sel[g*ENTRY_NUM+e] = pick_mask[g*ENTRY_NUM+e] &&
                                         !(|(older[e] & pick_mask[g*ENTRY_NUM+:ENTRY_NUM]));
      end
    end
    for (e = 0; e < ENTRY_NUM; e = e + 1) begin : g_flow
      assign flow_clear[e] = (flow_wait[e] == {ENTRY_NUM{1'b0}});
    end
  endgenerate

  // Fill a row at allocation and clear a column at retirement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        older[i] <= {ENTRY_NUM{1'b0}};
        flow_wait[i] <= {ENTRY_NUM{1'b0}};
      end
    end else begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (alloc_sel[i]) begin
          older[i] <= alloc_live & ~alloc_sel & ~retire_sel;
          flow_wait[i] <= alloc_live & alloc_flow & ~alloc_sel & ~retire_sel;
        end else begin
          older[i] <= older[i] & ~retire_sel;
          flow_wait[i] <= flow_wait[i] & ~retire_sel;
        end
      end
    end
  end

endmodule

// Dispatch order of one engine

module lgz_job_order (
    clk,
    rst_n,
    push_valid,
    push_entry,
    pop_valid,
    count,
    head_valid,
    head_entry,
    walk_step,
    walk_has,
    walk_entry,
    pick_mask,
    pick_valid,
    pick_entry
);
  `include "lgz_params.vh"

  parameter WALKS = 1;
  parameter PICKS = 1;

  localparam POS_W = JOB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  input wire [JOB_W-1:0] push_entry;
  input wire pop_valid;
  output wire [POS_W-1:0] count;
  output wire head_valid;
  output wire [JOB_W-1:0] head_entry;
  input wire [WALKS-1:0] walk_step;
  output wire [WALKS-1:0] walk_has;
  output wire [WALKS*JOB_W-1:0] walk_entry;
  input wire [PICKS*JOB_NUM-1:0] pick_mask;
  output wire [PICKS-1:0] pick_valid;
  output wire [PICKS*JOB_W-1:0] pick_entry;

  reg [JOB_W-1:0] order[0:JOB_NUM-1];
  reg [POS_W-1:0] head;
  reg [POS_W-1:0] tail;
  reg [POS_W-1:0] walk_pos[0:WALKS-1];
  integer i;

  // Oldest entry of a mask, scanning from the head
  function [JOB_W:0] oldest;
    input [JOB_NUM-1:0] mask;
    input [JOB_W-1:0] from;
    input [POS_W-1:0] used;
    integer k;
    reg [JOB_W-1:0] pos;
    begin
      oldest = {(JOB_W + 1) {1'b0}};
      for (k = JOB_NUM - 1; k >= 0; k = k - 1) begin
        pos = from + k[JOB_W-1:0];
        if ((k < used) && mask[order[pos]]) oldest = {1'b1, order[pos]};
      end
    end
  endfunction

  assign count = tail - head;
  assign head_valid = (head != tail);
  assign head_entry = order[head[JOB_W-1:0]];

  // Walk pointers and mask picks
  genvar g;
  generate
    for (g = 0; g < WALKS; g = g + 1) begin : g_walk
      assign walk_has[g] = (walk_pos[g] != tail);
      assign walk_entry[g*JOB_W+:JOB_W] = order[walk_pos[g][JOB_W-1:0]];
    end
    for (g = 0; g < PICKS; g = g + 1) begin : g_pick
      wire [JOB_W:0] found = oldest(pick_mask[g*JOB_NUM+:JOB_NUM], head[JOB_W-1:0], count);
      assign pick_valid[g] = found[JOB_W];
      assign pick_entry[g*JOB_W+:JOB_W] = found[JOB_W-1:0];
    end
  endgenerate

  // Push, pop and walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {POS_W{1'b0}};
      tail <= {POS_W{1'b0}};
      for (i = 0; i < WALKS; i = i + 1) walk_pos[i] <= {POS_W{1'b0}};
      for (i = 0; i < JOB_NUM; i = i + 1) order[i] <= {JOB_W{1'b0}};
    end else begin
      if (push_valid) begin
        order[tail[JOB_W-1:0]] <= push_entry;
        tail <= tail + 1'b1;
      end
      if (pop_valid) head <= head + 1'b1;
      for (i = 0; i < WALKS; i = i + 1) begin
        if (walk_step[i]) walk_pos[i] <= walk_pos[i] + 1'b1;
      end
    end
  end

endmodule

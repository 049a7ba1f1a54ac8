// HARQ image order checker

// Earlier is taken from the order of the start handshakes of the rate dematchers, which the
// job unit takes in dispatch order, one per cycle. A dematcher opens its HARQ streams only for
// the job it runs, its most recent start, so each command takes the sequence number of that
// start. A write stream keeps its number until its done, also after the next start.
module lgz_harq_chk #(
    parameter int PIPES  = 2,
    parameter bit REPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [PIPES-1:0] start_valid,
    input logic [PIPES-1:0] start_ready,
    input logic [PIPES-1:0] hrd_cmd_valid,
    input logic [PIPES-1:0] hrd_cmd_ready,
    input logic [PIPES*20-1:0] hrd_cmd_pasid,
    input logic [PIPES*64-1:0] hrd_cmd_addr,
    input logic [PIPES*32-1:0] hrd_cmd_len,
    input logic [PIPES-1:0] hwr_cmd_valid,
    input logic [PIPES-1:0] hwr_cmd_ready,
    input logic [PIPES*20-1:0] hwr_cmd_pasid,
    input logic [PIPES*64-1:0] hwr_cmd_addr,
    input logic [PIPES*32-1:0] hwr_cmd_len,
    input logic [PIPES-1:0] hwr_done_valid
);
  int failures = 0;

  // Number the starts
  longint next_number;
  longint latest[PIPES];
  logic write_open[PIPES];
  longint write_number[PIPES];
  logic [19:0] write_pasid[PIPES];
  logic [63:0] write_first[PIPES];
  logic [63:0] write_last[PIPES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_number <= 0;
      for (int p = 0; p < PIPES; p++) begin
        latest[p] <= -1;
        write_open[p] <= 1'b0;
        write_number[p] <= -1;
        write_pasid[p] <= 20'd0;
        write_first[p] <= 64'd0;
        write_last[p] <= 64'd0;
      end
    end else begin
      longint number;
      number = next_number;
      for (int p = 0; p < PIPES; p++) begin
        if (start_valid[p] && start_ready[p]) begin
          latest[p] <= number;
          number = number + 1;
        end
      end
      next_number <= number;

      // Follow each HARQ write stream from its command to its done
      for (int p = 0; p < PIPES; p++) begin
        if (hwr_cmd_valid[p] && hwr_cmd_ready[p]) begin
          write_open[p]   <= 1'b1;
          write_number[p] <= latest[p];
          write_pasid[p]  <= hwr_cmd_pasid[p*20+:20];
          write_first[p]  <= hwr_cmd_addr[p*64+:64];
          write_last[p]   <= hwr_cmd_addr[p*64+:64] + 64'(hwr_cmd_len[p*32+:32]) - 64'd1;
        end else if (hwr_done_valid[p]) begin
          write_open[p] <= 1'b0;
        end
      end
    end
  end

  // Tell whether two byte ranges share a byte. A range whose last byte lies below its first
  // wraps past the top of the address space and is split in two.
  localparam logic [63:0] TOP = 64'hFFFF_FFFF_FFFF_FFFF;

  function automatic logic plain_meet(logic [63:0] first_a, logic [63:0] last_a,
                                      logic [63:0] first_b, logic [63:0] last_b);
    return (first_a <= last_b) && (first_b <= last_a);
  endfunction

  function automatic logic ranges_meet(logic [63:0] first_a, logic [63:0] last_a,
                                       logic [63:0] first_b, logic [63:0] last_b);
    logic a_wraps = last_a < first_a;
    logic b_wraps = last_b < first_b;
    logic meet;
    if (a_wraps && b_wraps) meet = 1'b1;
    else if (a_wraps)
      meet = plain_meet(first_a, TOP, first_b, last_b) || plain_meet(0, last_a, first_b, last_b);
    else if (b_wraps)
      meet = plain_meet(first_b, TOP, first_a, last_a) || plain_meet(0, last_b, first_a, last_a);
    else meet = plain_meet(first_a, last_a, first_b, last_b);
    return meet;
  endfunction

  // Find, for each read command, an open write of an earlier job on the same bytes
  logic [PIPES-1:0] conflict;
  int conflict_pipe[PIPES];
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      logic [63:0] first;
      logic [63:0] last;
      first = hrd_cmd_addr[p*64+:64];
      last = first + 64'(hrd_cmd_len[p*32+:32]) - 64'd1;
      conflict[p] = 1'b0;
      conflict_pipe[p] = -1;
      for (int q = 0; q < PIPES; q++) begin
        if (write_open[q] && (write_number[q] < latest[p]) &&
            (write_pasid[q] == hrd_cmd_pasid[p*20+:20]) &&
            ranges_meet(
                write_first[q], write_last[q], first, last
            )) begin
          conflict[p] = 1'b1;
          conflict_pipe[p] = q;
        end
      end
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      hrd_cmd_valid[p] && hrd_cmd_ready[p] |-> !conflict[p])
    else begin
      failures++;
      if (REPORT) begin
        $error("pipeline %0d opened a HARQ read while pipeline %0d still writes the image", p,
               conflict_pipe[p]);
      end else begin
        $display("[harq] pipeline %0d opened a HARQ read while pipeline %0d still writes the image",
                 p, conflict_pipe[p]);
      end
    end
  end
endmodule

// The wire names are those of the top level's unit interfaces, so the bind holds for one
// and two pipelines.
bind lgz_fec lgz_harq_chk #(
    .PIPES($bits(rdm_start_ready))
) u_harq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start_valid   (job_rdm_start_valid),
    .start_ready   (rdm_start_ready),
    .hrd_cmd_valid (rdm_hrd_cmd_valid),
    .hrd_cmd_ready (rdm_hrd_cmd_ready),
    .hrd_cmd_pasid (rdm_hrd_cmd_pasid),
    .hrd_cmd_addr  (rdm_hrd_cmd_addr),
    .hrd_cmd_len   (rdm_hrd_cmd_len),
    .hwr_cmd_valid (rdm_hwr_cmd_valid),
    .hwr_cmd_ready (rdm_hwr_cmd_ready),
    .hwr_cmd_pasid (rdm_hwr_cmd_pasid),
    .hwr_cmd_addr  (rdm_hwr_cmd_addr),
    .hwr_cmd_len   (rdm_hwr_cmd_len),
    .hwr_done_valid(rdm_hwr_done_valid)
);

// HARQ image order checker

// A job holds its HARQ image from its start handshake. Its write is pending from the start,
// when it has harq_out, until the done of its HARQ write stream, and its read is pending, when
// it has harq_in, until the done of its HARQ read stream. Either ends at the job's done if the
// stream never opens. Earlier is taken from the order of the start handshakes, which the job
// unit gives jobs on one image in dispatch order. A dematcher opens its HARQ streams only for
// the job it runs, its most recent start, and a write stream that outlives that job belongs
// to the job that opened it. A job's own HARQ write opens only after its own HARQ read has
// ended with OK.
module lgz_harq_chk #(
    parameter int PIPES  = 2,
    parameter bit REPORT = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [PIPES-1:0] start_valid,
    input logic [PIPES-1:0] start_ready,
    input logic [PIPES*4-1:0] start_job,
    input logic [PIPES*512-1:0] start_desc,
    input logic [PIPES*20-1:0] start_pasid,
    input logic [PIPES-1:0] done_valid,
    input logic [PIPES*4-1:0] done_job,
    input logic [PIPES-1:0] hrd_cmd_valid,
    input logic [PIPES-1:0] hrd_cmd_ready,
    input logic [PIPES-1:0] hrd_done_valid,
    input logic [PIPES*2-1:0] hrd_done_status,
    input logic [PIPES-1:0] hwr_cmd_valid,
    input logic [PIPES-1:0] hwr_cmd_ready,
    input logic [PIPES-1:0] hwr_done_valid
);
  localparam int JOBS = 16;
  localparam int HARQ_IN = 10;
  localparam int HARQ_OUT = 11;
  localparam int K_LSB = 32;
  localparam int HARQ_ADDR_LSB = 320;

  int failures = 0;

  // Jobs by index, with their images and pending streams
  longint number[JOBS];
  logic live[JOBS];
  logic [19:0] pasid[JOBS];
  logic [63:0] first[JOBS];
  logic [63:0] last[JOBS];
  logic read_pending[JOBS];
  logic write_pending[JOBS];
  logic harq_in[JOBS];
  logic read_ok[JOBS];

  // The job that each pipeline runs, and the job of its open streams
  int running[PIPES];
  int reader[PIPES];
  int writer[PIPES];
  longint next_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_number <= 0;
      for (int j = 0; j < JOBS; j++) begin
        live[j] <= 1'b0;
        read_pending[j] <= 1'b0;
        write_pending[j] <= 1'b0;
        harq_in[j] <= 1'b0;
        read_ok[j] <= 1'b0;
      end
      for (int p = 0; p < PIPES; p++) begin
        running[p] <= -1;
        reader[p]  <= -1;
        writer[p]  <= -1;
      end
    end else begin
      longint count;
      count = next_number;

      // End the streams and the jobs
      for (int p = 0; p < PIPES; p++) begin
        if (hrd_done_valid[p] && reader[p] >= 0) begin
          read_pending[reader[p]] <= 1'b0;
          read_ok[reader[p]] <= (hrd_done_status[p*2+:2] == 2'd0);
          reader[p] <= -1;
        end
        if (hwr_done_valid[p] && writer[p] >= 0) begin
          write_pending[writer[p]] <= 1'b0;
          writer[p] <= -1;
        end
        if (done_valid[p]) begin
          int j;
          j = int'(done_job[p*4+:4]);
          live[j] <= 1'b0;
          read_pending[j] <= 1'b0;
          write_pending[j] <= 1'b0;
        end
      end

      // Open the streams of the running job
      for (int p = 0; p < PIPES; p++) begin
        if (hrd_cmd_valid[p] && hrd_cmd_ready[p]) reader[p] <= running[p];
        if (hwr_cmd_valid[p] && hwr_cmd_ready[p]) writer[p] <= running[p];
      end

      // Number the starts and take their images
      for (int p = 0; p < PIPES; p++) begin
        if (start_valid[p] && start_ready[p]) begin
          int j;
          logic [511:0] desc;
          j = int'(start_job[p*4+:4]);
          desc = start_desc[p*512+:512];
          running[p] <= j;
          number[j] <= count;
          count = count + 1;
          live[j] <= 1'b1;
          pasid[j] <= start_pasid[p*20+:20];
          first[j] <= desc[HARQ_ADDR_LSB+:64];
          last[j] <= desc[HARQ_ADDR_LSB+:64] + 64'(desc[K_LSB+:13]) * 64'd3 + 64'd11;
          read_pending[j] <= desc[HARQ_IN];
          write_pending[j] <= desc[HARQ_OUT];
          harq_in[j] <= desc[HARQ_IN];
          read_ok[j] <= 1'b0;
        end
      end
      next_number <= count;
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

  // Find, for each HARQ command, an earlier job of the PASID on the same bytes whose write, or
  // for a write command whose read, is still pending
  logic [PIPES-1:0] read_conflict;
  logic [PIPES-1:0] write_conflict;
  int read_blocker[PIPES];
  int write_blocker[PIPES];
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      int j;
      j = running[p];
      read_conflict[p] = 1'b0;
      write_conflict[p] = 1'b0;
      read_blocker[p] = -1;
      write_blocker[p] = -1;
      if (j >= 0) begin
        for (int e = 0; e < JOBS; e++) begin
          if (live[e] && (e != j) && (number[e] < number[j]) && (pasid[e] == pasid[j]) &&
              ranges_meet(
                  first[e], last[e], first[j], last[j]
              )) begin
            if (write_pending[e]) begin
              read_conflict[p] = 1'b1;
              read_blocker[p] = e;
            end
            if (write_pending[e] || read_pending[e]) begin
              write_conflict[p] = 1'b1;
              write_blocker[p] = e;
            end
          end
        end
      end
    end
  end

  // Find, for each HARQ write command, whether the running job's own HARQ read has not yet
  // ended with OK
  logic [PIPES-1:0] own_read_open;
  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      int j;
      j = running[p];
      own_read_open[p] = (j >= 0) && harq_in[j] && !read_ok[j];
    end
  end

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      hrd_cmd_valid[p] && hrd_cmd_ready[p] |-> !read_conflict[p])
    else begin
      failures++;
      if (REPORT) begin
        lgz_check_pkg::fail();
        $error("pipeline %0d opened a HARQ read of job %0d while earlier job %0d still writes the image",
               p, running[p], read_blocker[p]);
      end else begin
        $display("[harq] pipeline %0d opened a HARQ read of job %0d while earlier job %0d still writes the image",
                 p, running[p], read_blocker[p]);
      end
    end

    a_write_after_access :
    assert property (@(posedge clk) disable iff (!rst_n)
      hwr_cmd_valid[p] && hwr_cmd_ready[p] |-> !write_conflict[p])
    else begin
      failures++;
      if (REPORT) begin
        lgz_check_pkg::fail();
        $error("pipeline %0d opened a HARQ write of job %0d while earlier job %0d still uses the image",
               p, running[p], write_blocker[p]);
      end else begin
        $display("[harq] pipeline %0d opened a HARQ write of job %0d while earlier job %0d still uses the image",
                 p, running[p], write_blocker[p]);
      end
    end

    a_write_after_own_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      hwr_cmd_valid[p] && hwr_cmd_ready[p] |-> !own_read_open[p])
    else begin
      failures++;
      if (REPORT) begin
        lgz_check_pkg::fail();
        $error("pipeline %0d opened a HARQ write of job %0d before its HARQ read ended with OK", p,
               running[p]);
      end else begin
        $display(
            "[harq] pipeline %0d opened a HARQ write of job %0d before its HARQ read ended with OK",
            p, running[p]);
      end
    end
  end
endmodule

// The wire names are those of the top level's unit interfaces, so the bind holds for one
// and two pipelines.
bind lgz_fec lgz_harq_chk #(
    .PIPES($bits(rdm_start_ready))
) u_harq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_valid    (job_rdm_start_valid),
    .start_ready    (rdm_start_ready),
    .start_job      (job_rdm_start_job),
    .start_desc     (job_rdm_start_desc),
    .start_pasid    (job_rdm_start_pasid),
    .done_valid     (rdm_done_valid),
    .done_job       (rdm_done_job),
    .hrd_cmd_valid  (rdm_hrd_cmd_valid),
    .hrd_cmd_ready  (rdm_hrd_cmd_ready),
    .hrd_done_valid (rdm_hrd_done_valid),
    .hrd_done_status(rdm_hrd_done_status),
    .hwr_cmd_valid  (rdm_hwr_cmd_valid),
    .hwr_cmd_ready  (rdm_hwr_cmd_ready),
    .hwr_done_valid (rdm_hwr_done_valid)
);

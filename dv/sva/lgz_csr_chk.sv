// Register file checker

module lgz_csr_chk #(
    parameter int DEC_NUM = 2
) (
    input wire clk,
    input wire rst_n,
    input wire psel,
    input wire penable,
    input wire pwrite,
    input wire [11:0] paddr,
    input wire [31:0] pwdata,
    input wire [3:0] pstrb,
    input wire pready,
    input wire pslverr,
    input wire [31:0] prdata,
    input wire [DEC_NUM-1:0] stat_dec_start,
    input wire [DEC_NUM-1:0] stat_dec_busy,
    input wire [3:0] cfg_pr_alloc,
    input wire [3:0] cfg_pr_pool_dec,
    input wire [3:0] cfg_pr_pool_enc,
    input wire ptab_req,
    input wire ptab_ack,
    input wire cmd_valid,
    input wire cmd_busy,
    input wire cmd_done
);

  // APB protocol
  a_enable_in_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else begin
    lgz_check_pkg::fail();
    $error("penable without psel");
  end

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else begin
    lgz_check_pkg::fail();
    $error("APB setup phase not followed by an access phase");
  end

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else begin
    lgz_check_pkg::fail();
    $error("APB address or direction changed between setup and access");
  end

  // Hold the data and strobes of a write only. APB4 defines neither for a
  // read, and the block ignores both there.
  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable && pwrite |=> $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else begin
    lgz_check_pkg::fail();
    $error("APB write data or strobes changed between setup and access");
  end

  a_wait_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else begin
    lgz_check_pkg::fail();
    $error("pready high in the first access cycle");
  end

  // Mark a setup phase seen out of reset. An access set up while the reset
  // synchronizer runs may wait longer (interface specification, Reset).
  logic setup_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_live <= 1'b0;
    else setup_live <= psel && !penable;
  end

  a_ready_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready && setup_live |=> pready)
  else begin
    lgz_check_pkg::fail();
    $error("pready low in the second access cycle");
  end

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else begin
    lgz_check_pkg::fail();
    $error("access phase held after pready");
  end

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable)
  else begin
    lgz_check_pkg::fail();
    $error("pslverr outside an access phase");
  end

  // Constant registers, read in the cycle that completes the access
  logic read_done;
  logic write_done;
  logic [11:0] word_addr;
  assign word_addr = {paddr[11:2], 2'b00};
  assign read_done  = psel && penable && pready && !pwrite;
  assign write_done = psel && penable && pready && pwrite && !pslverr;

  a_caps_pipelines :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && word_addr == 12'h004 |-> !pslverr && prdata[11:8] == DEC_NUM[3:0])
  else begin
    lgz_check_pkg::fail();
    $error("CAPS gives %0d decoder pipelines, the build has %0d", prdata[11:8], DEC_NUM);
  end

  a_version :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && word_addr == 12'h00C |-> !pslverr && prdata == 32'h0001_0002)
  else begin
    lgz_check_pkg::fail();
    $error("VERSION reads %h", prdata);
  end

  // Page request capacity and limits
  localparam int PR_CAPACITY = 4 * DEC_NUM + 2;
  logic access_done;
  logic alloc_bad;
  logic pool_bad;
  assign access_done = psel && penable && pready;
  assign alloc_bad = pwdata[3:0] == 4'd0 || pwdata[3:0] > 4'(PR_CAPACITY);
  assign pool_bad = pwdata[3:0] == 4'd0 || pwdata[3:0] > 4'd14 || pwdata[11:8] == 4'd0 ||
                    pwdata[11:8] > 4'd14;

  a_caps_pr_capacity :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_done && word_addr == 12'h004 |-> prdata[23:20] == 4'(PR_CAPACITY))
  else begin
    lgz_check_pkg::fail();
    $error("CAPS gives a page request capacity of %0d, expected %0d", prdata[23:20], PR_CAPACITY);
  end

  a_pr_alloc_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_done && pwrite && word_addr == 12'h034 && alloc_bad |-> pslverr)
  else begin
    lgz_check_pkg::fail();
    $error("PR_ALLOC write of %0d accepted", pwdata[3:0]);
  end

  a_pr_pool_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_done && pwrite && word_addr == 12'h038 && pool_bad |-> pslverr)
  else begin
    lgz_check_pkg::fail();
    $error("PR_POOL write of %h accepted", pwdata);
  end

  a_pr_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_pr_alloc != 4'd0 && cfg_pr_alloc <= 4'(PR_CAPACITY))
  else begin
    lgz_check_pkg::fail();
    $error("PR_ALLOC holds %0d", cfg_pr_alloc);
  end

  a_pr_pool_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_pr_pool_dec != 4'd0 && cfg_pr_pool_dec <= 4'd14 && cfg_pr_pool_enc != 4'd0 &&
    cfg_pr_pool_enc <= 4'd14)
  else begin
    lgz_check_pkg::fail();
    $error("PR_POOL holds %0d and %0d", cfg_pr_pool_dec, cfg_pr_pool_enc);
  end

  // An accepted write takes effect at the end of its access
  a_pr_alloc_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_done && word_addr == 12'h034 |=> cfg_pr_alloc == $past(pwdata[3:0]))
  else begin
    lgz_check_pkg::fail();
    $error("PR_ALLOC holds %0d after a write of %0d", cfg_pr_alloc, $past(pwdata[3:0]));
  end

  a_pr_pool_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_done && word_addr == 12'h038 |=>
      cfg_pr_pool_dec == $past(pwdata[3:0]) && cfg_pr_pool_enc == $past(pwdata[11:8]))
  else begin
    lgz_check_pkg::fail();
    $error("PR_POOL holds %0d and %0d after a write of %h", cfg_pr_pool_dec, cfg_pr_pool_enc,
           $past(pwdata));
  end

  // Pipeline statistics: a write clears a counter, and the events of the
  // write's own cycle count from the new value
  // Packed, because Verilator refuses $past of an unpacked element
  logic [1:0][31:0] dec_jobs;
  logic [1:0][31:0] dec_busy;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_jobs <= '0;
      dec_busy <= '0;
    end else begin
      for (int p = 0; p < DEC_NUM; p++) begin
        if (write_done && word_addr == 12'h240 + 8 * p) dec_jobs[p] <= 32'(stat_dec_start[p]);
        else dec_jobs[p] <= dec_jobs[p] + 32'(stat_dec_start[p]);
        if (write_done && word_addr == 12'h244 + 8 * p) dec_busy[p] <= 32'(stat_dec_busy[p]);
        else dec_busy[p] <= dec_busy[p] + 32'(stat_dec_busy[p]);
      end
    end
  end

  // Read data is taken one cycle ahead of pready
  for (genvar p = 0; p < 2; p++) begin : g_dec
    if (p < DEC_NUM) begin : g_present
      a_dec_jobs_read :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_done && word_addr == 12'h240 + 8 * p |-> !pslverr && prdata == $past(dec_jobs[p]))
      else begin
        lgz_check_pkg::fail();
        $error("STAT_DEC_JOBS(%0d) reads %0d, expected %0d", p, prdata, $past(dec_jobs[p]));
      end

      a_dec_busy_read :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_done && word_addr == 12'h244 + 8 * p |-> !pslverr && prdata == $past(dec_busy[p]))
      else begin
        lgz_check_pkg::fail();
        $error("STAT_DEC_BUSY(%0d) reads %0d, expected %0d", p, prdata, $past(dec_busy[p]));
      end
    end else begin : g_absent
      a_dec_unmapped :
      assert property (@(posedge clk) disable iff (!rst_n)
        psel && penable && pready && (word_addr == 12'h240 + 8 * p || word_addr == 12'h244 + 8 * p) |-> pslverr)
      else begin
        lgz_check_pkg::fail();
        $error("statistics of missing pipeline %0d answered without PSLVERR", p);
      end
    end
  end

  // Requests to the portal and the job unit
  a_ptab_reply :
  assert property (@(posedge clk) disable iff (!rst_n) ptab_ack |-> $past(ptab_req))
  else begin
    lgz_check_pkg::fail();
    $error("table reply without a request");
  end

  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |=> !cmd_valid)
  else begin
    lgz_check_pkg::fail();
    $error("cmd_valid longer than one cycle");
  end

  a_cmd_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |=> !cmd_done)
  else begin
    lgz_check_pkg::fail();
    $error("cmd_done in the cycle after a command");
  end

endmodule

module lgz_csr_errlog_chk (
    input wire clk,
    input wire rst_n,
    input wire first_valid,
    input wire second_valid,
    input wire third_valid,
    input wire pop,
    input wire [4:0] count,
    input wire overflow
);

  // Log bounds and accounting
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 16)
  else begin
    lgz_check_pkg::fail();
    $error("error log holds %0d entries", count);
  end

  // Count the pushes and the pop of each cycle
  int unsigned pushes;
  int unsigned expected_count;
  assign pushes = int'(first_valid) + int'(second_valid) + int'(third_valid);
  assign expected_count = int'(count) + pushes - int'(pop && count != 0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    1'b1 |=> count == $past(expected_count) || ($past(expected_count) > 16 && count == 16 && overflow))
  else begin
    lgz_check_pkg::fail();
    $error("error log count %0d does not follow pushes and pops", count);
  end

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   count == 16 && !pop && (first_valid || second_valid || third_valid) |=> overflow)
  else begin
    lgz_check_pkg::fail();
    $error("push into a full log without the overflow mark");
  end

endmodule

bind lgz_csr lgz_csr_chk #(
    .DEC_NUM(DEC_NUM)
) u_lgz_csr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .pslverr  (pslverr),
    .prdata   (prdata),
    .stat_dec_start(stat_dec_start),
    .stat_dec_busy(stat_dec_busy),
    .cfg_pr_alloc(cfg_pr_alloc),
    .cfg_pr_pool_dec(cfg_pr_pool_dec),
    .cfg_pr_pool_enc(cfg_pr_pool_enc),
    .ptab_req (ptab_req),
    .ptab_ack (ptab_ack),
    .cmd_valid(cmd_valid),
    .cmd_busy (cmd_busy),
    .cmd_done (cmd_done)
);

bind lgz_csr_errlog lgz_csr_errlog_chk u_lgz_csr_errlog_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_valid (first_valid),
    .second_valid(second_valid),
    .third_valid (third_valid),
    .pop         (pop),
    .count       (count),
    .overflow    (overflow)
);

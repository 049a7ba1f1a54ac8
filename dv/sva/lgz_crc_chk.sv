// CRC unit checker

module lgz_crc_chk (
    clk,
    rst_n,
    in_valid,
    in_last,
    verdict_valid,
    prep_start,
    prep_busy,
    job_load
);
  `include "lgz_params.vh"

  // Failed checks, read by the testbench at the end
  int failures = 0;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_last;
  input wire verdict_valid;
  input wire prep_start;
  input wire prep_busy;
  input wire job_load;

  verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_last |-> ##CRC_LAT verdict_valid)
  else begin
    failures++;
    $error("no verdict CRC_LAT cycles after the last hard bit");
  end

  verdict_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> $past(
      in_valid && in_last, CRC_LAT
  ))
  else begin
    failures++;
    $error("verdict without a last hard bit CRC_LAT cycles before");
  end

  prep_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> !prep_busy)
  else begin
    failures++;
    $error("table preparation started while busy");
  end

  tables_ready_at_load :
  assert property (@(posedge clk) disable iff (!rst_n) job_load |-> !prep_busy)
  else begin
    failures++;
    $error("job loaded while its tables are still being filled");
  end

endmodule

bind lgz_crc lgz_crc_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_last      (in_last),
    .verdict_valid(verdict_valid),
    .prep_start   (prep_start),
    .prep_busy    (prep_busy),
    .job_load     (job_load)
);

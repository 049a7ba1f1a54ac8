// CRC unit checker

module lgz_crc_chk (
    clk,
    rst_n,
    in_valid,
    in_last,
    verdict_valid,
    verdict_crc,
    verdict_shift,
    base_pending,
    prep_start,
    prep_busy,
    prep_table_set,
    prep_set,
    active_set,
    job_load,
    job_table_set
);
  `include "lgz_params.vh"
  `include "lgz_core.vh"

  // Failed checks, read by the testbench at the end
  int failures = 0;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_last;
  input wire verdict_valid;
  input wire [CRC_W-1:0] verdict_crc;
  input wire [CRC_W-1:0] verdict_shift;
  input wire base_pending;
  input wire prep_start;
  input wire prep_busy;
  input wire prep_table_set;
  input wire prep_set;
  input wire active_set;
  input wire job_load;
  input wire job_table_set;

  verdict_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_last |-> ##CRC_LAT verdict_valid)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("no verdict CRC_LAT cycles after the last hard bit");
  end

  verdict_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> $past(
      in_valid && in_last, CRC_LAT
  ))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("verdict without a last hard bit CRC_LAT cycles before");
  end

  // The payload CRC and x^len go out with every verdict, and x^len of a
  // generator with a constant term is never zero
  verdict_values_known :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !$isunknown(
      verdict_crc
  ) && !$isunknown(
      verdict_shift
  ) && verdict_shift != 0)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("verdict with an unknown payload CRC or a zero or unknown shift");
  end

  // The given context is shifted by x^len before the job's first hard bits
  context_before_bits :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !job_load && !base_pending)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("hard bits arrived before the start context was shifted");
  end

  // A restart while busy abandons a set that no job is about to load
  prep_restart_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
    prep_start && prep_busy |-> !(job_load && job_table_set == prep_set))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("table preparation restarted over the set of the loading job");
  end

  tables_ready_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_load |-> !(prep_busy && prep_set == job_table_set) &&
      !(prep_start && prep_table_set == job_table_set))
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job loaded while its tables are still being filled");
  end

  // A fill for the next job leaves the tables of the decoding job alone
  fill_beside_reads :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && prep_busy |-> prep_set != active_set)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("table set %0d filled while the decoding job reads it", prep_set);
  end

  cover_fill_while_decoding :
  cover property (@(posedge clk) in_valid && prep_busy);

endmodule

bind lgz_crc lgz_crc_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in_valid),
    .in_last       (in_last),
    .verdict_valid (verdict_valid),
    .verdict_crc   (verdict_crc),
    .verdict_shift (verdict_shift),
    .base_pending  (base_pending),
    .prep_start    (prep_start),
    .prep_busy     (prep_busy),
    .prep_table_set(prep_table_set),
    .prep_set      (prep_set),
    .active_set    (active_set),
    .job_load      (job_load),
    .job_table_set (job_table_set)
);

// Preparation unit checker
module lgz_dec_prep_chk (
    clk,
    rst_n,
    job_load,
    load_set,
    ready,
    match,
    request,
    request_buf,
    pending
);
  // Failed checks, read by the testbench at the end
  int failures = 0;

  input wire clk;
  input wire rst_n;
  input wire job_load;
  input wire load_set;
  input wire [1:0] ready;
  input wire match;
  input wire request;
  input wire request_buf;
  input wire pending;

  // The loading job's tables are complete and were made from its own fields
  load_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) job_load |-> ready[load_set] && match)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("job loaded from buffer %0d without its own prepared tables", load_set);
  end

  // The buffer of a started job is not handed out again before it loads
  no_request_on_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    request && pending |-> request_buf != load_set)
  else begin
    failures++;
    lgz_check_pkg::fail();
    $error("preparation requested for buffer %0d, which a started job holds", request_buf);
  end

  cover_prepared_before_start :
  cover property (@(posedge clk) job_load && (load_set ? $past(ready[1], 4) : $past(ready[0], 4)));

endmodule

bind lgz_dec_prep lgz_dec_prep_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_load   (job_load),
    .load_set   (load_set),
    .ready      (ready),
    .match      (param[load_set] == check_param),
    .request    (request),
    .request_buf(prep_buf),
    .pending    (pending)
);

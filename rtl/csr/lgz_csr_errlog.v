// Error log FIFO

module lgz_csr_errlog (
    clk,
    rst_n,
    first_valid,
    first_entry,
    second_valid,
    second_entry,
    third_valid,
    third_entry,
    pop,
    count,
    overflow,
    head_entry
);
  `include "lgz_regs.vh"

  parameter ENTRY_W = 35;

  localparam PTR_W = 4;
  localparam [ERRLOG_COUNT_W-1:0] FULL = ERRLOG_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire first_valid;
  input wire [ENTRY_W-1:0] first_entry;
  input wire second_valid;
  input wire [ENTRY_W-1:0] second_entry;
  input wire third_valid;
  input wire [ENTRY_W-1:0] third_entry;
  input wire pop;
  output reg [ERRLOG_COUNT_W-1:0] count;
  output reg overflow;
  output wire [ENTRY_W-1:0] head_entry;

  reg [ENTRY_W-1:0] entries[0:ERRLOG_DEPTH-1];
  reg [PTR_W-1:0] write_ptr;
  reg [PTR_W-1:0] read_ptr;

  wire empty = (count == {ERRLOG_COUNT_W{1'b0}});
  wire take_pop = pop && !empty;
  wire [ERRLOG_COUNT_W-1:0] space = FULL - count + {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_pop};
  wire take_first = first_valid && (space != {ERRLOG_COUNT_W{1'b0}});
  wire take_second = second_valid && (space > {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_first});
  wire [ERRLOG_COUNT_W-1:0] taken_two = {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_first} +
                                        {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_second};
  wire take_third = third_valid && (space > taken_two);
  wire lost = (first_valid && !take_first) || (second_valid && !take_second) ||
              (third_valid && !take_third);
  wire [ERRLOG_COUNT_W-1:0] count_next = count + taken_two +
                                         {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_third} -
                                         {{(ERRLOG_COUNT_W - 1) {1'b0}}, take_pop};
  wire [PTR_W-1:0] second_ptr = write_ptr + {{(PTR_W - 1) {1'b0}}, take_first};
  wire [PTR_W-1:0] third_ptr = second_ptr + {{(PTR_W - 1) {1'b0}}, take_second};

  assign head_entry = empty ? {ENTRY_W{1'b0}} : entries[read_ptr];

  // Store the portal entry, then the job entry, then the page request entry
  always @(posedge clk) begin
    if (take_first) entries[write_ptr] <= first_entry;
    if (take_second) entries[second_ptr] <= second_entry;
    if (take_third) entries[third_ptr] <= third_entry;
  end

  // Count entries and losses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr <= {PTR_W{1'b0}};
      count <= {ERRLOG_COUNT_W{1'b0}};
      overflow <= 1'b0;
    end else begin
      write_ptr <= third_ptr + {{(PTR_W - 1) {1'b0}}, take_third};
      if (take_pop) read_ptr <= read_ptr + 1'b1;
      count <= count_next;

      // Keep the overflow mark until a pop empties the log
      if (lost) overflow <= 1'b1;
      else if (take_pop && (count_next == {ERRLOG_COUNT_W{1'b0}})) overflow <= 1'b0;
    end
  end

endmodule

// HARQ image wait masks

module lgz_job_wait (
    clk,
    rst_n,
    range_valid,
    range_first,
    range_k,
    join_valid,
    join_entry,
    join_harq,
    same_pasid,
    image_live,
    harq_clear
);
  `include "lgz_params.vh"

  parameter ENTRY_NUM = JOB_NUM;
  // Image address bits compared; builds compare all, the formal harness
  // fewer, with the upper address bits held at 0
  parameter IMAGE_W = ADDR_W;

  localparam [ENTRY_NUM-1:0] ONE_HOT = 1;
  localparam LAST_W = IMAGE_W + 1;
  localparam [LAST_W-1:0] IMAGE_TAIL = 11;

  input wire clk;
  input wire rst_n;
  input wire range_valid;
  input wire [ADDR_W-1:0] range_first;
  input wire [K_W-1:0] range_k;
  input wire join_valid;
  input wire [JOB_W-1:0] join_entry;
  input wire join_harq;
  input wire [ENTRY_NUM-1:0] same_pasid;
  input wire [ENTRY_NUM-1:0] image_live;
  output wire [ENTRY_NUM-1:0] harq_clear;

  // Image of the job in the checks
  reg [IMAGE_W-1:0] check_first;
  reg [K_W-1:0] check_k;
  reg [LAST_W-1:0] check_last;

  // Image of each entry, and the earlier entries whose image it waits for
  reg [ENTRY_NUM-1:0] entry_harq;
  reg [IMAGE_W-1:0] entry_first[0:ENTRY_NUM-1];
  reg [LAST_W-1:0] entry_last[0:ENTRY_NUM-1];
  reg [ENTRY_NUM-1:0] harq_mask[0:ENTRY_NUM-1];

  // Entries whose image overlaps that of the job in the checks
  reg [ENTRY_NUM-1:0] overlap;

  wire [ENTRY_NUM-1:0] join_sel = join_valid ? (ONE_HOT << join_entry) : {ENTRY_NUM{1'b0}};
  wire [K_W+1:0] check_k_times3 = {2'b00, check_k} + {1'b0, check_k, 1'b0};
  wire [LAST_W-1:0] image_span = {{(LAST_W - K_W - 2) {1'b0}}, check_k_times3} + IMAGE_TAIL;
  integer i;

  // Take the image of a dispatched job, then its last byte. The checks take
  // at least five cycles, so the compares below settle before the job joins.
  always @(posedge clk) begin
    if (range_valid) begin
      check_first <= range_first[IMAGE_W-1:0];
      check_k <= range_k;
    end
    check_last <= {1'b0, check_first} + image_span;
  end

  // Compare the images, one entry per comparator pair. An image whose last
  // byte carries into bit IMAGE_W wraps past the top of the address space and
  // is taken as two ranges. It then meets the other image when either first
  // byte lies at or below the other image's last byte, modulo the space, and
  // two wrapping images always meet at the top byte.
  always @(posedge clk) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      if (check_last[IMAGE_W] || entry_last[i][IMAGE_W]) begin
        overlap[i] <= (check_last[IMAGE_W] && entry_last[i][IMAGE_W]) ||
                      (check_first <= entry_last[i][IMAGE_W-1:0]) ||
                      (entry_first[i] <= check_last[IMAGE_W-1:0]);
      end else begin
        overlap[i] <= (check_first <= entry_last[i][IMAGE_W-1:0]) &&
                      (entry_first[i] <= check_last[IMAGE_W-1:0]);
      end
    end
  end

  // Fill a mask when a job joins and drop the entries that finish with
  // their image. A finished entry never touches the image again, so a bit
  // that clears never sets, and a freed entry leaves every mask.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_harq <= {ENTRY_NUM{1'b0}};
      for (i = 0; i < ENTRY_NUM; i = i + 1) harq_mask[i] <= {ENTRY_NUM{1'b0}};
    end else begin
      for (i = 0; i < ENTRY_NUM; i = i + 1) begin
        if (join_sel[i]) begin
          entry_harq[i] <= join_harq;
          harq_mask[i]  <= join_harq ? (overlap & entry_harq & image_live & same_pasid & ~join_sel) :
                                       {ENTRY_NUM{1'b0}};
        end else begin
          harq_mask[i] <= harq_mask[i] & image_live;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ENTRY_NUM; i = i + 1) begin
      if (join_sel[i]) begin
        entry_first[i] <= check_first;
        entry_last[i]  <= check_last;
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENTRY_NUM; e = e + 1) begin : g_clear
      assign harq_clear[e] = !(|(harq_mask[e] & image_live));
    end
  endgenerate

endmodule

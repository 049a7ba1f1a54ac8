// Portal checker

module lgz_portal_chk (
    input wire clk,
    input wire rst_n,
    input wire p1_valid,
    input wire p1_malformed,
    input wire accept,
    input wire [7:0] look_row,
    input wire [9:0] look_count,
    input wire [9:0] used_slots,
    input wire [79:0] wq_depth,
    input wire [79:0] cfg_wq_limit,
    input wire enq_valid,
    input wire [2:0] enq_wq,
    input wire [7:0] enq_handle,
    input wire deq_dec_valid,
    input wire [2:0] deq_dec_wq,
    input wire deq_enc_valid,
    input wire [2:0] deq_enc_wq,
    input wire ret_valid,
    input wire [7:0] ret_handle,
    input wire s_bvalid,
    input wire s_bready,
    input wire [7:0] s_bid,
    input wire [1:0] s_bresp,
    input wire s_buser,
    input wire s_rvalid,
    input wire s_rready,
    input wire [7:0] s_rid,
    input wire s_rlast
);

  // Shadow counts that change only on accept, retirement and dequeue
  int shadow_row[256];
  int shadow_wq[8];
  int shadow_slots;
  wire [9:0] enq_limit = (cfg_wq_limit[enq_wq*10+:10] == 10'd0) ? 10'd512 : cfg_wq_limit[enq_wq*10+:10];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < 256; r++) shadow_row[r] <= 0;
      for (int q = 0; q < 8; q++) shadow_wq[q] <= 0;
      shadow_slots <= 0;
    end else begin
      for (int r = 0; r < 256; r++)
      shadow_row[r] <= shadow_row[r] + ((enq_valid && enq_handle == r) ? 1 : 0) - ((ret_valid && ret_handle == r) ? 1 : 0);
      for (int q = 0; q < 8; q++)
      shadow_wq[q] <= shadow_wq[q] + ((enq_valid && enq_wq == q) ? 1 : 0) - ((deq_dec_valid && deq_dec_wq == q) ? 1 : 0) -
            ((deq_enc_valid && deq_enc_wq == q) ? 1 : 0);
      shadow_slots <= shadow_slots + (enq_valid ? 1 : 0) - (deq_dec_valid ? 1 : 0) - (deq_enc_valid ? 1 : 0);
    end
  end

  // Enqueue only with a free slot and below the queue's limit
  a_enq_slot :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> used_slots < 10'd512)
  else begin
    lgz_check_pkg::fail();
    $error("enqueue with %0d slots used", $sampled(used_slots));
  end

  a_enq_limit :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> wq_depth[enq_wq*10+:10] < enq_limit)
  else begin
    lgz_check_pkg::fail();
    $error("enqueue to WQ %0d at its limit", $sampled(enq_wq));
  end

  // Enqueue exactly the accepted well-formed writes
  a_enq_is_accept :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid == (p1_valid && !p1_malformed && accept))
  else begin
    lgz_check_pkg::fail();
    $error("enqueue and accept disagree");
  end

  a_row_count :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> look_count == shadow_row[look_row])
  else begin
    lgz_check_pkg::fail();
    $error(
        "row %0d count %0d, expected %0d from accepts and retirements",
        $sampled(
            look_row
        ),
        $sampled(
            look_count
        ),
        $sampled(
            shadow_row[look_row]
        )
        );
  end

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) used_slots == shadow_slots)
  else begin
    lgz_check_pkg::fail();
    $error("used slots %0d, expected %0d", $sampled(used_slots), $sampled(shadow_slots));
  end

  generate
    for (genvar q = 0; q < 8; q++) begin : g_wq
      a_wq_count :
      assert property (@(posedge clk) disable iff (!rst_n) wq_depth[q*10+:10] == shadow_wq[q])
      else begin
        lgz_check_pkg::fail();
        $error(
            "WQ %0d depth %0d, expected %0d",
            q,
            $sampled(
                wq_depth[q*10+:10]
            ),
            $sampled(
                shadow_wq[q]
            )
            );
      end
    end
  endgenerate

  // Hold B and R beats until they are taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_bvalid && !s_bready |=>
                   s_bvalid && $stable(
      s_bid
  ) && $stable(
      s_bresp
  ) && $stable(
      s_buser
  ))
  else begin
    lgz_check_pkg::fail();
    $error("B response changed before it was taken");
  end

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && !s_rready |=> s_rvalid && $stable(
      s_rid
  ) && $stable(
      s_rlast
  ))
  else begin
    lgz_check_pkg::fail();
    $error("R beat changed before it was taken");
  end

endmodule

bind lgz_portal lgz_portal_chk u_portal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .p1_valid     (p1_valid),
    .p1_malformed (p1_malformed),
    .accept       (accept),
    .look_row     (look_row),
    .look_count   (look_count),
    .used_slots   (used_slots),
    .wq_depth     (wq_depth),
    .cfg_wq_limit (cfg_wq_limit),
    .enq_valid    (enq_valid),
    .enq_wq       (enq_wq),
    .enq_handle   (enq_handle),
    .deq_dec_valid(deq_dec_valid),
    .deq_dec_wq   (deq_dec_wq),
    .deq_enc_valid(deq_enc_valid),
    .deq_enc_wq   (deq_enc_wq),
    .ret_valid    (ret_valid),
    .ret_handle   (ret_handle),
    .s_bvalid     (s_bvalid),
    .s_bready     (s_bready),
    .s_bid        (s_bid),
    .s_bresp      (s_bresp),
    .s_buser      (s_buser),
    .s_rvalid     (s_rvalid),
    .s_rready     (s_rready),
    .s_rid        (s_rid),
    .s_rlast      (s_rlast)
);

// Slot count equal to the sum of the queue depths
module lgz_portal_sum_chk (
    input wire clk,
    input wire rst_n,
    input wire [9:0] used_slots,
    input wire [79:0] wq_depth
);
  int depth_sum;

  always_comb begin
    depth_sum = 0;
    for (int q = 0; q < 8; q++) depth_sum += int'(wq_depth[q*10+:10]);
  end

  a_slot_sum :
  assert property (@(posedge clk) disable iff (!rst_n) int'(used_slots) == depth_sum)
  else begin
    lgz_check_pkg::fail();
    $error("used slots %0d, queue depths add up to %0d", $sampled(used_slots), $sampled(depth_sum));
  end
endmodule

bind lgz_portal lgz_portal_sum_chk u_portal_sum_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .used_slots(used_slots),
    .wq_depth  (wq_depth)
);

// A row with jobs outstanding keeps its valid bit and PASID
module lgz_portal_table_chk (
    input wire clk,
    input wire rst_n,
    input wire table_write,
    input wire [7:0] ptab_row,
    input wire ptab_wvalid,
    input wire [19:0] ptab_wpasid,
    input wire [255:0] row_valid,
    input wire [19:0] row_pasid[0:255],
    input wire [9:0] row_count[0:255]
);
  a_busy_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_write && (row_count[ptab_row] != 10'd0) |->
      (row_valid[ptab_row] == ptab_wvalid) && (row_pasid[ptab_row] == ptab_wpasid))
  else begin
    lgz_check_pkg::fail();
    $error("row %0d renamed with %0d jobs outstanding", $sampled(ptab_row),
           $sampled(row_count[ptab_row]));
  end
endmodule

bind lgz_portal_table lgz_portal_table_chk u_portal_table_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .table_write(table_write),
    .ptab_row   (ptab_row),
    .ptab_wvalid(ptab_wvalid),
    .ptab_wpasid(ptab_wpasid),
    .row_valid  (row_valid),
    .row_pasid  (row_pasid),
    .row_count  (row_count)
);

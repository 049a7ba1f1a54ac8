// Permission table proof harness

module lgz_portal_table_prop (
    input logic clk,
    input logic rst_n,
    input logic [5:0] look_set,
    input logic [19:0] look_pasid,
    input logic accept,
    input logic ret_valid,
    input logic [7:0] ret_handle,
    input logic ptab_req,
    input logic ptab_write,
    input logic [7:0] ptab_row,
    input logic ptab_wvalid,
    input logic [19:0] ptab_wpasid,
    input logic ptab_wenable,
    input logic ptab_wpriv,
    input logic [7:0] ptab_wopc,
    input logic [7:0] ptab_wwqmask,
    input logic [9:0] ptab_wquota,
    input logic [7:0] watch_in
);
  logic look_hit;
  logic [7:0] look_row;
  logic look_enable;
  logic look_priv;
  logic [7:0] look_opc;
  logic [7:0] look_wqmask;
  logic [9:0] look_quota;
  logic [9:0] look_count;
  logic ptab_ack;
  logic ptab_refused;
  logic ptab_rvalid;
  logic [19:0] ptab_rpasid;
  logic ptab_renable;
  logic ptab_rpriv;
  logic [7:0] ptab_ropc;
  logic [7:0] ptab_rwqmask;
  logic [9:0] ptab_rquota;
  logic [9:0] ptab_rcount;

  lgz_portal_table u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .look_set    (look_set),
      .look_pasid  (look_pasid),
      .look_hit    (look_hit),
      .look_row    (look_row),
      .look_enable (look_enable),
      .look_priv   (look_priv),
      .look_opc    (look_opc),
      .look_wqmask (look_wqmask),
      .look_quota  (look_quota),
      .look_count  (look_count),
      .accept      (accept),
      .ret_valid   (ret_valid),
      .ret_handle  (ret_handle),
      .ptab_req    (ptab_req),
      .ptab_write  (ptab_write),
      .ptab_row    (ptab_row),
      .ptab_wvalid (ptab_wvalid),
      .ptab_wpasid (ptab_wpasid),
      .ptab_wenable(ptab_wenable),
      .ptab_wpriv  (ptab_wpriv),
      .ptab_wopc   (ptab_wopc),
      .ptab_wwqmask(ptab_wwqmask),
      .ptab_wquota (ptab_wquota),
      .ptab_ack    (ptab_ack),
      .ptab_refused(ptab_refused),
      .ptab_rvalid (ptab_rvalid),
      .ptab_rpasid (ptab_rpasid),
      .ptab_renable(ptab_renable),
      .ptab_rpriv  (ptab_rpriv),
      .ptab_ropc   (ptab_ropc),
      .ptab_rwqmask(ptab_rwqmask),
      .ptab_rquota (ptab_rquota),
      .ptab_rcount (ptab_rcount)
  );

  logic started;
  logic [7:0] watch;
  logic [10:0] shadow_row;
  logic accept_watch;
  logic ret_watch;
  logic [9:0] row_count;

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Take the watched row from an input in the first cycle and hold it, because the
  // SystemVerilog reader ignores the anyconst attribute
  always @(posedge clk) if (!started) watch <= watch_in;

  assign accept_watch = accept && (look_row == watch);
  assign ret_watch = ret_valid && (ret_handle == watch);
  assign row_count = u_table.row_count[watch];

  // Accept only on a hit below the quota, retire only what was accepted
  always @(*) begin
    if (started && rst_n) begin
      assume (!accept || (look_hit && look_enable && (look_count < look_quota)));
      assume (!ret_watch || (shadow_row != '0));
    end
  end

  // Count accepts and retirements of the watched row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_row <= '0;
    else shadow_row <= shadow_row + 11'(accept_watch) - 11'(ret_watch);
  end

  // Check the count
  always @(*) begin
    if (started && rst_n) begin
      a_row_count : assert ((shadow_row < 11'd1024) && (11'(row_count) == shadow_row));
      a_busy_kept :
      assert (!(u_table.table_write && (ptab_row == watch) && (row_count != '0) &&
                              ((u_table.row_valid[watch] != ptab_wvalid) || (u_table.row_pasid[watch] != ptab_wpasid))));
    end
  end

  // Reach a busy row
  always @(*) begin
    if (started && rst_n) c_busy : cover (accept_watch && (row_count != '0) && ret_watch);
  end

endmodule

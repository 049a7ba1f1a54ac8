// PASID permission table

module lgz_portal_table (
    clk,
    rst_n,
    load,
    load_set,
    look_set,
    look_pasid,
    look_hit,
    look_row,
    look_enable,
    look_priv,
    look_opc,
    look_wqmask,
    look_quota,
    look_count,
    accept,
    ret_valid,
    ret_handle,
    ptab_req,
    ptab_write,
    ptab_row,
    ptab_wvalid,
    ptab_wpasid,
    ptab_wenable,
    ptab_wpriv,
    ptab_wopc,
    ptab_wwqmask,
    ptab_wquota,
    ptab_ack,
    ptab_refused,
    ptab_rvalid,
    ptab_rpasid,
    ptab_renable,
    ptab_rpriv,
    ptab_ropc,
    ptab_rwqmask,
    ptab_rquota,
    ptab_rcount
);
  `include "lgz_params.vh"
  `include "lgz_portal.vh"
  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [SET_W-1:0] load_set;
  input wire [SET_W-1:0] look_set;
  input wire [PASID_W-1:0] look_pasid;
  output wire look_hit;
  output wire [HANDLE_W-1:0] look_row;
  output wire look_enable;
  output wire look_priv;
  output wire [OPC_MASK_W-1:0] look_opc;
  output wire [WQ_NUM-1:0] look_wqmask;
  output wire [QUOTA_W-1:0] look_quota;
  output wire [QUOTA_W-1:0] look_count;
  input wire accept;
  input wire ret_valid;
  input wire [HANDLE_W-1:0] ret_handle;
  input wire ptab_req;
  input wire ptab_write;
  input wire [HANDLE_W-1:0] ptab_row;
  input wire ptab_wvalid;
  input wire [PASID_W-1:0] ptab_wpasid;
  input wire ptab_wenable;
  input wire ptab_wpriv;
  input wire [OPC_MASK_W-1:0] ptab_wopc;
  input wire [WQ_NUM-1:0] ptab_wwqmask;
  input wire [QUOTA_W-1:0] ptab_wquota;
  output reg ptab_ack;
  output reg ptab_refused;
  output reg ptab_rvalid;
  output reg [PASID_W-1:0] ptab_rpasid;
  output reg ptab_renable;
  output reg ptab_rpriv;
  output reg [OPC_MASK_W-1:0] ptab_ropc;
  output reg [WQ_NUM-1:0] ptab_rwqmask;
  output reg [QUOTA_W-1:0] ptab_rquota;
  output reg [QUOTA_W-1:0] ptab_rcount;

  // Rows, set x 4 + way
  reg [ROW_NUM-1:0] row_valid;
  reg [PASID_W-1:0] row_pasid[0:ROW_NUM-1];
  reg [ROW_NUM-1:0] row_enable;
  reg [ROW_NUM-1:0] row_priv;
  reg [OPC_MASK_W-1:0] row_opc[0:ROW_NUM-1];
  reg [WQ_NUM-1:0] row_wqmask[0:ROW_NUM-1];
  reg [QUOTA_W-1:0] row_quota[0:ROW_NUM-1];
  reg [QUOTA_W-1:0] row_count[0:ROW_NUM-1];

  // Ways of the set, taken when the write issues
  reg [WAY_NUM-1:0] set_valid;
  reg [PASID_W-1:0] set_pasid[0:WAY_NUM-1];
  reg [WAY_NUM-1:0] set_enable;
  reg [WAY_NUM-1:0] set_priv;
  reg [OPC_MASK_W-1:0] set_opc[0:WAY_NUM-1];
  reg [WQ_NUM-1:0] set_wqmask[0:WAY_NUM-1];
  reg [QUOTA_W-1:0] set_quota[0:WAY_NUM-1];
  wire [WAY_NUM-1:0] load_bypass;

  reg [WAY_NUM-1:0] way_hit;
  reg [WAY_W-1:0] hit_way;
  wire [SET_W-1:0] write_set;
  reg [WAY_NUM-1:0] way_dup;
  wire table_write;
  wire id_change;
  wire row_busy;
  wire wrong_set;
  wire refused;
  integer way;
  integer row;

  // Match the row write to each way
  genvar bypass_way;
  generate
    for (bypass_way = 0; bypass_way < WAY_NUM; bypass_way = bypass_way + 1) begin : g_bypass
      assign load_bypass[bypass_way] = table_write && (ptab_row == {load_set, bypass_way[WAY_W-1:0]});
    end
  endgenerate

  // Read the four ways of the set a cycle ahead of the decision
  // A row written in the same cycle is taken from the write, so the ways
  // hold what the rows hold in the decision cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_valid  <= {WAY_NUM{1'b0}};
      set_enable <= {WAY_NUM{1'b0}};
      set_priv   <= {WAY_NUM{1'b0}};
      for (way = 0; way < WAY_NUM; way = way + 1) begin
        set_pasid[way]  <= {PASID_W{1'b0}};
        set_opc[way]    <= {OPC_MASK_W{1'b0}};
        set_wqmask[way] <= {WQ_NUM{1'b0}};
        set_quota[way]  <= {QUOTA_W{1'b0}};
      end
    end else if (load) begin
      for (way = 0; way < WAY_NUM; way = way + 1) begin
        set_valid[way] <= load_bypass[way] ? ptab_wvalid : row_valid[{load_set, way[WAY_W-1:0]}];
        set_pasid[way] <= load_bypass[way] ? ptab_wpasid : row_pasid[{load_set, way[WAY_W-1:0]}];
        set_enable[way] <= load_bypass[way] ? ptab_wenable : row_enable[{load_set, way[WAY_W-1:0]}];
        set_priv[way] <= load_bypass[way] ? ptab_wpriv : row_priv[{load_set, way[WAY_W-1:0]}];
        set_opc[way] <= load_bypass[way] ? ptab_wopc : row_opc[{load_set, way[WAY_W-1:0]}];
        set_wqmask[way] <= load_bypass[way] ? ptab_wwqmask : row_wqmask[{load_set, way[WAY_W-1:0]}];
        set_quota[way] <= load_bypass[way] ? ptab_wquota : row_quota[{load_set, way[WAY_W-1:0]}];
      end
    end
  end

  // Compare the four ways of the set
  always @(*) begin
    hit_way = {WAY_W{1'b0}};
    for (way = 0; way < WAY_NUM; way = way + 1) begin
      way_hit[way] = set_valid[way] && (set_pasid[way] == look_pasid);
      if (way_hit[way]) hit_way = way[WAY_W-1:0];
    end
  end

  assign look_hit = |way_hit;
  assign look_row = {look_set, hit_way};
  assign look_enable = set_enable[hit_way];
  assign look_priv = set_priv[hit_way];
  assign look_opc = set_opc[hit_way];
  assign look_wqmask = set_wqmask[hit_way];
  assign look_quota = set_quota[hit_way];
  assign look_count = row_count[look_row];

  // Check a row write against the refusal rules
  assign write_set = ptab_wpasid[5:0] ^ ptab_wpasid[11:6] ^ ptab_wpasid[17:12] ^ {4'b0000, ptab_wpasid[19:18]};
  always @(*) begin
    for (way = 0; way < WAY_NUM; way = way + 1) begin
      way_dup[way] = (way[WAY_W-1:0] != ptab_row[WAY_W-1:0]) && row_valid[{ptab_row[HANDLE_W-1:WAY_W], way[WAY_W-1:0]}] &&
          (row_pasid[{ptab_row[HANDLE_W-1:WAY_W], way[WAY_W-1:0]}] == ptab_wpasid);
    end
  end

  // An accept in this cycle counts, because the portal write comes first
  assign id_change = (row_valid[ptab_row] != ptab_wvalid) || (row_pasid[ptab_row] != ptab_wpasid);
  assign row_busy = (row_count[ptab_row] != {QUOTA_W{1'b0}}) || (accept && (look_row == ptab_row));
  assign wrong_set = ptab_wvalid && (ptab_row[HANDLE_W-1:WAY_W] != write_set);
  assign refused = (id_change && row_busy) || wrong_set || (ptab_wvalid && (|way_dup));
  assign table_write = ptab_req && ptab_write && !refused;

  // Write the row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid  <= {ROW_NUM{1'b0}};
      row_enable <= {ROW_NUM{1'b0}};
      row_priv   <= {ROW_NUM{1'b0}};
      for (row = 0; row < ROW_NUM; row = row + 1) begin
        row_pasid[row]  <= {PASID_W{1'b0}};
        row_opc[row]    <= {OPC_MASK_W{1'b0}};
        row_wqmask[row] <= {WQ_NUM{1'b0}};
        row_quota[row]  <= {QUOTA_W{1'b0}};
      end
    end else if (table_write) begin
      row_valid[ptab_row]  <= ptab_wvalid;
      row_pasid[ptab_row]  <= ptab_wpasid;
      row_enable[ptab_row] <= ptab_wenable;
      row_priv[ptab_row]   <= ptab_wpriv;
      row_opc[ptab_row]    <= ptab_wopc;
      row_wqmask[ptab_row] <= ptab_wwqmask;
      row_quota[ptab_row]  <= ptab_wquota;
    end
  end

  // Count outstanding jobs, accept and retirement both apply
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < ROW_NUM; row = row + 1) row_count[row] <= {QUOTA_W{1'b0}};
    end else begin
      for (row = 0; row < ROW_NUM; row = row + 1) begin
        if ((accept && (look_row == row[HANDLE_W-1:0])) && !(ret_valid && (ret_handle == row[HANDLE_W-1:0])))
          row_count[row] <= row_count[row] + 1'b1;
        else if (!(accept && (look_row == row[HANDLE_W-1:0])) && (ret_valid && (ret_handle == row[HANDLE_W-1:0])))
          row_count[row] <= row_count[row] - 1'b1;
      end
    end
  end

  // Answer the request in the next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptab_ack <= 1'b0;
      ptab_refused <= 1'b0;
      ptab_rvalid <= 1'b0;
      ptab_rpasid <= {PASID_W{1'b0}};
      ptab_renable <= 1'b0;
      ptab_rpriv <= 1'b0;
      ptab_ropc <= {OPC_MASK_W{1'b0}};
      ptab_rwqmask <= {WQ_NUM{1'b0}};
      ptab_rquota <= {QUOTA_W{1'b0}};
      ptab_rcount <= {QUOTA_W{1'b0}};
    end else begin
      ptab_ack <= ptab_req;
      ptab_refused <= ptab_req && ptab_write && refused;
      if (ptab_req && !ptab_write) begin
        ptab_rvalid <= row_valid[ptab_row];
        ptab_rpasid <= row_pasid[ptab_row];
        ptab_renable <= row_enable[ptab_row];
        ptab_rpriv <= row_priv[ptab_row];
        ptab_ropc <= row_opc[ptab_row];
        ptab_rwqmask <= row_wqmask[ptab_row];
        ptab_rquota <= row_quota[ptab_row];
        ptab_rcount <= row_count[ptab_row];
      end
    end
  end

endmodule

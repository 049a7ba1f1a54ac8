// Rate dematcher walk against its mutant

module lgz_rdm_walk_equiv (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic start,
    input logic [7:0] cfg_rows,
    input logic [14:0] cfg_kpi,
    input logic [14:0] cfg_ncb,
    input logic [14:0] cfg_k0,
    input logic [16:0] cfg_e,
    input logic [4:0] cfg_nd,
    input logic [6:0] cfg_ndf,
    input logic grp_ready
);
  logic started;
  logic [1:0] grp_valid;
  logic [1:0] grp_region;
  logic [4:0] grp_col[2];
  logic [8:0] grp_off[2];
  logic [31:0] grp_mask[2];
  logic [159:0] grp_index[2];
  logic [5:0] grp_count[2];
  logic [1:0] finished;

  lgz_rdm_walk u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .start    (start),
      .cfg_rows (cfg_rows),
      .cfg_kpi  (cfg_kpi),
      .cfg_ncb  (cfg_ncb),
      .cfg_k0   (cfg_k0),
      .cfg_e    (cfg_e),
      .cfg_nd   (cfg_nd),
      .cfg_ndf  (cfg_ndf),
      .grp_valid(grp_valid[0]),
      .grp_ready(grp_ready),
      .grp_region(grp_region[0]),
      .grp_col  (grp_col[0]),
      .grp_off  (grp_off[0]),
      .grp_mask (grp_mask[0]),
      .grp_index(grp_index[0]),
      .grp_count(grp_count[0]),
      .finished (finished[0])
  );

  lgz_rdm_walk_mutant u_mutant (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .start    (start),
      .cfg_rows (cfg_rows),
      .cfg_kpi  (cfg_kpi),
      .cfg_ncb  (cfg_ncb),
      .cfg_k0   (cfg_k0),
      .cfg_e    (cfg_e),
      .cfg_nd   (cfg_nd),
      .cfg_ndf  (cfg_ndf),
      .grp_valid(grp_valid[1]),
      .grp_ready(grp_ready),
      .grp_region(grp_region[1]),
      .grp_col  (grp_col[1]),
      .grp_off  (grp_off[1]),
      .grp_mask (grp_mask[1]),
      .grp_index(grp_index[1]),
      .grp_count(grp_count[1]),
      .finished (finished[1])
  );

  // Start in reset
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // Compare what a consumer can see: the valid bits always, the fields while valid
  always @(*) begin
    if (started && rst_n) begin
      a_valid : assert ((grp_valid[0] == grp_valid[1]) && (finished[0] == finished[1]));
      a_group :
      assert (!grp_valid[0] || ({grp_region[0], grp_col[0], grp_off[0], grp_mask[0], grp_index[0], grp_count[0]} ==
                                {grp_region[1], grp_col[1], grp_off[1], grp_mask[1], grp_index[1], grp_count[1]}));
    end
  end

  // Hold the invariants that the induction needs: every other register equal,
  // and the stages differ only while their valid bit is low
  always @(*) begin
    if (started && rst_n) begin
      a_same :
      assert ({u_gold.dividing, u_gold.div_step, u_gold.running, u_gold.done_q, u_gold.region, u_gold.col,
               u_gold.off, u_gold.room_col, u_gold.room_ncb, u_gold.rem, u_gold.divisor, u_gold.remaining,
               u_gold.s1_valid, u_gold.s1_region, u_gold.s1_col, u_gold.s1_off, u_gold.s2_valid,
               u_gold.s2_region, u_gold.s2_col, u_gold.s2_off} ==
              {u_mutant.dividing, u_mutant.div_step, u_mutant.running, u_mutant.done_q, u_mutant.region,
               u_mutant.col, u_mutant.off, u_mutant.room_col, u_mutant.room_ncb, u_mutant.rem,
               u_mutant.divisor, u_mutant.remaining, u_mutant.s1_valid, u_mutant.s1_region,
               u_mutant.s1_col, u_mutant.s1_off, u_mutant.s2_valid, u_mutant.s2_region, u_mutant.s2_col,
               u_mutant.s2_off});
      a_stage1 : assert (!u_gold.s1_valid || (u_gold.s1_len == u_mutant.s1_len));
      a_stage2 :
      assert (!u_gold.s2_valid ||
                ({u_gold.s2_mask, u_gold.s2_index, u_gold.s2_pop} == {u_mutant.s2_mask, u_mutant.s2_index, u_mutant.s2_pop}));
      a_group_state : assert (grp_valid[0] == grp_valid[1]);
    end
  end

endmodule

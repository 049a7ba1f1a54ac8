rtl/rdm/lgz_rdm.v
rtl/rdm/lgz_rdm_walk.v
rtl/rdm/lgz_rdm_llr.v
rtl/rdm/lgz_rdm_dibuf.v
rtl/rdm/lgz_rdm_fold.v
rtl/rdm/lgz_rdm_hunpack.v
rtl/rdm/lgz_rdm_hpack.v

rtl/siso/lgz_siso_bmu.v
rtl/siso/lgz_siso_acs.v
rtl/siso/lgz_siso_llr.v
rtl/siso/lgz_siso_tail.v
rtl/siso/lgz_siso_win.v
rtl/siso/lgz_siso_lane.v
rtl/siso/lgz_siso.v

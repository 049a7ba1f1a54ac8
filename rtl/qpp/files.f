rtl/qpp/lgz_qpp_sort.v
rtl/qpp/lgz_qpp_perm.v
rtl/qpp/lgz_qpp_master.v
rtl/qpp/lgz_qpp_init.v
rtl/qpp/lgz_qpp_gen.v
rtl/qpp/lgz_qpp_inbuf.v
rtl/qpp/lgz_qpp_ext.v
rtl/qpp/lgz_qpp_outbuf.v
rtl/qpp/lgz_qpp.v

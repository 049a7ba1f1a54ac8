rtl/common/lgz_ram_sp.v
rtl/common/lgz_ram_1r1w.v
rtl/common/lgz_fifo.v
rtl/common/lgz_rst_sync.v
rtl/common/lgz_rr_arb.v

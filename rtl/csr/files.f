rtl/csr/lgz_csr_errlog.v
rtl/csr/lgz_csr.v

rtl/enc/lgz_enc.v

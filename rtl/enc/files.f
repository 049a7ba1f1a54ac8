rtl/enc/lgz_enc.v
rtl/enc/lgz_enc_in.v
rtl/enc/lgz_enc_rsc.v

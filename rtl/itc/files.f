rtl/itc/lgz_itc_stream.v
rtl/itc/lgz_itc.v
rtl/itc/lgz_dec_prep.v
rtl/itc/lgz_dec.v

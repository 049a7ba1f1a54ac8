rtl/atc/lgz_atc.v
rtl/atc/lgz_atc_inv.v

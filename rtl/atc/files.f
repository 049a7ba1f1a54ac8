rtl/atc/lgz_atc.v

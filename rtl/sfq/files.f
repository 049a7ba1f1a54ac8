rtl/sfq/lgz_sfq_hash.v
rtl/sfq/lgz_sfq_cost.v
rtl/sfq/lgz_sfq_free.v
rtl/sfq/lgz_sfq.v

rtl/crc/lgz_crc.v

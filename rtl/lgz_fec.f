+incdir+rtl/include
-f rtl/common/files.f
-f rtl/portal/files.f
-f rtl/sfq/files.f
-f rtl/job/files.f
-f rtl/csr/files.f
-f rtl/atc/files.f
-f rtl/dma/files.f
-f rtl/rdm/files.f
-f rtl/qpp/files.f
-f rtl/siso/files.f
-f rtl/crc/files.f
-f rtl/itc/files.f
-f rtl/enc/files.f
rtl/top/lgz_fec.v

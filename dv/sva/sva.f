dv/sva/lgz_check_pkg.sv
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_portal_chk.sv
dv/sva/lgz_sfq_chk.sv
dv/sva/lgz_job_chk.sv
dv/sva/lgz_csr_chk.sv
dv/sva/lgz_atc_chk.sv
dv/sva/lgz_dma_chk.sv
dv/sva/lgz_rdm_chk.sv
dv/sva/lgz_harq_chk.sv
dv/sva/lgz_qpp_chk.sv
dv/sva/lgz_siso_chk.sv
dv/sva/lgz_crc_chk.sv
dv/sva/lgz_itc_chk.sv
dv/sva/lgz_enc_rm_chk.sv
dv/sva/lgz_enc_chk.sv

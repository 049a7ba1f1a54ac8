+incdir+rtl/include
dv/gate/fakeram7_256x256.v
dv/gate/fakeregfile_128x64.v
dv/gate/tb_lgz_fec_reset.sv

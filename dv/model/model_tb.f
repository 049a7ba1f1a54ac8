+incdir+rtl/include
dv/model/lgz_model_tb.sv
-f dv/model/model.f

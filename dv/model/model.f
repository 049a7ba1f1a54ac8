dv/model/lgz_model.c
dv/model/lgz_model_dec.c
dv/model/lgz_model_code.c

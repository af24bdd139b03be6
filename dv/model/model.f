dv/model/erm_model.c
dv/model/erm_model_dpi.c

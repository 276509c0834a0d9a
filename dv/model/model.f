dv/model/mrw_model.c

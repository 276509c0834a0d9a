dv/model/mrw_model.c
dv/model/mrw_model_eye.c
dv/model/mrw_model_job.c
dv/model/mrw_model_chan.c
dv/model/mrw_model_rsp.c
dv/model/mrw_model_track.c
dv/model/model_selftest.c

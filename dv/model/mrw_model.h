#ifndef MRW_MODEL_H
#define MRW_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* BUILD */
void mrw_model_build(int num_ch, int lanes, int taps, int num_fsp);

/* SECDED */
int mrw_model_secded_encode(int data);
int mrw_model_secded_decode(int codeword, int *data);

/* REGISTER MODEL */
enum {
    MRW_ACC_UNMAPPED = -1,
    MRW_ACC_RW = 0,
    MRW_ACC_RO = 1,
    MRW_ACC_W1C = 2,
    MRW_ACC_WO = 3,
    MRW_ACC_RO_WC = 4,
    MRW_ACC_TABLE = 5,
    MRW_ACC_ACTIVE = 6,
    MRW_ACC_SHADOW = 7
};

void mrw_model_reg_reset(void);
int mrw_model_reg_write(int addr, int wdata, int strb);
int mrw_model_reg_read(int addr, int *rdata);
int mrw_model_reg_access(int addr);

/* EYE SEARCH */
#define MRW_MODEL_MAX_UNITS 32

void mrw_model_eye_begin(int units, int unit_en, int range_start_word, int coarse_step,
                         int points, int min_run, int passes);
int mrw_model_eye_next(int *pos, int *mask, int *uniform);
void mrw_model_eye_command(int pass_mask);
int mrw_model_eye_result(int *center);

/* GATE STEP */
int mrw_model_gate_probe_writes(int lanes, int uniform, int mask, const int *pos, int *slot,
                                int *mode, int *data);
int mrw_model_gate_final_writes(int lanes, int found, const int *center, const int *dflt,
                                int *slot, int *data);
int mrw_model_rdqcal_expected(int lo, int hi, int inv, int beat, int dq);
double mrw_model_true_center(int lo_lin, int hi_lin);

#ifdef __cplusplus
}
#endif

#endif

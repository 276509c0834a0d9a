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
void mrw_model_eye_begin_rescan(int units, int unit_en, int range_start_word, int coarse_step,
                                int points, int min_run, int passes, int rescan);
void mrw_model_eye_begin_wl(int units, int unit_en, int range_start_word, int coarse_step,
                            int points, int min_run, int passes, int rescan, int first_run);
void mrw_model_eye_begin_recentre(int units, int unit_en, const int *center, int coarse_step,
                                  int min_run, int passes);
int mrw_model_eye_next(int *pos, int *mask, int *uniform);
void mrw_model_eye_command(int pass_mask);
int mrw_model_eye_result(int *center);
int mrw_model_eye_edges(int *left, int *right);
int mrw_model_eye_pass_index(void);
int mrw_model_eye_no_transition(void);

/* VREF GRID */
#define MRW_MODEL_MAX_GROUPS 4

void mrw_model_vref_begin(int lanes, int per_lane, int start, int step, int points,
                          const int *dflt);
int mrw_model_vref_next(int *code, int *group_mask, int *uniform, int *unit_en, int *halve);
void mrw_model_vref_point(int found, const int *left, const int *right);
int mrw_model_vref_result(int *code);

/* FIFO DATA */
enum { MRW_PAT_PRBS7 = 0, MRW_PAT_PRBS15 = 1, MRW_PAT_AGGRESSOR = 2 };

int mrw_model_fifo_bit(int pattern, int dq, int transfer);
void mrw_model_fifo_beat(int pattern, int lanes, int pass, int beat, int *data);
int mrw_model_cbt_opcode(int pass);
int mrw_model_rdqcal_expected(int lo, int hi, int inv, int beat, int dq);

/* TRAINING JOB */

/* Event types returned by mrw_model_job_next */
enum {
    MRW_EV_END = 0,    /* job finished, ev[4] = step error bits of every channel */
    MRW_EV_TRIM = 1,   /* training trim write */
    MRW_EV_CMD = 2,    /* one beat on the command-request port */
    MRW_EV_RESULT = 3, /* the model needs one pass result, see mrw_model_job_result */
    MRW_EV_STEP = 4,   /* a step of a channel ended, ev[4] = its error bit */
    MRW_EV_HANDOVER = 5 /* the closing pass hands the channel to gate tracking after the
                           last trim write before this event */
};

/* Fields of ev[] */
enum {
    MRW_EVF_CH = 0,     /* channel */
    MRW_EVF_STEP = 1,   /* step bit of the Training table, 8 for the closing pass */
    MRW_EVF_KIND = 2,   /* TRIM: mode, CMD: op, RESULT: 0 pass mask or 1 MRR byte */
    MRW_EVF_ADDR = 3,   /* TRIM: slot, CMD: MR address */
    MRW_EVF_DATA = 4,   /* TRIM: data, CMD: MR opcode, STEP and END: error bits */
    MRW_EVF_LAST = 5,   /* CMD: cmd_req_last */
    MRW_EVF_GAP = 6,    /* least cycles from the previous event's transfer to this one */
    MRW_EVF_PASS = 7,   /* CMD and RESULT: pass index inside the probe, else -1 */
    MRW_EVF_COUNT = 8
};

enum { MRW_TWR_WORD = 0, MRW_TWR_CHANNEL = 2 };

/* Raw per-set-point registers handed to mrw_model_job_begin, in this order */
enum {
    MRW_CFG_RATE,
    MRW_CFG_TRAIN,
    MRW_CFG_EYE,
    MRW_CFG_GATE,
    MRW_CFG_STEP_LIMIT,
    MRW_CFG_UPD,
    MRW_CFG_TRACK,
    MRW_CFG_OSC_K,
    MRW_CFG_SCAN,
    MRW_CFG_RD_VREF,
    MRW_CFG_WR_VREF,
    MRW_CFG_OSC,
    MRW_CFG_COUNT
};

void mrw_model_job_begin(int fsp, const int *cfg, const int *mrt, const int *dflt);
void mrw_model_job_begin_regs(int fsp);
void mrw_model_restore_begin_regs(int fsp, const int *words);
void mrw_model_recovery_begin_regs(int fsp);
int mrw_model_job_next(int *ev, int *data);
void mrw_model_job_result(int value);
int mrw_model_job_word(int ch, int slot);
int mrw_model_job_step_err(void);
int mrw_model_job_handed(void);
int mrw_model_job_gate_step(int ch, int lane, int step);
int mrw_model_job_sp_valid(void);
int mrw_model_job_train_status(void);
int mrw_model_job_limit_osc_start(int taken);

/* Part of a job in which a step limit is reached */
enum {
    MRW_LIMIT_RESTORE,   /* restore MRWs and their SETTLE wait, count: WR_VREF MRWs taken */
    MRW_LIMIT_RECENTRE,  /* closing-pass re-centre, count: its channel */
    MRW_LIMIT_OSC_START, /* closing-pass OSC_START commands and wait, count: OSC_STARTs taken */
    MRW_LIMIT_READ       /* closing-pass read and correction, count: its channel */
};
int mrw_model_job_limit(int part, int count);
int mrw_model_job_sp_valid_clear(void);
int mrw_model_job_irq(void);

/* CHANNEL GEOMETRY AND TRUE CENTRES */
void mrw_model_chan_reset(void);
void mrw_model_chan_set(int ch, int param, int index, int value);
int mrw_model_true_centers(int ch, int step, int vref, double *center);
int mrw_model_true_window(int ch, int step, int unit, int vref, int *lo, int *hi);

/* OSCILLATOR CONVERSION */
int mrw_model_osc_desired(int k, int count, int base_word, int window, int *desired);
int mrw_model_osc_lane_step(int desired, int ofs_word);
int mrw_model_delta_word(int word, int step, int is_offset, int *saturated);

/* DRIFT AND GATE TRACKING */
enum {
    MRW_TRACK_N = 0,        /* count */
    MRW_TRACK_B = 1,        /* baseline count */
    MRW_TRACK_EN = 2,       /* E(n), taps with 8 fraction bits, unsigned */
    MRW_TRACK_EB = 3,       /* E(b) */
    MRW_TRACK_DESIRED = 4,  /* desired offset of the channel */
    MRW_TRACK_REJECTED = 5, /* 1 when the count is rejected */
    MRW_TRACK_INFO_COUNT = 6
};

void mrw_model_track_reset(void);
void mrw_model_track_config(int track_cfg, int osc_k, int osc_cfg);
void mrw_model_track_set_word(int ch, int slot, int word);
int mrw_model_track_word(int ch, int slot);
void mrw_model_track_stop(int writes, int gates);
int mrw_model_track_flags(void);
void mrw_model_track_clear_flags(void);
int mrw_model_track_convert(int k, int count, int base_word, int window, int *info);
void mrw_model_track_start(int ch);
int mrw_model_track_read(int ch, int lsb, int msb, int *info);
int mrw_model_track_gate_cycle(long long cycle, int running, int early, int late);
int mrw_model_track_gate_cycle_mask(long long cycle, int process, int running, int early,
                                    int late);
int mrw_model_track_vote(int ch, int lane);
int mrw_model_track_pending(int ch, int lane, int gate);
long long mrw_model_track_gate_since(int ch, int lane);
int mrw_model_track_apply(int ch, int lane, int gate, long long cycle);
int mrw_model_track_write_pending(int ch);

/* GATE REQUEST, flags of mrw_model_track_gate_request */
enum {
    MRW_GATE_HOLD = 1,    /* the channel holds its gate request in the cycle */
    MRW_GATE_REQ = 2,     /* dfi_phyupd_req high for the gate alone in the cycle */
    MRW_GATE_RAISE = 4,   /* the hold starts in the cycle */
    MRW_GATE_TIMEOUT = 8, /* the request's last cycle before its time-out */
    MRW_GATE_GIVE_UP = 16 /* the channel gives up its window in the cycle */
};

int mrw_model_track_gate_request(int ch, long long cycle, int running, int busy, int open, int ack,
                                 int measuring, int wait, int resp);
int mrw_model_track_gate_waiting(int ch, long long cycle);
int mrw_model_track_job_pick(long long cycle, int running, int offer_now, int offer_next,
                             int owed_before, int owed_now);

/* GATE STEP */
int mrw_model_gate_probe_writes(int lanes, int uniform, int mask, const int *pos, int *slot,
                                int *mode, int *data);
int mrw_model_gate_final_writes(int lanes, int found, const int *center, const int *dflt,
                                int *slot, int *data);
double mrw_model_true_center(int lo_lin, int hi_lin);

/* OWED RESPONSES */
enum { MRW_RSP_ENGINE = 0, MRW_RSP_STALE = 1, MRW_RSP_DROPPED = 2, MRW_RSP_DRAINED = 3 };

void mrw_model_rsp_reset(int step_limit);
void mrw_model_rsp_limit(int step_limit);
int mrw_model_rsp_check(long long cycle);
void mrw_model_rsp_stop(long long cycle, int offer_left);
void mrw_model_rsp_command(long long cycle, int ch, int op, int stale_now);
int mrw_model_rsp_beat(long long cycle, int ch, int last);
int mrw_model_rsp_owed(int ch);
int mrw_model_rsp_stale(int ch);
int mrw_model_rsp_draining(int ch);
long long mrw_model_rsp_drain_end(void);
void mrw_model_rsp_drain_all(long long cycle);
void mrw_model_rsp_clear(void);
int mrw_model_rsp_err(void);
int mrw_model_rsp_left_offer(void);

/* SELFTEST */
int mrw_model_selftest(void);

#ifdef __cplusplus
}
#endif

#endif

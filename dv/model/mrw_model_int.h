#ifndef MRW_MODEL_INT_H
#define MRW_MODEL_INT_H

#include "mrw_model.h"

/* BUILD LIMITS */
#define MAX_CH 4
#define MAX_LANES 4
#define MAX_FSP 8
#define SLOTS_PER_LANE 32
#define MAX_SLOTS (SLOTS_PER_LANE * MAX_LANES)
#define NUM_KINDS 11
#define KIND_NONE 15
#define MRT_ENTRIES 32
#define MAX_POINTS 256
#define MAX_SCAN 1024 /* S + 2F - 1 with S up to 2 * 256 and F up to 255 */
#define MAX_UNITS MRW_MODEL_MAX_UNITS
#define BEAT_WORDS 8

/* KINDS */
enum {
    KIND_CA_DLY,
    KIND_CA_VREF,
    KIND_WR_VREF,
    KIND_OSC_BASE,
    KIND_WL_DQS,
    KIND_GATE,
    KIND_RD_VREF,
    KIND_RD_DQ,
    KIND_WR_DQ,
    KIND_WR_OFS,
    KIND_GATE_OFS
};

/* SLOT OFFSETS IN A LANE */
#define SLOT_RD_DQ 0
#define SLOT_WR_DQ 8
#define SLOT_WL_DQS 16
#define SLOT_GATE 17
#define SLOT_RD_VREF 18
#define SLOT_WR_OFS 19
#define SLOT_GATE_OFS 20
#define SLOT_CA_DLY 21
#define SLOT_CA_VREF 22
#define SLOT_WR_VREF 23
#define SLOT_OSC_BASE 24

/* COMMAND CODES */
enum {
    OP_MRW = 0,
    OP_MRR = 1,
    OP_FIFO_WR = 2,
    OP_FIFO_RD = 3,
    OP_RDQ_CAL = 4,
    OP_OSC_START = 5,
    OP_CBT_PAT = 6,
    OP_WL_PULSE = 7,
    OP_GATE_PROBE = 8
};

/* MR TABLE ENTRIES */
enum {
    MRT_CBT_ENTER,
    MRT_CBT_EXIT,
    MRT_WL_ENTER,
    MRT_WL_EXIT,
    MRT_CA_VREF,
    MRT_WR_VREF,
    MRT_RDQCAL_LO,
    MRT_RDQCAL_HI,
    MRT_RDQCAL_INV,
    MRT_OSC_LSB,
    MRT_OSC_MSB
};

typedef struct {
    int num_ch;
    int lanes;
    int taps;
    int num_fsp;
} mrw_build_t;

extern mrw_build_t mrw_build;

int mrw_slot_kind(int slot);
int mrw_kind_reset(int kind);
int mrw_split_word(int linear);
int mrw_linear(int word);
void mrw_regs_job_config(int fsp, int *cfg, int *mrt, int *dflt);
void mrw_eye_clear_all(void);

/* EYE SEARCH STATE */
typedef enum { EYE_IDLE, EYE_COARSE, EYE_LEFT, EYE_RIGHT, EYE_DONE } eye_phase_t;

typedef struct {
    int units;
    int unit_en;
    int rescan;
    int first_run; /* WL: the lowest qualifying run at k = 1 or above */
    int range_start; /* linear */
    int min_run;
    int passes;

    /* current pass */
    int pass_index;
    int pass_units;
    int step;
    int points;
    int pass_found;

    eye_phase_t phase;
    int index; /* probe index inside the phase */
    int probe_ready;
    int probe_mask;
    int probe_uniform;
    int probe_pos[MAX_UNITS]; /* linear, may be below 0 */
    int votes[MAX_UNITS];
    int commands;

    unsigned char coarse_pass[MAX_UNITS][MAX_POINTS];
    unsigned char scan_pass[MAX_UNITS][MAX_SCAN];
    int anchor_left[MAX_UNITS];  /* c_k1, linear */
    int anchor_right[MAX_UNITS]; /* c_k2, linear */
    int split[MAX_UNITS];        /* m, linear */

    int found;
    int no_transition; /* WL: found, but passed its whole left fine scan */
    int left[MAX_UNITS];
    int right[MAX_UNITS];
    int center[MAX_UNITS];
} mrw_eye_t;

void mrw_eye_start(mrw_eye_t *eye, int units, int unit_en, int range_start, int step, int points,
                   int min_run, int passes, int rescan, int first_run);
void mrw_eye_start_fine(mrw_eye_t *eye, int units, int unit_en, const int *anchor, int step,
                        int min_run, int passes);
void mrw_eye_pass_result(mrw_eye_t *eye, int pass_mask);
int mrw_eye_result_mask(const mrw_eye_t *eye);

/* VREF GRID STATE */
typedef enum { GRID_COARSE, GRID_REPEAT, GRID_FINE, GRID_DONE } grid_phase_t;

typedef struct {
    int lanes;
    int groups;
    int start;
    int step;
    int points;
    int dflt[MRW_MODEL_MAX_GROUPS];

    grid_phase_t phase;
    int index;
    int halve;
    int repeat_groups;
    int fine_groups;
    int base[MRW_MODEL_MAX_GROUPS];
    int score[MRW_MODEL_MAX_GROUPS];
    int best[MRW_MODEL_MAX_GROUPS];

    int point_ready;
    int point_code[MRW_MODEL_MAX_GROUPS];
    int point_groups;
} mrw_grid_t;

void mrw_grid_start(mrw_grid_t *grid, int lanes, int per_lane, int start, int step, int points,
                    const int *dflt);
int mrw_grid_uniform(const mrw_grid_t *grid);
int mrw_grid_unit_en(const mrw_grid_t *grid);
void mrw_grid_point_result(mrw_grid_t *grid, const int *width);
int mrw_grid_found(const mrw_grid_t *grid);

#endif

#include "mrw_model_int.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <ucontext.h>

/*
 * The job runs as straight-line code on its own stack. It hands every expected event to
 * mrw_model_job_next and, where it needs a pass result, waits for mrw_model_job_result.
 */
#define JOB_STACK_BYTES (1 << 20)
#define STEP_CLOSING 8

enum { ROUTINE_TRAINING, ROUTINE_RESTORE, ROUTINE_RECOVERY };

typedef struct {
    int type;
    int ev[MRW_EVF_COUNT];
    int data[BEAT_WORDS];
} job_event_t;

typedef struct {
    int channel_slot; /* lane-0 slot of the kind, for channel-wide writes */
    int op;
    int per_bit;   /* units are DQ bits rather than lanes */
    int word_only; /* every probe is one word write (CA) */
} search_kind_t;

static const search_kind_t search_ca = {SLOT_CA_DLY, OP_CBT_PAT, 0, 1};
static const search_kind_t search_wl = {SLOT_WL_DQS, OP_WL_PULSE, 0, 0};
static const search_kind_t search_gate = {SLOT_GATE, OP_GATE_PROBE, 0, 0};
static const search_kind_t search_rd = {SLOT_RD_DQ, OP_RDQ_CAL, 1, 0};
static const search_kind_t search_wr = {SLOT_WR_DQ, OP_FIFO_WR, 1, 0};

typedef struct {
    /* configuration */
    int fsp;
    int cfg[MRW_CFG_COUNT];
    int mrt[MRT_ENTRIES];
    int dflt[NUM_KINDS];
    int step_en;
    int passes;
    int settle;
    int coarse_step;
    int min_run;
    int gate_start;
    int gate_points;
    int scan_points;
    int pattern;
    int osc_runtime;
    int osc_k;
    int osc_window;

    /* state */
    int routine;
    int word[MAX_CH][MAX_SLOTS];
    int step_err;
    int handed; /* channels handed to gate tracking, one bit each */
    int timeout;    /* stopped by the step limit */
    int timeout_ch; /* channel TRAIN_STATUS reports for the stop */
    int pending_gap;
    int trace; /* MRW_MODEL_TRACE set in the environment: every event on stderr */
    int events;
    mrw_eye_t eye;
    mrw_grid_t grid;

    /* coroutine */
    ucontext_t caller;
    ucontext_t worker;
    char *stack;
    int started;
    int finished;
    int want_result;
    int result_value;
    job_event_t event;
} job_t;

static job_t job;

/* ------------------------------------------------------------------ */
/* EVENT HAND-OVER                                                    */
/* ------------------------------------------------------------------ */

static void yield_event(void) { swapcontext(&job.worker, &job.caller); }

static void emit(int type, int ch, int step, int kind, int addr, int data, int last, int gap,
                 int pass, const int *beat)
{
    int i;
    memset(&job.event, 0, sizeof(job.event));
    job.event.type = type;
    job.event.ev[MRW_EVF_CH] = ch;
    job.event.ev[MRW_EVF_STEP] = step;
    job.event.ev[MRW_EVF_KIND] = kind;
    job.event.ev[MRW_EVF_ADDR] = addr;
    job.event.ev[MRW_EVF_DATA] = data;
    job.event.ev[MRW_EVF_LAST] = last;
    job.event.ev[MRW_EVF_GAP] = gap > job.pending_gap ? gap : job.pending_gap;
    job.event.ev[MRW_EVF_PASS] = pass;
    if (beat)
        for (i = 0; i < BEAT_WORDS; i++)
            job.event.data[i] = beat[i];
    if (type == MRW_EV_TRIM || type == MRW_EV_CMD)
        job.pending_gap = 0;
    if (job.trace)
        fprintf(stderr, "mrw_model: event %d type %d ch %d step %d kind %d addr 0x%x data 0x%x last %d gap %d pass %d\n",
                job.events, type, ch, step, kind, job.event.ev[MRW_EVF_ADDR], job.event.ev[MRW_EVF_DATA],
                last, job.event.ev[MRW_EVF_GAP], pass);
    job.events++;
    yield_event();
}

static void trim_write(int ch, int step, int mode, int slot, int data, int gap)
{
    data &= 0xFFFF;
    if (mode == MRW_TWR_CHANNEL) {
        int kind = mrw_slot_kind(slot);
        int s;
        for (s = 0; s < SLOTS_PER_LANE * mrw_build.lanes; s++)
            if (mrw_slot_kind(s) == kind)
                job.word[ch][s] = data;
    } else {
        job.word[ch][slot] = data;
    }
    emit(MRW_EV_TRIM, ch, step, mode, slot, data, 0, gap, -1, NULL);
}

static void command(int ch, int step, int op, int addr, int opcode, int last, int gap, int pass,
                    const int *beat)
{
    emit(MRW_EV_CMD, ch, step, op, addr & 0xFF, opcode & 0xFF, last, gap, pass, beat);
}

static void mrw(int ch, int step, int entry, int opcode)
{
    command(ch, step, OP_MRW, job.mrt[entry] >> 8, opcode, 1, 0, -1, NULL);
}

static void mrw_entry(int ch, int step, int entry) { mrw(ch, step, entry, job.mrt[entry] & 0xFF); }

static int need_result(int ch, int step, int kind, int pass)
{
    job.want_result = 1;
    emit(MRW_EV_RESULT, ch, step, kind, 0, 0, 0, 0, pass, NULL);
    return job.result_value;
}

static void step_end(int ch, int step, int error)
{
    if (error && step < STEP_CLOSING)
        job.step_err |= 1 << step;
    emit(MRW_EV_STEP, ch, step, 0, 0, error, 0, 0, -1, NULL);
}

/* ------------------------------------------------------------------ */
/* SEARCHES                                                           */
/* ------------------------------------------------------------------ */

static int unit_slot(const search_kind_t *kind, int u)
{
    if (kind->word_only)
        return kind->channel_slot;
    if (kind->per_bit)
        return SLOTS_PER_LANE * (u / 8) + kind->channel_slot + u % 8;
    return SLOTS_PER_LANE * u + kind->channel_slot;
}

/* Trim writes, P passes and P results of the probe the eye search offers */
static void run_probe(int ch, int step, const search_kind_t *kind)
{
    mrw_eye_t *eye = &job.eye;
    int u;
    int pass;
    int results[8];

    if (kind->word_only) {
        trim_write(ch, step, MRW_TWR_WORD, kind->channel_slot, mrw_split_word(eye->probe_pos[0]), 0);
    } else if (eye->probe_uniform) {
        int lowest = 0;
        while (!((eye->probe_mask >> lowest) & 1))
            lowest++;
        trim_write(ch, step, MRW_TWR_CHANNEL, kind->channel_slot,
                   mrw_split_word(eye->probe_pos[lowest]), 0);
    } else {
        for (u = 0; u < eye->units; u++)
            if ((eye->probe_mask >> u) & 1)
                trim_write(ch, step, MRW_TWR_WORD, unit_slot(kind, u),
                           mrw_split_word(eye->probe_pos[u]), 0);
    }

    for (pass = 0; pass < job.passes; pass++) {
        int gap = pass == 0 ? job.settle : 0;
        if (kind->op == OP_FIFO_WR) {
            int beat[BEAT_WORDS];
            mrw_model_fifo_beat(job.pattern, mrw_build.lanes, pass, 0, beat);
            command(ch, step, OP_FIFO_WR, 0, 0, 0, gap, pass, beat);
            mrw_model_fifo_beat(job.pattern, mrw_build.lanes, pass, 1, beat);
            command(ch, step, OP_FIFO_WR, 0, 0, 1, 0, pass, beat);
            command(ch, step, OP_FIFO_RD, 0, 0, 1, 0, pass, NULL);
        } else if (kind->op == OP_CBT_PAT) {
            command(ch, step, OP_CBT_PAT, 0, mrw_model_cbt_opcode(pass), 1, gap, pass, NULL);
        } else {
            command(ch, step, kind->op, 0, 0, 1, gap, pass, NULL);
        }
    }

    for (pass = 0; pass < job.passes && pass < 8; pass++)
        results[pass] = need_result(ch, step, 0, pass);
    for (pass = 0; pass < job.passes && pass < 8; pass++)
        mrw_eye_pass_result(eye, results[pass]);
}

static void run_search(int ch, int step, const search_kind_t *kind, int units, int unit_en,
                       int range_start, int coarse_step, int points, int rescan)
{
    mrw_eye_start(&job.eye, units, unit_en, range_start, coarse_step, points, job.min_run,
                  job.passes, rescan, kind == &search_wl);
    while (job.eye.probe_ready)
        run_probe(ch, step, kind);
}

/* One word write per unit: its result when found, else the word read at the step start */
static int write_results(int ch, int step, const search_kind_t *kind, int units, const int *start,
                         int use_left)
{
    int found = mrw_eye_result_mask(&job.eye);
    int missing = 0;
    int u;
    for (u = 0; u < units; u++) {
        int data = start[u];
        if ((found >> u) & 1)
            data = mrw_split_word(use_left ? job.eye.left[u] : job.eye.center[u]);
        else
            missing = 1;
        trim_write(ch, step, MRW_TWR_WORD, unit_slot(kind, u), data, 0);
    }
    return missing;
}

static void read_words(int ch, const search_kind_t *kind, int units, int *start)
{
    int u;
    for (u = 0; u < units; u++)
        start[u] = job.word[ch][unit_slot(kind, u)];
}

/* ------------------------------------------------------------------ */
/* STEPS                                                              */
/* ------------------------------------------------------------------ */

static void step_ca(int ch)
{
    int start[1];
    int error;
    read_words(ch, &search_ca, 1, start);
    mrw_entry(ch, 0, MRT_CBT_ENTER);
    mrw(ch, 0, MRT_CA_VREF, (job.mrt[MRT_CA_VREF] & 0x80) | (job.word[ch][SLOT_CA_VREF] & 0x7F));
    run_search(ch, 0, &search_ca, 1, 1, 0, job.coarse_step, job.scan_points, 1);
    error = write_results(ch, 0, &search_ca, 1, start, 0);
    mrw_entry(ch, 0, MRT_CBT_EXIT);
    step_end(ch, 0, error);
}

static void step_wl(int ch)
{
    int start[MAX_LANES];
    int lanes = mrw_build.lanes;
    int error;
    read_words(ch, &search_wl, lanes, start);
    mrw_entry(ch, 1, MRT_WL_ENTER);
    run_search(ch, 1, &search_wl, lanes, (1 << lanes) - 1, 0, job.coarse_step, job.scan_points, 1);
    error = write_results(ch, 1, &search_wl, lanes, start, 1);
    mrw_entry(ch, 1, MRT_WL_EXIT);
    step_end(ch, 1, error);
}

static void rdqcal_mrws(int ch, int step)
{
    mrw_entry(ch, step, MRT_RDQCAL_LO);
    mrw_entry(ch, step, MRT_RDQCAL_HI);
    mrw_entry(ch, step, MRT_RDQCAL_INV);
}

static void step_gate(int ch)
{
    int start[MAX_LANES];
    int lanes = mrw_build.lanes;
    int error;
    read_words(ch, &search_gate, lanes, start);
    rdqcal_mrws(ch, 2);
    run_search(ch, 2, &search_gate, lanes, (1 << lanes) - 1, mrw_linear(job.gate_start),
               mrw_build.taps, job.gate_points, 0);
    error = write_results(ch, 2, &search_gate, lanes, start, 0);
    step_end(ch, 2, error);
}

static int all_bits(void) { return 8 * mrw_build.lanes >= 32 ? -1 : (1 << (8 * mrw_build.lanes)) - 1; }

static void step_per_bit(int ch, int step, const search_kind_t *kind)
{
    int start[MAX_UNITS];
    int units = 8 * mrw_build.lanes;
    int error;
    read_words(ch, kind, units, start);
    if (kind == &search_rd)
        rdqcal_mrws(ch, step);
    run_search(ch, step, kind, units, all_bits(), 0, job.coarse_step, job.scan_points, 1);
    error = write_results(ch, step, kind, units, start, 0);
    step_end(ch, step, error);
}

static void wr_vref_mrw(int ch, int step, int code)
{
    mrw(ch, step, MRT_WR_VREF, (job.mrt[MRT_WR_VREF] & 0x80) | (code & 0x7F));
    job.pending_gap = job.settle;
}

/* Grid of RD_2D (per_lane) or WR_2D, then the chosen codes and the final search */
static void step_2d(int ch, int step, int per_lane)
{
    const search_kind_t *kind = per_lane ? &search_rd : &search_wr;
    int grid_cfg = job.cfg[per_lane ? MRW_CFG_RD_VREF : MRW_CFG_WR_VREF];
    int start[MAX_UNITS];
    int dflt_code[MRW_MODEL_MAX_GROUPS] = {0};
    int units = 8 * mrw_build.lanes;
    int lanes = mrw_build.lanes;
    int half_step = job.coarse_step / 2 < 1 ? 1 : job.coarse_step / 2;
    int half_points = 2 * job.scan_points - 1;
    int error = 0;
    int lane;
    int g;

    half_points = half_points < 0 ? 0 : (half_points > 255 ? 255 : half_points);
    read_words(ch, kind, units, start);
    if (per_lane) {
        for (lane = 0; lane < lanes; lane++)
            dflt_code[lane] = job.word[ch][SLOTS_PER_LANE * lane + SLOT_RD_VREF] & 0x7F;
        rdqcal_mrws(ch, step);
    } else {
        dflt_code[0] = job.word[ch][SLOT_WR_VREF] & 0x7F;
    }

    mrw_grid_start(&job.grid, lanes, per_lane, grid_cfg & 0x7F, (grid_cfg >> 8) & 0x7F,
                   (grid_cfg >> 16) & 0xF, dflt_code);
    while (job.grid.point_ready) {
        int width[MAX_UNITS];
        int u;

        /* Vrefs of the point */
        if (per_lane && mrw_grid_uniform(&job.grid)) {
            int first = 0;
            while (!((job.grid.point_groups >> first) & 1))
                first++;
            trim_write(ch, step, MRW_TWR_CHANNEL, SLOT_RD_VREF, job.grid.point_code[first], 0);
        } else if (per_lane) {
            for (g = 0; g < job.grid.groups; g++)
                if ((job.grid.point_groups >> g) & 1)
                    trim_write(ch, step, MRW_TWR_WORD, SLOTS_PER_LANE * g + SLOT_RD_VREF,
                               job.grid.point_code[g], 0);
        } else {
            wr_vref_mrw(ch, step, job.grid.point_code[0]);
        }

        run_search(ch, step, kind, units, mrw_grid_unit_en(&job.grid), 0,
                   job.grid.halve ? half_step : job.coarse_step,
                   job.grid.halve ? half_points : job.scan_points, 0);
        for (u = 0; u < MAX_UNITS; u++)
            width[u] = ((job.eye.found >> u) & 1) ? job.eye.right[u] - job.eye.left[u] + 1 : 0;
        mrw_grid_point_result(&job.grid, width);
    }

    /* choice */
    if (mrw_grid_found(&job.grid) != (1 << job.grid.groups) - 1)
        error = 1;
    if (per_lane) {
        for (lane = 0; lane < lanes; lane++)
            trim_write(ch, step, MRW_TWR_WORD, SLOTS_PER_LANE * lane + SLOT_RD_VREF,
                       job.grid.best[lane], 0);
    } else {
        trim_write(ch, step, MRW_TWR_WORD, SLOT_WR_VREF, job.grid.best[0], 0);
        wr_vref_mrw(ch, step, job.grid.best[0]);
    }

    /* final search */
    run_search(ch, step, kind, units, all_bits(), 0, job.coarse_step, job.scan_points, 1);
    error |= write_results(ch, step, kind, units, start, 0);
    step_end(ch, step, error);
}

static int osc_measure(int ch, int step)
{
    int lsb;
    int msb;
    command(ch, step, OP_OSC_START, 0, 0, 1, 0, -1, NULL);
    command(ch, step, OP_MRR, job.mrt[MRT_OSC_LSB] >> 8, 0, 1, job.osc_runtime, -1, NULL);
    command(ch, step, OP_MRR, job.mrt[MRT_OSC_MSB] >> 8, 0, 1, 0, -1, NULL);
    lsb = need_result(ch, step, 1, -1) & 0xFF;
    msb = need_result(ch, step, 1, -1) & 0x7F;
    return (msb << 8) | lsb;
}

static void step_osc(int ch)
{
    int count = osc_measure(ch, 7);
    trim_write(ch, 7, MRW_TWR_WORD, SLOT_OSC_BASE, 0x8000 | count, 0);
    step_end(ch, 7, 0);
}

/* A delay moved as a linear position, held inside 0 to 256 * T - 1 */
static int move_delay(int word, int taps)
{
    int position = mrw_linear(word) + taps;
    int top = 256 * mrw_build.taps - 1;
    return mrw_split_word(position < 0 ? 0 : (position > top ? top : position));
}

/* Calibration pattern and fine gate re-centre around the trained words. The channel then
   belongs to gate tracking for the rest of the job. */
static void recentre_gate(int ch)
{
    int anchor[MAX_UNITS] = {0};
    int lanes = mrw_build.lanes;
    int start[MAX_LANES];
    int lane;

    read_words(ch, &search_gate, lanes, start);
    rdqcal_mrws(ch, STEP_CLOSING);
    for (lane = 0; lane < lanes; lane++)
        anchor[lane] = mrw_linear(start[lane]);
    mrw_eye_start_fine(&job.eye, lanes, (1 << lanes) - 1, anchor, 2 * mrw_build.taps, job.min_run,
                       job.passes);
    while (job.eye.probe_ready)
        run_probe(ch, STEP_CLOSING, &search_gate);
    write_results(ch, STEP_CLOSING, &search_gate, lanes, start, 0);
    job.handed |= 1 << ch;
    emit(MRW_EV_HANDOVER, ch, STEP_CLOSING, 0, 0, 0, 0, 0, -1, NULL);
    step_end(ch, STEP_CLOSING, 0);
}

/* Every channel's oscillator started back to back, then each read and corrected in turn */
static void osc_correction(void)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++)
        command(ch, STEP_CLOSING, OP_OSC_START, 0, 0, 1, 0, -1, NULL);
    job.pending_gap = job.osc_runtime;

    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        int lsb;
        int msb;
        int count;
        int desired;
        int rejected;
        int lane;
        command(ch, STEP_CLOSING, OP_MRR, job.mrt[MRT_OSC_LSB] >> 8, 0, 1, 0, -1, NULL);
        command(ch, STEP_CLOSING, OP_MRR, job.mrt[MRT_OSC_MSB] >> 8, 0, 1, 0, -1, NULL);
        lsb = need_result(ch, STEP_CLOSING, 1, -1) & 0xFF;
        msb = need_result(ch, STEP_CLOSING, 1, -1) & 0x7F;
        count = (msb << 8) | lsb;
        rejected = mrw_model_osc_desired(job.osc_k, count, job.word[ch][SLOT_OSC_BASE],
                                         job.osc_window, &desired);

        /* A lane's WR_DQ words already hold its applied offset, so they move by the rest */
        for (lane = 0; lane < mrw_build.lanes; lane++) {
            int ofs_slot = SLOTS_PER_LANE * lane + SLOT_WR_OFS;
            int applied = (short)(job.word[ch][ofs_slot] & 0xFFFF);
            if (!rejected && desired != applied) {
                int bit;
                for (bit = 0; bit < 8; bit++) {
                    int slot = unit_slot(&search_wr, 8 * lane + bit);
                    trim_write(ch, STEP_CLOSING, MRW_TWR_WORD, slot,
                               move_delay(job.word[ch][slot], desired - applied), 0);
                }
            }
            if (applied != 0)
                trim_write(ch, STEP_CLOSING, MRW_TWR_WORD, ofs_slot, 0, 0);
        }
        trim_write(ch, STEP_CLOSING, MRW_TWR_WORD, SLOT_OSC_BASE, 0x8000 | count, 0);
        step_end(ch, STEP_CLOSING, 0);
    }
}

/* Gate re-centre of every channel, then the oscillator correction of all of them */
static void closing_pass(void)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++)
        recentre_gate(ch);
    osc_correction();
}

/* Vref MRWs of every channel from its words and SETTLE, then the closing pass with OSC */
static void restore_body(void)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        mrw(ch, 0, MRT_CA_VREF, (job.mrt[MRT_CA_VREF] & 0x80) | (job.word[ch][SLOT_CA_VREF] & 0x7F));
        mrw(ch, 0, MRT_WR_VREF, (job.mrt[MRT_WR_VREF] & 0x80) | (job.word[ch][SLOT_WR_VREF] & 0x7F));
    }
    job.pending_gap = job.settle;
    if (job.step_en & 0x80)
        closing_pass();
}

/* Training-mode exits and the defaults' Vref MRWs of every channel */
static void recovery_body(void)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        mrw_entry(ch, 0, MRT_CBT_EXIT);
        mrw_entry(ch, 0, MRT_WL_EXIT);
        mrw(ch, 0, MRT_CA_VREF, (job.mrt[MRT_CA_VREF] & 0x80) | (job.dflt[KIND_CA_VREF] & 0x7F));
        mrw(ch, 0, MRT_WR_VREF, (job.mrt[MRT_WR_VREF] & 0x80) | (job.dflt[KIND_WR_VREF] & 0x7F));
    }
}

static void training_body(void)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        if (job.step_en & 0x01)
            step_ca(ch);
        if (job.step_en & 0x02)
            step_wl(ch);
        if (job.step_en & 0x04)
            step_gate(ch);
        if (job.step_en & 0x08)
            step_per_bit(ch, 3, &search_rd);
        if (job.step_en & 0x10)
            step_2d(ch, 4, 1);
        if (job.step_en & 0x20)
            step_per_bit(ch, 5, &search_wr);
        if (job.step_en & 0x40)
            step_2d(ch, 6, 0);
        if (job.step_en & 0x80)
            step_osc(ch);
    }
    if (job.step_en & 0x80)
        closing_pass();
}

static void job_body(void)
{
    if (job.routine == ROUTINE_RESTORE)
        restore_body();
    else if (job.routine == ROUTINE_RECOVERY)
        recovery_body();
    else
        training_body();

    job.finished = 1;
    for (;;)
        emit(MRW_EV_END, 0, 0, 0, 0, job.step_err, 0, 0, -1, NULL);
}

/* ------------------------------------------------------------------ */
/* DPI                                                                */
/* ------------------------------------------------------------------ */

void mrw_model_job_begin(int fsp, const int *cfg, const int *mrt, const int *dflt)
{
    char *stack = job.stack;
    int ch;
    int slot;
    int i;

    memset(&job, 0, sizeof(job));
    job.stack = stack ? stack : (char *)malloc(JOB_STACK_BYTES);
    job.fsp = fsp;
    job.trace = getenv("MRW_MODEL_TRACE") != NULL;
    for (i = 0; i < MRW_CFG_COUNT; i++)
        job.cfg[i] = cfg[i];
    for (i = 0; i < MRT_ENTRIES; i++)
        job.mrt[i] = mrt[i] & 0xFFFF;
    for (i = 0; i < NUM_KINDS; i++)
        job.dflt[i] = dflt[i] & 0xFFFF;

    job.step_en = cfg[MRW_CFG_TRAIN] & 0xFF;
    job.passes = (cfg[MRW_CFG_TRAIN] >> 8) & 0x7;
    job.settle = (cfg[MRW_CFG_TRAIN] >> 16) & 0xFF;
    job.coarse_step = cfg[MRW_CFG_EYE] & 0xFF;
    job.min_run = (cfg[MRW_CFG_EYE] >> 8) & 0xFF;
    job.gate_start = cfg[MRW_CFG_GATE] & 0xFFFF;
    job.gate_points = (cfg[MRW_CFG_GATE] >> 16) & 0xFF;
    job.scan_points = cfg[MRW_CFG_SCAN] & 0xFF;
    job.pattern = (cfg[MRW_CFG_SCAN] >> 16) & 0x3;
    if (job.pattern == 3)
        job.pattern = MRW_PAT_PRBS7;
    job.osc_runtime = (cfg[MRW_CFG_TRACK] >> 16) & 0xFFFF;
    job.osc_k = cfg[MRW_CFG_OSC_K] & 0xFFFFFF;
    job.osc_window = cfg[MRW_CFG_OSC] & 0x7FFF;

    for (ch = 0; ch < MAX_CH; ch++)
        for (slot = 0; slot < MAX_SLOTS; slot++) {
            int kind = mrw_slot_kind(slot);
            job.word[ch][slot] = kind == KIND_NONE ? 0 : job.dflt[kind];
        }

    if (!job.stack) {
        fprintf(stderr, "mrw_model: no memory for the job stack\n");
        job.finished = 1;
        return;
    }
    getcontext(&job.worker);
    job.worker.uc_stack.ss_sp = job.stack;
    job.worker.uc_stack.ss_size = JOB_STACK_BYTES;
    job.worker.uc_link = NULL;
    makecontext(&job.worker, job_body, 0);
    job.started = 1;
}

void mrw_model_restore_begin_regs(int fsp, const int *words)
{
    int ch;
    int slot;
    mrw_model_job_begin_regs(fsp);
    job.routine = ROUTINE_RESTORE;
    for (ch = 0; ch < mrw_build.num_ch; ch++)
        for (slot = 0; slot < MAX_SLOTS; slot++)
            job.word[ch][slot] = words[MAX_SLOTS * ch + slot] & 0xFFFF;
}

void mrw_model_recovery_begin_regs(int fsp)
{
    mrw_model_job_begin_regs(fsp);
    job.routine = ROUTINE_RECOVERY;
}

void mrw_model_job_begin_regs(int fsp)
{
    int cfg[MRW_CFG_COUNT];
    int mrt[MRT_ENTRIES];
    int dflt[NUM_KINDS];
    mrw_regs_job_config(fsp, cfg, mrt, dflt);
    mrw_model_job_begin(fsp, cfg, mrt, dflt);
}

int mrw_model_job_next(int *ev, int *data)
{
    int i;
    if (!job.started) {
        for (i = 0; i < MRW_EVF_COUNT; i++)
            ev[i] = 0;
        for (i = 0; i < BEAT_WORDS; i++)
            data[i] = 0;
        return MRW_EV_END;
    }
    if (job.want_result) {
        fprintf(stderr, "mrw_model: job_next called while a pass result is owed, taking 0\n");
        job.result_value = 0;
        job.want_result = 0;
    }
    swapcontext(&job.caller, &job.worker);
    for (i = 0; i < MRW_EVF_COUNT; i++)
        ev[i] = job.event.ev[i];
    for (i = 0; i < BEAT_WORDS; i++)
        data[i] = job.event.data[i];
    return job.event.type;
}

void mrw_model_job_result(int value)
{
    if (!job.want_result) {
        fprintf(stderr, "mrw_model: job_result called with no result owed\n");
        return;
    }
    job.result_value = value;
    job.want_result = 0;
    if (job.trace)
        fprintf(stderr, "mrw_model: result 0x%x\n", value);
}

int mrw_model_job_word(int ch, int slot)
{
    if (ch < 0 || ch >= MAX_CH || slot < 0 || slot >= MAX_SLOTS)
        return 0;
    return job.word[ch][slot];
}

int mrw_model_job_step_err(void) { return job.step_err; }

int mrw_model_job_handed(void) { return job.handed; }

/* A gate step of a handed-over channel, applied while the job runs, moves the lane's GATE
   and GATE_OFS words as a delta does. Returns 1 when a word saturated, -1 when the channel
   has not been handed over. */
int mrw_model_job_gate_step(int ch, int lane, int step)
{
    int slot = lane * SLOTS_PER_LANE;
    int saturated = 0;
    int offset_saturated = 0;
    if (ch < 0 || ch >= MAX_CH || lane < 0 || lane >= MAX_LANES || !((job.handed >> ch) & 1))
        return -1;
    job.word[ch][slot + SLOT_GATE] =
        mrw_model_delta_word(job.word[ch][slot + SLOT_GATE], step, 0, &saturated);
    job.word[ch][slot + SLOT_GATE_OFS] =
        mrw_model_delta_word(job.word[ch][slot + SLOT_GATE_OFS], step, 1, &offset_saturated);
    return saturated || offset_saturated;
}

int mrw_model_job_sp_valid(void)
{
    return job.finished && job.routine == ROUTINE_TRAINING ? 1 << job.fsp : 0;
}

int mrw_model_job_train_status(void)
{
    return (job.step_err & 0xFF) | (job.timeout << 8) | ((job.timeout_ch & 0x3) << 9) |
           ((job.fsp & 0x7) << 12);
}

/* A job stopped by a step limit. The counting parts (the restore MRWs with their SETTLE
   wait, and the OSC_START commands of the closing pass with their wait) report the channel
   min(n, NUM_CH - 1), n being the WR_VREF MRWs or OSC_STARTs taken before the cycle ahead of
   the stop. The re-centre and the read and correction of a channel report that channel. The
   reported channel gets its defaults and every other channel keeps its words. A stopped
   restore, like a stopped training, leaves SP_VALID of the set point clear. Returns the
   channel. */
int mrw_model_job_limit(int part, int count)
{
    int ch = count < mrw_build.num_ch - 1 ? count : mrw_build.num_ch - 1;
    int slot;
    if (part != MRW_LIMIT_RESTORE && part != MRW_LIMIT_OSC_START && count >= mrw_build.num_ch) {
        fprintf(stderr, "mrw_model: step limit in part %d of channel %d, past the last channel\n",
                part, count);
        ch = mrw_build.num_ch - 1;
    }
    if (ch < 0)
        ch = 0;
    for (slot = 0; slot < MAX_SLOTS; slot++) {
        int kind = mrw_slot_kind(slot);
        job.word[ch][slot] = kind == KIND_NONE ? 0 : job.dflt[kind];
    }
    job.timeout = 1;
    job.timeout_ch = ch;
    return ch;
}

int mrw_model_job_limit_osc_start(int taken) { return mrw_model_job_limit(MRW_LIMIT_OSC_START, taken); }

/* SP_VALID bits a job's end clears */
int mrw_model_job_sp_valid_clear(void) { return job.timeout ? 1 << job.fsp : 0; }

/* IRQ_STATUS bits a job's end sets: TRAIN_DONE (bit 1) at the end of a training and at a step
   limit of any job, TRAIN_ERR (bit 2) with a step error or a timeout */
int mrw_model_job_irq(void)
{
    int reported = job.timeout || (job.finished && job.routine == ROUTINE_TRAINING);
    if (!reported)
        return 0;
    return 0x2 | ((job.timeout || (job.step_err & 0xFF)) ? 0x4 : 0);
}

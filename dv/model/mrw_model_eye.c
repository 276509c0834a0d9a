#include "mrw_model_int.h"

#include <stdio.h>
#include <string.h>

/* ------------------------------------------------------------------ */
/* EYE SEARCH                                                         */
/* ------------------------------------------------------------------ */

static int bit_set(int mask, int index) { return (mask >> index) & 1; }

static int unit_mask(int units) { return units >= 32 ? -1 : (int)((1u << units) - 1); }

static int coarse_position(const mrw_eye_t *eye, int k) { return eye->range_start + k * eye->step; }

/* floor(x / 2) also below 0, where C division rounds towards 0 */
static int floor_half(int x) { return x >= 0 ? x / 2 : -((1 - x) / 2); }

static int phase_length(const mrw_eye_t *eye, eye_phase_t phase)
{
    switch (phase) {
    case EYE_COARSE:
        return eye->points;
    case EYE_LEFT:
    case EYE_RIGHT:
        return eye->step + 2 * eye->min_run - 1;
    default:
        return 0;
    }
}

/* Position of unit u in probe j of a fine scan */
static int fine_position(const mrw_eye_t *eye, eye_phase_t phase, int u, int j)
{
    if (phase == EYE_LEFT)
        return eye->anchor_left[u] - eye->step - eye->min_run + 1 + j;
    return eye->anchor_right[u] - eye->min_run + 1 + j;
}

/* A run qualifies with max(1, ceil(F / S)) points. The longest wins, the lowest on a tie,
   except in the WL step, where the lowest run starting at k = 1 or above wins. */
static void choose_runs(mrw_eye_t *eye)
{
    int need = (eye->min_run + eye->step - 1) / eye->step;
    int u;
    if (need < 1)
        need = 1;

    eye->pass_found = 0;
    for (u = 0; u < eye->units; u++) {
        int best_len = 0;
        int k = 0;
        if (!bit_set(eye->pass_units, u))
            continue;
        while (k < eye->points) {
            int start;
            int better;
            if (!eye->coarse_pass[u][k]) {
                k++;
                continue;
            }
            start = k;
            while (k < eye->points && eye->coarse_pass[u][k])
                k++;
            if (eye->first_run)
                better = start >= 1 && best_len == 0;
            else
                better = k - start > best_len;
            if (k - start >= need && better) {
                best_len = k - start;
                eye->anchor_left[u] = coarse_position(eye, start);
                eye->anchor_right[u] = coarse_position(eye, k - 1);
            }
        }
        if (best_len > 0) {
            eye->pass_found |= (int)(1u << u);
            eye->split[u] = floor_half(eye->anchor_left[u] + eye->anchor_right[u]);
        }
    }
}

/* Left edge a_L + 1 - n_L, passes counted up to a_L = min(c_k1 + F - 1, m).
   A WL unit that passed every probe it took here saw no rising transition. */
static void find_left_edges(mrw_eye_t *eye)
{
    int scan_len = phase_length(eye, EYE_LEFT);
    int u;
    for (u = 0; u < eye->units; u++) {
        int last;
        int count = 0;
        int failed = 0;
        int i;
        if (!bit_set(eye->pass_found, u))
            continue;
        last = eye->anchor_left[u] + eye->min_run - 1;
        if (last > eye->split[u])
            last = eye->split[u];
        for (i = 0; i < scan_len; i++) {
            int pos = fine_position(eye, EYE_LEFT, u, i);
            if (pos <= last && eye->scan_pass[u][i])
                count++;
            if (pos >= 0 && !eye->scan_pass[u][i])
                failed = 1;
        }
        eye->left[u] = last + 1 - count;
        if (eye->first_run && !failed)
            eye->no_transition |= (int)(1u << u);
    }
}

/* Right edge a_R + n_R - 1, passes counted from a_R = max(c_k2 - F + 1, m + 1) */
static void find_right_edges(mrw_eye_t *eye)
{
    int scan_len = phase_length(eye, EYE_RIGHT);
    int u;
    for (u = 0; u < eye->units; u++) {
        int first;
        int count = 0;
        int j;
        if (!bit_set(eye->pass_found, u))
            continue;
        first = eye->anchor_right[u] - eye->min_run + 1;
        if (first < eye->split[u] + 1)
            first = eye->split[u] + 1;
        for (j = 0; j < scan_len; j++)
            if (fine_position(eye, EYE_RIGHT, u, j) >= first && eye->scan_pass[u][j])
                count++;
        eye->right[u] = first + count - 1;
        eye->center[u] = floor_half(eye->left[u] + eye->right[u]);
    }
}

/* Step 5: the units not found yet get another pass at half the step */
static void next_pass(mrw_eye_t *eye)
{
    int remaining = eye->unit_en & ~eye->found;
    if (eye->rescan && remaining && eye->step >= 2) {
        int points = 2 * eye->points - 1;
        eye->pass_index++;
        eye->step = eye->step / 2;
        eye->points = points < 0 ? 0 : (points > 255 ? 255 : points);
        eye->pass_units = remaining;
        eye->pass_found = 0;
        eye->phase = EYE_COARSE;
        memset(eye->coarse_pass, 0, sizeof(eye->coarse_pass));
        return;
    }
    eye->phase = EYE_DONE;
}

static void end_phase(mrw_eye_t *eye)
{
    switch (eye->phase) {
    case EYE_COARSE:
        choose_runs(eye);
        if (eye->pass_found)
            eye->phase = EYE_LEFT;
        else
            next_pass(eye);
        break;
    case EYE_LEFT:
        find_left_edges(eye);
        eye->phase = EYE_RIGHT;
        break;
    case EYE_RIGHT:
        find_right_edges(eye);
        eye->found |= eye->pass_found;
        next_pass(eye);
        break;
    default:
        eye->phase = EYE_DONE;
        break;
    }
    eye->index = 0;
    memset(eye->scan_pass, 0, sizeof(eye->scan_pass));
}

/* Build the probe at the current index; a probe without any unit is skipped and fails */
static void prepare_probe(mrw_eye_t *eye)
{
    while (eye->phase != EYE_DONE) {
        int u;
        if (eye->index >= phase_length(eye, eye->phase)) {
            end_phase(eye);
            continue;
        }

        eye->probe_mask = 0;
        eye->probe_uniform = (eye->phase == EYE_COARSE);
        for (u = 0; u < eye->units; u++) {
            if (eye->phase == EYE_COARSE) {
                eye->probe_pos[u] = coarse_position(eye, eye->index);
                if (bit_set(eye->pass_units, u))
                    eye->probe_mask |= (int)(1u << u);
            } else if (bit_set(eye->pass_found, u)) {
                eye->probe_pos[u] = fine_position(eye, eye->phase, u, eye->index);
                if (eye->probe_pos[u] >= 0)
                    eye->probe_mask |= (int)(1u << u);
            } else {
                eye->probe_pos[u] = -1;
            }
        }

        if (eye->probe_mask) {
            eye->probe_ready = 1;
            eye->commands = 0;
            memset(eye->votes, 0, sizeof(eye->votes));
            return;
        }
        eye->index++;
    }
    eye->probe_ready = 0;
}

static void eye_setup(mrw_eye_t *eye, int units, int unit_en, int min_run, int passes)
{
    memset(eye, 0, sizeof(*eye));
    if (units > MAX_UNITS)
        units = MAX_UNITS;
    if (units < 0)
        units = 0;
    eye->units = units;
    eye->unit_en = unit_en & unit_mask(units);
    eye->min_run = min_run < 0 ? 0 : min_run;
    eye->passes = passes < 1 ? 1 : passes;
}

void mrw_eye_start(mrw_eye_t *eye, int units, int unit_en, int range_start, int step, int points,
                   int min_run, int passes, int rescan, int first_run)
{
    eye_setup(eye, units, unit_en, min_run, passes);
    eye->rescan = rescan != 0;
    eye->first_run = first_run != 0;
    eye->range_start = range_start;
    eye->step = step < 1 ? 1 : step;
    eye->points = points < 0 ? 0 : (points > MAX_POINTS - 1 ? MAX_POINTS - 1 : points);
    eye->pass_units = eye->unit_en;
    eye->phase = EYE_COARSE;
    prepare_probe(eye);
}

/* Fine scans only, around given positions (c_k1 = c_k2 = anchor), every unit found */
void mrw_eye_start_fine(mrw_eye_t *eye, int units, int unit_en, const int *anchor, int step,
                        int min_run, int passes)
{
    int u;
    eye_setup(eye, units, unit_en, min_run, passes);
    eye->step = step < 1 ? 1 : step;
    eye->pass_units = eye->unit_en;
    eye->pass_found = eye->unit_en;
    for (u = 0; u < eye->units; u++) {
        eye->anchor_left[u] = anchor[u];
        eye->anchor_right[u] = anchor[u];
        eye->split[u] = anchor[u];
    }
    eye->phase = eye->unit_en ? EYE_LEFT : EYE_DONE;
    prepare_probe(eye);
}

/* Units with a result, where a WL unit without a transition has none */
int mrw_eye_result_mask(const mrw_eye_t *eye) { return eye->found & ~eye->no_transition; }

void mrw_eye_pass_result(mrw_eye_t *eye, int pass_mask)
{
    int u;
    if (!eye->probe_ready) {
        fprintf(stderr, "mrw_model: eye pass result with no probe outstanding\n");
        return;
    }
    for (u = 0; u < eye->units; u++)
        if (bit_set(pass_mask, u))
            eye->votes[u]++;
    if (++eye->commands < eye->passes)
        return;

    /* majority vote of the probe, units outside the mask fail */
    for (u = 0; u < eye->units; u++) {
        int pass = bit_set(eye->probe_mask, u) && eye->votes[u] > eye->passes / 2;
        if (eye->phase == EYE_COARSE)
            eye->coarse_pass[u][eye->index] = (unsigned char)pass;
        else
            eye->scan_pass[u][eye->index] = (unsigned char)pass;
    }
    eye->index++;
    prepare_probe(eye);
}

/* DPI VIEW OF ONE SEARCH */
static mrw_eye_t dpi_eye;

void mrw_eye_clear_all(void) { memset(&dpi_eye, 0, sizeof(dpi_eye)); }

void mrw_model_eye_begin(int units, int unit_en, int range_start_word, int coarse_step,
                         int points, int min_run, int passes)
{
    mrw_model_eye_begin_rescan(units, unit_en, range_start_word, coarse_step, points, min_run,
                               passes, 0);
}

void mrw_model_eye_begin_rescan(int units, int unit_en, int range_start_word, int coarse_step,
                                int points, int min_run, int passes, int rescan)
{
    mrw_model_eye_begin_wl(units, unit_en, range_start_word, coarse_step, points, min_run, passes,
                           rescan, 0);
}

/* first_run: the WL step's choice of the first qualifying run at k = 1 or above */
void mrw_model_eye_begin_wl(int units, int unit_en, int range_start_word, int coarse_step,
                            int points, int min_run, int passes, int rescan, int first_run)
{
    mrw_eye_start(&dpi_eye, units, unit_en, mrw_linear(range_start_word), coarse_step, points,
                  min_run, passes, rescan, first_run);
}

/* Fine scans only, c_k1 = c_k2 = each unit's centre word */
void mrw_model_eye_begin_recentre(int units, int unit_en, const int *center, int coarse_step,
                                  int min_run, int passes)
{
    int anchor[MAX_UNITS];
    int u;
    for (u = 0; u < MAX_UNITS; u++)
        anchor[u] = mrw_linear(center[u]);
    mrw_eye_start_fine(&dpi_eye, units, unit_en, anchor, coarse_step, min_run, passes);
}

int mrw_model_eye_next(int *pos, int *mask, int *uniform)
{
    int u;
    if (!dpi_eye.probe_ready) {
        *mask = 0;
        *uniform = 0;
        return 0;
    }
    for (u = 0; u < MAX_UNITS; u++)
        pos[u] = (u < dpi_eye.units && dpi_eye.probe_pos[u] >= 0) ? mrw_split_word(dpi_eye.probe_pos[u])
                                                                   : 0;
    *mask = dpi_eye.probe_mask;
    *uniform = dpi_eye.probe_uniform;
    return 1;
}

void mrw_model_eye_command(int pass_mask) { mrw_eye_pass_result(&dpi_eye, pass_mask); }

int mrw_model_eye_result(int *center)
{
    int u;
    int found = mrw_eye_result_mask(&dpi_eye);
    for (u = 0; u < MAX_UNITS; u++)
        center[u] = bit_set(found, u) ? mrw_split_word(dpi_eye.center[u]) : 0;
    return dpi_eye.phase == EYE_DONE ? found : 0;
}

int mrw_model_eye_edges(int *left, int *right)
{
    int found = mrw_eye_result_mask(&dpi_eye);
    int u;
    for (u = 0; u < MAX_UNITS; u++) {
        left[u] = bit_set(found, u) ? mrw_split_word(dpi_eye.left[u]) : 0;
        right[u] = bit_set(found, u) ? mrw_split_word(dpi_eye.right[u]) : 0;
    }
    return dpi_eye.phase == EYE_DONE ? found : 0;
}

int mrw_model_eye_pass_index(void) { return dpi_eye.pass_index; }

/* WL units found in a pass whose left scan passed throughout */
int mrw_model_eye_no_transition(void) { return dpi_eye.no_transition; }

/* ------------------------------------------------------------------ */
/* VREF GRID                                                          */
/* ------------------------------------------------------------------ */

static int clamp_code(int code) { return code < 0 ? 0 : (code > 127 ? 127 : code); }

static const int fine_offsets[6] = {-3, -2, -1, 1, 2, 3};

static int all_groups(const mrw_grid_t *grid) { return (1 << grid->groups) - 1; }

/* Offer the point at the current index, moving on to the next phase where one ends */
static void grid_prepare(mrw_grid_t *grid)
{
    int g;
    while (grid->phase != GRID_DONE) {
        if (grid->phase == GRID_COARSE || grid->phase == GRID_REPEAT) {
            int groups = grid->phase == GRID_COARSE ? all_groups(grid) : grid->repeat_groups;
            if (grid->index < grid->points && groups) {
                int code = clamp_code(grid->start + grid->index * grid->step);
                for (g = 0; g < MRW_MODEL_MAX_GROUPS; g++)
                    grid->point_code[g] = code;
                grid->point_groups = groups;
                grid->point_ready = 1;
                return;
            }
        } else if (grid->index < 6 && grid->fine_groups) {
            int q = grid->step / 4 < 1 ? 1 : grid->step / 4;
            for (g = 0; g < MRW_MODEL_MAX_GROUPS; g++)
                grid->point_code[g] = bit_set(grid->fine_groups, g)
                                          ? clamp_code(grid->base[g] + fine_offsets[grid->index] * q)
                                          : 0;
            grid->point_groups = grid->fine_groups;
            grid->point_ready = 1;
            return;
        }

        /* phase ends */
        grid->index = 0;
        if (grid->phase == GRID_COARSE) {
            grid->repeat_groups = 0;
            for (g = 0; g < grid->groups; g++)
                if (grid->score[g] == 0)
                    grid->repeat_groups |= 1 << g;
            if (grid->repeat_groups) {
                grid->phase = GRID_REPEAT;
                grid->halve = 1;
                continue;
            }
        }
        if (grid->phase == GRID_COARSE || grid->phase == GRID_REPEAT) {
            grid->fine_groups = 0;
            for (g = 0; g < grid->groups; g++) {
                grid->base[g] = grid->best[g];
                if (grid->score[g] > 0)
                    grid->fine_groups |= 1 << g;
            }
            grid->phase = GRID_FINE;
            continue;
        }
        grid->phase = GRID_DONE;
    }
    grid->point_ready = 0;
}

void mrw_grid_start(mrw_grid_t *grid, int lanes, int per_lane, int start, int step, int points,
                    const int *dflt)
{
    int g;
    memset(grid, 0, sizeof(*grid));
    grid->lanes = lanes < 1 ? 1 : (lanes > MRW_MODEL_MAX_GROUPS ? MRW_MODEL_MAX_GROUPS : lanes);
    grid->groups = per_lane ? grid->lanes : 1;
    grid->start = start & 0x7F;
    grid->step = step & 0x7F;
    grid->points = points < 0 ? 0 : points;
    for (g = 0; g < MRW_MODEL_MAX_GROUPS; g++) {
        grid->dflt[g] = g < grid->groups ? dflt[g] & 0x7F : 0;
        grid->best[g] = grid->dflt[g];
    }
    grid->phase = GRID_COARSE;
    grid_prepare(grid);
}

int mrw_grid_uniform(const mrw_grid_t *grid)
{
    int g;
    int first = -1;
    for (g = 0; g < grid->groups; g++) {
        if (!bit_set(grid->point_groups, g))
            continue;
        if (first < 0)
            first = grid->point_code[g];
        else if (grid->point_code[g] != first)
            return 0;
    }
    return 1;
}

int mrw_grid_unit_en(const mrw_grid_t *grid)
{
    int g;
    int units = 0;
    if (grid->groups == 1)
        return bit_set(grid->point_groups, 0) ? unit_mask(8 * grid->lanes) : 0;
    for (g = 0; g < grid->groups; g++)
        if (bit_set(grid->point_groups, g))
            units |= (int)(0xFFu << (8 * g));
    return units;
}

/* width[u]: linear width of unit u at the point, 0 when not found */
void mrw_grid_point_result(mrw_grid_t *grid, const int *width)
{
    int g;
    if (!grid->point_ready) {
        fprintf(stderr, "mrw_model: Vref point result with no point outstanding\n");
        return;
    }
    for (g = 0; g < grid->groups; g++) {
        int first = grid->groups == 1 ? 0 : 8 * g;
        int count = grid->groups == 1 ? 8 * grid->lanes : 8;
        int score = -1;
        int u;
        if (!bit_set(grid->point_groups, g))
            continue;
        for (u = first; u < first + count; u++)
            if (score < 0 || width[u] < score)
                score = width[u];
        if (score > grid->score[g]) {
            grid->score[g] = score;
            grid->best[g] = grid->point_code[g];
        }
    }
    grid->index++;
    grid_prepare(grid);
}

int mrw_grid_found(const mrw_grid_t *grid)
{
    int g;
    int found = 0;
    for (g = 0; g < grid->groups; g++)
        if (grid->score[g] > 0)
            found |= 1 << g;
    return found;
}

/* DPI VIEW OF ONE GRID */
static mrw_grid_t dpi_grid;

void mrw_model_vref_begin(int lanes, int per_lane, int start, int step, int points,
                          const int *dflt)
{
    mrw_grid_start(&dpi_grid, lanes, per_lane, start, step, points, dflt);
}

int mrw_model_vref_next(int *code, int *group_mask, int *uniform, int *unit_en, int *halve)
{
    int g;
    for (g = 0; g < MRW_MODEL_MAX_GROUPS; g++)
        code[g] = dpi_grid.point_ready ? dpi_grid.point_code[g] : 0;
    *group_mask = dpi_grid.point_ready ? dpi_grid.point_groups : 0;
    *uniform = dpi_grid.point_ready ? mrw_grid_uniform(&dpi_grid) : 0;
    *unit_en = dpi_grid.point_ready ? mrw_grid_unit_en(&dpi_grid) : 0;
    *halve = dpi_grid.point_ready ? dpi_grid.halve : 0;
    return dpi_grid.point_ready;
}

void mrw_model_vref_point(int found, const int *left, const int *right)
{
    int width[MAX_UNITS];
    int u;
    for (u = 0; u < MAX_UNITS; u++)
        width[u] = bit_set(found, u) ? mrw_linear(right[u]) - mrw_linear(left[u]) + 1 : 0;
    mrw_grid_point_result(&dpi_grid, width);
}

int mrw_model_vref_result(int *code)
{
    int g;
    for (g = 0; g < MRW_MODEL_MAX_GROUPS; g++)
        code[g] = g < dpi_grid.groups ? dpi_grid.best[g] : 0;
    return dpi_grid.phase == GRID_DONE ? mrw_grid_found(&dpi_grid) : 0;
}

/* ------------------------------------------------------------------ */
/* FIFO DATA                                                          */
/* ------------------------------------------------------------------ */

#define MAX_TRANSFERS 112 /* 7 passes of 16 transfers */

static void prbs_sequence(int width, int seed, int count, unsigned char *bits)
{
    int mask = (1 << width) - 1;
    int state = seed & mask;
    int i;
    for (i = 0; i < count; i++) {
        int bit = ((state >> (width - 1)) ^ (state >> (width - 2))) & 1;
        state = ((state << 1) | bit) & mask;
        bits[i] = (unsigned char)bit;
    }
}

static void dq_sequence(int pattern, int dq, unsigned char *bits)
{
    if (pattern == MRW_PAT_PRBS15)
        prbs_sequence(15, 0x7FFF ^ (dq << 4), MAX_TRANSFERS, bits);
    else if (pattern == MRW_PAT_AGGRESSOR) {
        int i;
        prbs_sequence(7, 0x7F ^ ((dq & ~7) << 2), MAX_TRANSFERS, bits);
        for (i = 0; i < MAX_TRANSFERS; i++)
            if ((i / 16) % 8 == dq % 8)
                bits[i] ^= 1;
    } else
        prbs_sequence(7, 0x7F ^ (dq << 2), MAX_TRANSFERS, bits);
}

int mrw_model_fifo_bit(int pattern, int dq, int transfer)
{
    unsigned char bits[MAX_TRANSFERS];
    if (transfer < 0 || transfer >= MAX_TRANSFERS)
        return 0;
    dq_sequence(pattern & 3, dq, bits);
    return bits[transfer];
}

void mrw_model_fifo_beat(int pattern, int lanes, int pass, int beat, int *data)
{
    int dq;
    int i;
    for (i = 0; i < BEAT_WORDS; i++)
        data[i] = 0;
    for (dq = 0; dq < 8 * lanes && dq < 32; dq++) {
        unsigned char bits[MAX_TRANSFERS];
        dq_sequence(pattern & 3, dq, bits);
        for (i = 0; i < 8; i++) {
            int transfer = 16 * pass + 8 * beat + i;
            int bit = dq * 8 + i;
            if (transfer < MAX_TRANSFERS && bits[transfer])
                data[bit / 32] |= (int)(1u << (bit % 32));
        }
    }
}

int mrw_model_cbt_opcode(int pass) { return (pass & 1) ? 0xA5 : 0x5A; }

int mrw_model_rdqcal_expected(int lo, int hi, int inv, int beat, int dq)
{
    int pattern = ((hi & 0xFF) << 8) | (lo & 0xFF);
    int invert = bit_set(inv, dq % 8) ? 0xFF : 0x00;
    return ((pattern >> (8 * (beat & 1))) & 0xFF) ^ invert;
}

/* ------------------------------------------------------------------ */
/* GATE STEP                                                          */
/* ------------------------------------------------------------------ */

int mrw_model_gate_probe_writes(int lanes, int uniform, int mask, const int *pos, int *slot,
                                int *mode, int *data)
{
    int lane;
    int count = 0;

    if (uniform) {
        slot[0] = SLOT_GATE;
        mode[0] = MRW_TWR_CHANNEL;
        data[0] = pos[0] & 0xFFFF;
        return 1;
    }
    for (lane = 0; lane < lanes; lane++) {
        if (!bit_set(mask, lane))
            continue;
        slot[count] = SLOTS_PER_LANE * lane + SLOT_GATE;
        mode[count] = MRW_TWR_WORD;
        data[count] = pos[lane] & 0xFFFF;
        count++;
    }
    return count;
}

int mrw_model_gate_final_writes(int lanes, int found, const int *center, const int *dflt,
                                int *slot, int *data)
{
    int lane;
    for (lane = 0; lane < lanes; lane++) {
        slot[lane] = SLOTS_PER_LANE * lane + SLOT_GATE;
        data[lane] = (bit_set(found, lane) ? center[lane] : dflt[lane]) & 0xFFFF;
    }
    return lanes;
}

#include "mrw_model_int.h"

#include <string.h>

/* Channel parameters as the test plan's device and channel model names them */
enum {
    CHAN_CA_C,
    CHAN_CA_H0,
    CHAN_CA_VOPT,
    CHAN_CA_SLOPE,
    CHAN_WL_E,
    CHAN_G_LO,
    CHAN_G_HI,
    CHAN_RD_C,
    CHAN_RD_H0,
    CHAN_RD_VOPT,
    CHAN_RD_SLOPE,
    CHAN_WR_C,
    CHAN_WR_H0,
    CHAN_WR_VOPT,
    CHAN_WR_SLOPE,
    CHAN_JITTER,
    CHAN_TDQS2DQ,
    NUM_CHAN_PARAMS
};

static int chan[MAX_CH][NUM_CHAN_PARAMS][MAX_UNITS];

void mrw_model_chan_reset(void) { memset(chan, 0, sizeof(chan)); }

void mrw_model_chan_set(int ch, int param, int index, int value)
{
    if (ch < 0 || ch >= MAX_CH || param < 0 || param >= NUM_CHAN_PARAMS || index < 0 ||
        index >= MAX_UNITS)
        return;
    chan[ch][param][index] = value;
}

/* Half width H(v) = max(0, H0 - floor(|v - VOPT| * SLOPE / 16)); 0 means no eye */
static int half_width(int h0, int vopt, int slope, int vref)
{
    int distance = vref > vopt ? vref - vopt : vopt - vref;
    int half = h0 - distance * slope / 16;
    return half > 0 ? half : 0;
}

/*
 * True result of every unit of a step (bit of the Training table) at Vref code vref, in
 * linear taps: the eye centre, or for WL the 0-to-1 edge. Returns the units that have an
 * eye at that Vref.
 */
int mrw_model_true_centers(int ch, int step, int vref, double *center)
{
    int lanes = mrw_build.lanes;
    int open = 0;
    int u;

    for (u = 0; u < MAX_UNITS; u++)
        center[u] = 0.0;
    if (ch < 0 || ch >= MAX_CH)
        return 0;

    switch (step) {
    case 0:
        center[0] = chan[ch][CHAN_CA_C][0];
        if (half_width(chan[ch][CHAN_CA_H0][0], chan[ch][CHAN_CA_VOPT][0], chan[ch][CHAN_CA_SLOPE][0],
                       vref) > 0)
            open = 1;
        break;
    case 1:
        for (u = 0; u < lanes; u++) {
            center[u] = chan[ch][CHAN_WL_E][u];
            open |= 1 << u;
        }
        break;
    case 2:
        for (u = 0; u < lanes; u++) {
            center[u] = (chan[ch][CHAN_G_LO][u] + chan[ch][CHAN_G_HI][u]) / 2.0;
            if (chan[ch][CHAN_G_HI][u] >= chan[ch][CHAN_G_LO][u])
                open |= 1 << u;
        }
        break;
    case 3:
    case 4:
        for (u = 0; u < 8 * lanes; u++) {
            center[u] = chan[ch][CHAN_RD_C][u];
            if (half_width(chan[ch][CHAN_RD_H0][u], chan[ch][CHAN_RD_VOPT][u / 8],
                           chan[ch][CHAN_RD_SLOPE][u / 8], vref) > 0)
                open |= (int)(1u << u);
        }
        break;
    case 5:
    case 6:
        for (u = 0; u < 8 * lanes; u++) {
            center[u] = chan[ch][CHAN_WR_C][u];
            if (half_width(chan[ch][CHAN_WR_H0][u], chan[ch][CHAN_WR_VOPT][0], chan[ch][CHAN_WR_SLOPE][0],
                           vref) > 0)
                open |= (int)(1u << u);
        }
        break;
    default:
        break;
    }
    return open;
}

/* Pass window [lo, hi] without jitter of one unit at Vref code vref; 0 when there is none */
int mrw_model_true_window(int ch, int step, int unit, int vref, int *lo, int *hi)
{
    int center;
    int half;
    *lo = 0;
    *hi = -1;
    if (ch < 0 || ch >= MAX_CH || unit < 0 || unit >= MAX_UNITS)
        return 0;
    switch (step) {
    case 0:
        center = chan[ch][CHAN_CA_C][0];
        half = half_width(chan[ch][CHAN_CA_H0][0], chan[ch][CHAN_CA_VOPT][0], chan[ch][CHAN_CA_SLOPE][0],
                          vref);
        break;
    case 2:
        *lo = chan[ch][CHAN_G_LO][unit];
        *hi = chan[ch][CHAN_G_HI][unit];
        return *hi >= *lo;
    case 3:
    case 4:
        center = chan[ch][CHAN_RD_C][unit];
        half = half_width(chan[ch][CHAN_RD_H0][unit], chan[ch][CHAN_RD_VOPT][unit / 8],
                          chan[ch][CHAN_RD_SLOPE][unit / 8], vref);
        break;
    case 5:
    case 6:
        center = chan[ch][CHAN_WR_C][unit];
        half = half_width(chan[ch][CHAN_WR_H0][unit], chan[ch][CHAN_WR_VOPT][0], chan[ch][CHAN_WR_SLOPE][0],
                          vref);
        break;
    default:
        return 0;
    }
    if (half <= 0)
        return 0;
    *lo = center - half;
    *hi = center + half;
    return 1;
}

double mrw_model_true_center(int lo_lin, int hi_lin) { return (lo_lin + hi_lin) / 2.0; }

/* ------------------------------------------------------------------ */
/* OSCILLATOR CONVERSION                                              */
/* ------------------------------------------------------------------ */

static unsigned estimate(unsigned k, unsigned count)
{
    unsigned long long scaled = (unsigned long long)(k & 0xFFFFFF) * 256u;
    return (unsigned)(scaled / count);
}

/* Desired write DQ offset of a channel from count n and its OSC_BASE word; 1 when rejected */
int mrw_model_osc_desired(int k, int count, int base_word, int window, int *desired)
{
    int base = base_word & 0x7FFF;
    int difference = count > base ? count - base : base - count;
    long long delta;
    *desired = 0;
    if (!(base_word & 0x8000) || count == 0 || base == 0 || difference > window)
        return 1;
    delta = (long long)estimate((unsigned)k, (unsigned)count) - (long long)estimate((unsigned)k, (unsigned)base);
    /* floor division, so halves round towards positive */
    delta += 128;
    *desired = (int)(delta >= 0 ? delta / 256 : -((-delta + 255) / 256));
    return 0;
}

int mrw_model_osc_lane_step(int desired, int ofs_word)
{
    int applied = (short)(ofs_word & 0xFFFF);
    int step = desired - applied;
    return step > 4 ? 4 : (step < -4 ? -4 : step);
}

/* One word of a delta (Update windows, Deltas): a delay moves as a linear position and an
   offset as a signed 16-bit count, both saturating; saturated is set when the exact result
   leaves the range */
int mrw_model_delta_word(int word, int step, int is_offset, int *saturated)
{
    *saturated = 0;
    if (is_offset) {
        int value = (short)(word & 0xFFFF) + step;
        if (value > 0x7FFF || value < -0x8000) {
            *saturated = 1;
            value = value > 0 ? 0x7FFF : -0x8000;
        }
        return value & 0xFFFF;
    } else {
        int position = mrw_linear(word & 0xFFFF) + step;
        int top = 256 * mrw_build.taps - 1;
        if (position < 0 || position > top) {
            *saturated = 1;
            position = position < 0 ? 0 : top;
        }
        return mrw_split_word(position);
    }
}

#include "mrw_model_int.h"

#include <limits.h>
#include <string.h>

/* ------------------------------------------------------------------ */
/* TRACKING STATE                                                     */
/* ------------------------------------------------------------------ */

#define VOTE_LIMIT 8
#define GATE_SETTLE 64

typedef struct {
    int word[MAX_SLOTS];
    int write_step[MAX_LANES]; /* pending write step, 0 none */
    int gate_step[MAX_LANES];  /* pending gate step, 0 none */
    long long gate_since[MAX_LANES];
    long long gate_applied[MAX_LANES];
    long long wait_from[MAX_LANES]; /* cycles of the lane's last gate step, pending to applied */
    long long wait_to[MAX_LANES];
    int vote[MAX_LANES];

    /* gate request */
    long long stretch; /* first cycle of the wait before a request, -1 none */
    long long last_cycle;
    int waited;        /* a gate step waited in the cycle before */
    int hold;          /* the channel holds its gate request */
    int closed;        /* cycles with a request held and the window closed */
    int unacked;       /* cycles of the predicted request without acknowledge */
    int withdrawn;     /* the predicted request timed out, until the hold drops */
} track_channel_t;

static struct {
    track_channel_t ch[MAX_CH];
    int track_cfg;
    int osc_k;
    int window;
    int rejects;
    int saturated;
    int info[MRW_TRACK_INFO_COUNT];
} track;

static unsigned estimate(unsigned k, unsigned count)
{
    unsigned long long scaled = (unsigned long long)(k & 0xFFFFFF) << 8;
    return count == 0 ? 0xFFFFFFFFu : (unsigned)(scaled / count);
}

static int floor_div(long long value, int divisor)
{
    return (int)(value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor));
}

static int clamp_step(int value)
{
    return value > 4 ? 4 : (value < -4 ? -4 : value);
}

static void clear_channel(track_channel_t *c, int writes, int gates)
{
    int lane;
    for (lane = 0; lane < MAX_LANES; lane++) {
        if (writes)
            c->write_step[lane] = 0;
        if (gates) {
            c->gate_step[lane] = 0;
            c->gate_since[lane] = -1;
            c->gate_applied[lane] = -(1LL << 40);
            c->wait_to[lane] = -1;
            c->vote[lane] = 0;
        }
    }
    if (gates) {
        c->stretch = -1;
        c->waited = 0;
        c->hold = 0;
        c->closed = 0;
        c->unacked = 0;
        c->withdrawn = 0;
    }
}

/* ------------------------------------------------------------------ */
/* SET-UP                                                             */
/* ------------------------------------------------------------------ */

void mrw_model_track_reset(void)
{
    int ch;
    memset(&track, 0, sizeof(track));
    for (ch = 0; ch < MAX_CH; ch++) {
        int lane;
        clear_channel(&track.ch[ch], 1, 1);
        for (lane = 0; lane < MAX_LANES; lane++)
            track.ch[ch].wait_from[lane] = -1;
        track.ch[ch].last_cycle = -1;
    }
    track.osc_k = 0x100000;
    track.window = 0x100;
    track.track_cfg = 0x02001000;
}

void mrw_model_track_config(int track_cfg, int osc_k, int osc_cfg)
{
    track.track_cfg = track_cfg;
    track.osc_k = osc_k & 0xFFFFFF;
    track.window = osc_cfg & 0x7FFF;
}

void mrw_model_track_set_word(int ch, int slot, int word) { track.ch[ch].word[slot] = word & 0xFFFF; }

int mrw_model_track_word(int ch, int slot) { return track.ch[ch].word[slot]; }

/* A loop that stops running holds no step and no vote */
void mrw_model_track_stop(int writes, int gates)
{
    int ch;
    for (ch = 0; ch < mrw_build.num_ch; ch++)
        clear_channel(&track.ch[ch], writes, gates);
}

int mrw_model_track_flags(void) { return (track.rejects ? 1 : 0) | (track.saturated ? 2 : 0); }

void mrw_model_track_clear_flags(void)
{
    track.rejects = 0;
    track.saturated = 0;
}

/* ------------------------------------------------------------------ */
/* OSCILLATOR MEASUREMENT                                             */
/* ------------------------------------------------------------------ */

/* Check and conversion of count n against the baseline word; info gets the figures */
int mrw_model_track_convert(int k, int count, int base_word, int window, int *info)
{
    int base = base_word & 0x7FFF;
    int difference = count > base ? count - base : base - count;
    long long delta;
    info[MRW_TRACK_N] = count;
    info[MRW_TRACK_B] = base;
    info[MRW_TRACK_EN] = 0;
    info[MRW_TRACK_EB] = 0;
    info[MRW_TRACK_DESIRED] = 0;
    info[MRW_TRACK_REJECTED] = 1;
    if (!(base_word & 0x8000) || count == 0 || base == 0 || difference > window)
        return 1;
    info[MRW_TRACK_EN] = (int)estimate((unsigned)k, (unsigned)count);
    info[MRW_TRACK_EB] = (int)estimate((unsigned)k, (unsigned)base);
    delta = (long long)(unsigned)info[MRW_TRACK_EN] - (long long)(unsigned)info[MRW_TRACK_EB];
    info[MRW_TRACK_DESIRED] = floor_div(delta + 128, 256);
    info[MRW_TRACK_REJECTED] = 0;
    return 0;
}

/* Every pending write step of the channel goes when its measurement asks for the start */
void mrw_model_track_start(int ch) { clear_channel(&track.ch[ch], 1, 0); }

/* Both MRR bytes of a read are back: check, convert and set the lanes' pending steps.
   Returns the lanes with a step as a mask, -1 for a rejected count. */
int mrw_model_track_read(int ch, int lsb, int msb, int *info)
{
    track_channel_t *c = &track.ch[ch];
    int count = ((msb & 0x7F) << 8) | (lsb & 0xFF);
    int lane;
    int mask = 0;
    if (mrw_model_track_convert(track.osc_k, count, c->word[SLOT_OSC_BASE], track.window,
                                track.info)) {
        track.rejects = 1;
        memcpy(info, track.info, sizeof(track.info));
        return -1;
    }
    for (lane = 0; lane < mrw_build.lanes; lane++) {
        int applied = (short)c->word[lane * SLOTS_PER_LANE + SLOT_WR_OFS];
        c->write_step[lane] = clamp_step(track.info[MRW_TRACK_DESIRED] - applied);
        if (c->write_step[lane] != 0)
            mask |= 1 << lane;
    }
    memcpy(info, track.info, sizeof(track.info));
    return mask;
}

/* ------------------------------------------------------------------ */
/* GATE VOTES                                                         */
/* ------------------------------------------------------------------ */

/* One cycle of gate samples, one bit per lane of every channel (channel-major), for the
   channels of process (one bit each); running has a bit per channel whose gate loop runs.
   A lane ignores samples from the cycle its step is pending until 64 cycles after the cycle
   the step was applied. Returns the lanes whose step became pending, same bit order. */
int mrw_model_track_gate_cycle_mask(long long cycle, int process, int running, int early,
                                    int late)
{
    int ch;
    int lane;
    int fired = 0;
    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        track_channel_t *c = &track.ch[ch];
        if (!((process >> ch) & 1))
            continue;
        if (!((running >> ch) & 1)) {
            clear_channel(c, 0, 1);
            continue;
        }
        for (lane = 0; lane < mrw_build.lanes; lane++) {
            int bit = ch * mrw_build.lanes + lane;
            if (c->gate_step[lane] != 0 || cycle <= c->gate_applied[lane] + GATE_SETTLE) {
                c->vote[lane] = 0;
                continue;
            }
            c->vote[lane] += ((late >> bit) & 1) - ((early >> bit) & 1);
            if (c->vote[lane] == VOTE_LIMIT || c->vote[lane] == -VOTE_LIMIT) {
                c->gate_step[lane] = c->vote[lane] > 0 ? 1 : -1;
                c->gate_since[lane] = cycle + 1;
                c->wait_from[lane] = cycle + 1;
                c->wait_to[lane] = LLONG_MAX;
                c->vote[lane] = 0;
                fired |= 1 << bit;
            }
        }
    }
    return fired;
}

int mrw_model_track_gate_cycle(long long cycle, int running, int early, int late)
{
    return mrw_model_track_gate_cycle_mask(cycle, -1, running ? -1 : 0, early, late);
}

int mrw_model_track_vote(int ch, int lane) { return track.ch[ch].vote[lane]; }

/* ------------------------------------------------------------------ */
/* LANE OPERATIONS                                                    */
/* ------------------------------------------------------------------ */

int mrw_model_track_pending(int ch, int lane, int gate)
{
    return gate ? track.ch[ch].gate_step[lane] : track.ch[ch].write_step[lane];
}

long long mrw_model_track_gate_since(int ch, int lane) { return track.ch[ch].gate_since[lane]; }

static void move_word(track_channel_t *c, int slot, int step, int is_offset)
{
    int saturated;
    c->word[slot] = mrw_model_delta_word(c->word[slot], step, is_offset, &saturated);
    if (saturated)
        track.saturated = 1;
}

/* Apply the pending step of one lane in the given cycle; returns the step, 0 when none */
int mrw_model_track_apply(int ch, int lane, int gate, long long cycle)
{
    track_channel_t *c = &track.ch[ch];
    int base = lane * SLOTS_PER_LANE;
    int step;
    int bit;
    if (gate) {
        step = c->gate_step[lane];
        if (step == 0)
            return 0;
        move_word(c, base + SLOT_GATE, step, 0);
        move_word(c, base + SLOT_GATE_OFS, step, 1);
        c->gate_step[lane] = 0;
        c->gate_since[lane] = -1;
        c->gate_applied[lane] = cycle;
        c->wait_to[lane] = cycle;
        c->vote[lane] = 0;
        return step;
    }
    step = c->write_step[lane];
    if (step == 0)
        return 0;
    for (bit = 0; bit < 8; bit++)
        move_word(c, base + SLOT_WR_DQ + bit, step, 0);
    move_word(c, base + SLOT_WR_OFS, step, 1);
    c->write_step[lane] = 0;
    return step;
}

int mrw_model_track_write_pending(int ch)
{
    int lane;
    int mask = 0;
    for (lane = 0; lane < mrw_build.lanes; lane++)
        if (track.ch[ch].write_step[lane] != 0)
            mask |= 1 << lane;
    return mask;
}

/* ------------------------------------------------------------------ */
/* GATE REQUEST                                                       */
/* ------------------------------------------------------------------ */

static int gate_waiting(const track_channel_t *c, long long cycle)
{
    int lane;
    for (lane = 0; lane < mrw_build.lanes; lane++)
        if (c->wait_from[lane] >= 0 && c->wait_from[lane] <= cycle && cycle <= c->wait_to[lane])
            return 1;
    return 0;
}

/*
 * One cycle of the gate request of channel ch, called in cycle order once every lane
 * operation of that cycle is known. running: the gate loop runs on the channel; busy: a
 * handshake is in progress; open, ack: the window and dfi_phyupd_ack in that cycle;
 * measuring: a measurement holds a request. The request is held from GATE_WAIT cycles
 * into a stretch of waiting until the cycle after the last cycle with a step waiting, and
 * the channel gives up after TPHYUPD_RESP + 2 cycles holding a request with the window
 * closed. The predicted request is the hold of the cycle before, withdrawn after
 * TPHYUPD_RESP cycles without acknowledge, as seen with no measurement.
 */
int mrw_model_track_gate_request(int ch, long long cycle, int running, int busy, int open, int ack,
                                 int measuring, int wait, int resp)
{
    track_channel_t *c = &track.ch[ch];
    int limit = wait > 1 ? wait : 1;
    int timeout_limit = resp > 1 ? resp : 1;
    int waiting = gate_waiting(c, cycle);
    int request = c->hold && !c->withdrawn && !busy;
    int hold;
    int flags = 0;

    if (request) {
        flags |= MRW_GATE_REQ;
        c->unacked = ack ? 0 : c->unacked + 1;
        if (c->unacked >= timeout_limit) {
            flags |= MRW_GATE_TIMEOUT;
            c->withdrawn = 1;
        }
    }

    if (!running || busy) {
        hold = 0;
        c->stretch = -1;
    } else if (c->hold) {
        hold = waiting || c->waited;
    } else {
        hold = 0;
        if (waiting) {
            if (c->stretch < 0)
                c->stretch = cycle;
            if (cycle >= c->stretch + limit)
                hold = 1;
        } else {
            c->stretch = -1;
        }
    }

    c->closed = (hold || measuring) && !open ? c->closed + 1 : 0;
    if (c->closed >= timeout_limit + 2) {
        flags |= MRW_GATE_GIVE_UP;
        hold = 0;
        c->closed = 0;
        c->stretch = -1;
    }
    if (hold && !c->hold)
        flags |= MRW_GATE_RAISE;
    if (hold)
        flags |= MRW_GATE_HOLD;
    else {
        c->withdrawn = 0;
        c->unacked = 0;
    }
    c->hold = hold;
    c->waited = waiting;
    c->last_cycle = cycle;
    return flags;
}

int mrw_model_track_gate_waiting(int ch, long long cycle) { return gate_waiting(&track.ch[ch], cycle); }

/* ------------------------------------------------------------------ */
/* GATE STEPS DURING A JOB                                            */
/* ------------------------------------------------------------------ */

/*
 * The lane whose gate step is applied in cycle a of a job, channel-major, or -1. running has
 * a bit per handed-over channel whose loop runs while the job runs; the masks give, per
 * channel, a command on offer in a and in a + 1 and a response owed in a - 1 and in a.
 */
int mrw_model_track_job_pick(long long cycle, int running, int offer_now, int offer_next,
                             int owed_before, int owed_now)
{
    int quiet = running & ~(offer_now | offer_next | owed_before | owed_now);
    int ch;
    int lane;
    for (ch = 0; ch < mrw_build.num_ch; ch++) {
        const track_channel_t *c = &track.ch[ch];
        if (!((quiet >> ch) & 1))
            continue;
        for (lane = 0; lane < mrw_build.lanes; lane++)
            if (c->gate_step[lane] != 0 && c->gate_since[lane] <= cycle)
                return ch * mrw_build.lanes + lane;
    }
    return -1;
}

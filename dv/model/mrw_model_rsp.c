#include "mrw_model_int.h"

#include <string.h>

/*
 * Owed and stale responses per channel (interface spec, Owed responses). The caller
 * gives the cycle of every event; events of one cycle are handed in the order give-up
 * check, stop, commands, beats.
 */
typedef struct {
    int step_limit;
    int owed[MAX_CH];
    int stale[MAX_CH];
    int in_flight[MAX_CH]; /* judgement of a response whose first beat has arrived, or -1 */
    int drain[MAX_CH];
    long long last_stale;  /* cycle a response last turned stale */
    long long drain_event; /* e: last give-up, beat or command of a draining channel */
    int drain_limit;       /* STEP_LIMIT in cycle e */
    long long drain_entry; /* last cycle a channel entered the drain */
    long long drain_count_at; /* last cycle counted towards the drain bound */
    int drain_events;      /* cycles since the last entry that extended the drain */
    int left_offer;        /* a stop left a command on offer, stale when it is taken */
    int rsp_err;
} mrw_rsp_t;

static mrw_rsp_t rsp;

static int op_has_response(int op)
{
    return op == 1 || op == 3 || op == 4 || op == 6 || op == 7 || op == 8;
}

static int any_drain(void)
{
    int ch;
    for (ch = 0; ch < MAX_CH; ch++)
        if (rsp.drain[ch])
            return 1;
    return 0;
}

static void drain_event(long long cycle)
{
    rsp.drain_event = cycle;
    rsp.drain_limit = rsp.step_limit;
}

/*
 * A beat or take of a draining channel. The entry cycle itself is e anyway and is not
 * counted; after it only the first 20 * NUM_CH cycles with such traffic extend the drain.
 */
static void drain_traffic(long long cycle)
{
    if (cycle == rsp.drain_entry) {
        drain_event(cycle);
        return;
    }
    if (cycle == rsp.drain_count_at)
        return;
    if (rsp.drain_events >= 20 * mrw_build.num_ch)
        return;
    rsp.drain_events++;
    rsp.drain_count_at = cycle;
    drain_event(cycle);
}

static void drain_start(long long cycle)
{
    rsp.drain_entry = cycle;
    rsp.drain_count_at = -1;
    rsp.drain_events = 0;
    drain_event(cycle);
}

static void drain_enter(int ch)
{
    rsp.drain[ch] = 1;
    rsp.owed[ch] = 0;
    rsp.stale[ch] = 0;
    rsp.in_flight[ch] = -1;
}

void mrw_model_rsp_reset(int step_limit)
{
    int ch;
    memset(&rsp, 0, sizeof(rsp));
    rsp.step_limit = step_limit < 1 ? 1 : step_limit;
    rsp.drain_limit = rsp.step_limit;
    rsp.drain_entry = -1;
    rsp.drain_count_at = -1;
    for (ch = 0; ch < MAX_CH; ch++)
        rsp.in_flight[ch] = -1;
}

/* STEP_LIMIT of the active set point changed, counts kept */
void mrw_model_rsp_limit(int step_limit)
{
    rsp.step_limit = step_limit < 1 ? 1 : step_limit;
}

/*
 * Drain end and give-up in this cycle: returns the lowest channel given up plus one, or 0.
 * Draining channels leave together after cycle e + SL, and a give-up starts a drain of every
 * channel that still had a stale response.
 */
int mrw_model_rsp_check(long long cycle)
{
    int lowest = -1;
    int ch;
    if (any_drain() && cycle > rsp.drain_event + rsp.drain_limit) {
        for (ch = 0; ch < MAX_CH; ch++)
            rsp.drain[ch] = 0;
        rsp.drain_events = 0;
    }
    if (cycle - rsp.last_stale < rsp.step_limit)
        return 0;
    for (ch = mrw_build.num_ch - 1; ch >= 0; ch--)
        if (rsp.stale[ch])
            lowest = ch;
    if (lowest < 0)
        return 0;
    for (ch = 0; ch < MAX_CH; ch++)
        if (rsp.stale[ch])
            drain_enter(ch);
    drain_start(cycle);
    return lowest + 1;
}

/* Fault clear with the two filter copies apart: every channel drains from this cycle */
void mrw_model_rsp_drain_all(long long cycle)
{
    int ch;
    for (ch = 0; ch < MAX_CH; ch++)
        drain_enter(ch);
    drain_start(cycle);
}

/*
 * Both filter copies reset, as after the drain of a resynchronisation. A command left on
 * offer by a stop stays owed a stale response, since the reset comes only with no offer.
 */
void mrw_model_rsp_clear(void)
{
    int ch;
    for (ch = 0; ch < MAX_CH; ch++) {
        rsp.owed[ch] = 0;
        rsp.stale[ch] = 0;
        rsp.drain[ch] = 0;
        rsp.in_flight[ch] = -1;
    }
}

/*
 * Stop by a step limit or safe-state entry: everything owed turns stale, and a command on
 * offer that is not taken in the stop cycle is owed a stale response whenever it is taken,
 * through a fault clear, a drain and the next job.
 */
void mrw_model_rsp_stop(long long cycle, int offer_left)
{
    int ch;
    int turned = 0;
    for (ch = 0; ch < MAX_CH; ch++) {
        if (rsp.owed[ch]) {
            rsp.stale[ch] += rsp.owed[ch];
            rsp.owed[ch] = 0;
            turned = 1;
        }
        if (rsp.in_flight[ch] == MRW_RSP_ENGINE)
            rsp.in_flight[ch] = MRW_RSP_STALE;
    }
    if (turned)
        rsp.last_stale = cycle;
    if (offer_left)
        rsp.left_offer = 1;
}

/*
 * A command taken; stale_now when no engine waits for its response. The first take after a
 * stop that left an offer is that offer.
 */
void mrw_model_rsp_command(long long cycle, int ch, int op, int stale_now)
{
    if (rsp.left_offer) {
        stale_now = 1;
        rsp.left_offer = 0;
    }
    if (ch < 0 || ch >= MAX_CH)
        return;
    if (rsp.drain[ch]) {
        drain_traffic(cycle);
        return;
    }
    if (!op_has_response(op))
        return;
    if (stale_now) {
        rsp.stale[ch]++;
        rsp.last_stale = cycle;
    } else {
        rsp.owed[ch]++;
    }
}

/*
 * One response beat: returns MRW_RSP_ENGINE, MRW_RSP_STALE, MRW_RSP_DROPPED or
 * MRW_RSP_DRAINED. A draining channel consumes every beat with RSP_ERR; otherwise the first
 * beat is judged by the counts and the later beats follow it.
 */
int mrw_model_rsp_beat(long long cycle, int ch, int last)
{
    int judgement;
    if (ch < 0 || ch >= mrw_build.num_ch) {
        rsp.rsp_err = 1;
        return MRW_RSP_DROPPED;
    }
    if (rsp.drain[ch]) {
        drain_traffic(cycle);
        rsp.rsp_err = 1;
        return MRW_RSP_DRAINED;
    }
    judgement = rsp.in_flight[ch];
    if (judgement < 0) {
        if (rsp.stale[ch])
            judgement = MRW_RSP_STALE;
        else if (rsp.owed[ch])
            judgement = MRW_RSP_ENGINE;
        else
            judgement = MRW_RSP_DROPPED;
    }
    if (judgement == MRW_RSP_DROPPED)
        rsp.rsp_err = 1;
    if (last) {
        if (judgement == MRW_RSP_STALE && rsp.stale[ch])
            rsp.stale[ch]--;
        else if (judgement == MRW_RSP_ENGINE && rsp.owed[ch])
            rsp.owed[ch]--;
        rsp.in_flight[ch] = -1;
    } else {
        rsp.in_flight[ch] = judgement;
    }
    return judgement;
}

int mrw_model_rsp_owed(int ch) { return ch >= 0 && ch < MAX_CH ? rsp.owed[ch] : 0; }

int mrw_model_rsp_stale(int ch) { return ch >= 0 && ch < MAX_CH ? rsp.stale[ch] : 0; }

int mrw_model_rsp_draining(int ch) { return ch >= 0 && ch < MAX_CH ? rsp.drain[ch] : 0; }

/* Last cycle of the drain in progress, -1 when no channel drains */
long long mrw_model_rsp_drain_end(void)
{
    return any_drain() ? rsp.drain_event + rsp.drain_limit : -1;
}

int mrw_model_rsp_err(void) { return rsp.rsp_err; }

int mrw_model_rsp_left_offer(void) { return rsp.left_offer; }

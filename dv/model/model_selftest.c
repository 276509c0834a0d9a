#include "mrw_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;
static int checks;

static void expect_int(const char *what, long long seen, long long expected)
{
    checks++;
    if (seen != expected) {
        failures++;
        printf("FAIL %s: seen 0x%llx expected 0x%llx\n", what, seen, expected);
    }
}

/* ------------------------------------------------------------------ */
/* SECDED                                                             */
/* ------------------------------------------------------------------ */

static void test_secded(void)
{
    int data = -1;

    /* d0 sits at position 3 = 0b00011, so p1 and p2 are set, and three ones make c0 = 1 */
    expect_int("encode 0x0001", mrw_model_secded_encode(0x0001), 0x00000F);

    /* d15 at position 21 = 0b10101 sets p1, p4 and p16; four ones leave c0 = 0 */
    expect_int("encode 0x8000", mrw_model_secded_encode(0x8000), 0x210012);

    /* d10 at position 15 = 0b01111 sets p1, p2, p4 and p8; five ones make c0 = 1 */
    expect_int("encode 0x0400", mrw_model_secded_encode(0x0400), 0x008117);

    /* all data ones: p1 sees 10 ones (0), p2 9, p4 9, p8 7, p16 5 (1 each); 20 ones, c0 = 0 */
    expect_int("encode 0xFFFF", mrw_model_secded_encode(0xFFFF), 0x3FFFFC);
    expect_int("encode 0x0000", mrw_model_secded_encode(0x0000), 0x000000);

    expect_int("decode clean", mrw_model_secded_decode(0x008117, &data), 0);
    expect_int("decode clean data", data, 0x0400);

    /* position 15 flipped: s = 1^2^4^8 = 15, p = 1 */
    expect_int("decode flip 15", mrw_model_secded_decode(0x000117, &data), 1);
    expect_int("decode flip 15 data", data, 0x0400);

    /* c0 flipped: s = 0, p = 1 */
    expect_int("decode flip 0", mrw_model_secded_decode(0x008116, &data), 1);
    expect_int("decode flip 0 data", data, 0x0400);

    /* position 21 flipped in the all-ones word: s = 21, p = 1 */
    expect_int("decode flip 21", mrw_model_secded_decode(0x1FFFFC, &data), 1);
    expect_int("decode flip 21 data", data, 0xFFFF);

    /* positions 15 and 3 flipped: s = 12, p = 0, data left as read (d0 set, d10 clear) */
    expect_int("decode double", mrw_model_secded_decode(0x00811F ^ 0x8000, &data), 2);
    expect_int("decode double data", data, 0x0001);

    /* bits 0, 8 and 16: s = 24 > 21, p = 1 */
    expect_int("decode syndrome 24", mrw_model_secded_decode(0x010101, &data), 2);
    expect_int("decode syndrome 24 data", data, 0x0000);
}

/* ------------------------------------------------------------------ */
/* REGISTERS, BUILD 2 CHANNELS, 2 LANES, 64 TAPS, 4 SET POINTS        */
/* ------------------------------------------------------------------ */

static void test_registers(void)
{
    int rdata = 0;

    mrw_model_build(2, 2, 64, 4);

    expect_int("ID", mrw_model_reg_read(0x000, &rdata), 0);
    expect_int("ID data", rdata, 0x4D525701);
    mrw_model_reg_read(0x004, &rdata);
    expect_int("PARAM data", rdata, 0x40400202);
    mrw_model_reg_read(0x00C, &rdata);
    expect_int("STATUS after sweep", rdata, 0x1);
    expect_int("ID write", mrw_model_reg_write(0x000, 0, 0xF), 1);
    expect_int("unaligned", mrw_model_reg_read(0x002, &rdata), 1);
    expect_int("hole 0x034", mrw_model_reg_access(0x034), -1);
    mrw_model_reg_read(0x030, &rdata);
    expect_int("SCRUB_CFG reset", rdata, 0x0100);
    expect_int("SCRUB_CFG write", mrw_model_reg_write(0x030, 0x12345678, 0xF), 0);
    mrw_model_reg_read(0x030, &rdata);
    expect_int("SCRUB_CFG data", rdata, 0x5678);
    expect_int("IRQ_STATUS bits", mrw_model_reg_access(0x010), 2);
    mrw_model_reg_write(0x014, -1, 0xF);
    mrw_model_reg_read(0x014, &rdata);
    expect_int("IRQ_ENABLE RSP_ERR, DELTA_SAT and OSC_REJECT", rdata, 0x1FF);

    /* second per-set-point block, set point 2 at 0x160 */
    mrw_model_reg_read(0x160, &rdata);
    expect_int("SCAN_CFG reset", rdata, 0x20);
    mrw_model_reg_read(0x164, &rdata);
    expect_int("RD_VREF_CFG reset", rdata, 0x00060820);
    mrw_model_reg_read(0x168, &rdata);
    expect_int("WR_VREF_CFG reset", rdata, 0x00060810);
    mrw_model_reg_read(0x16C, &rdata);
    expect_int("OSC_CFG reset", rdata, 0x04000100);
    expect_int("SCAN_CFG write", mrw_model_reg_write(0x160, -1, 0xF), 0);
    mrw_model_reg_read(0x160, &rdata);
    expect_int("SCAN_CFG fields", rdata, 0x000300FF);
    mrw_model_reg_write(0x164, -1, 0xF);
    mrw_model_reg_read(0x164, &rdata);
    expect_int("RD_VREF_CFG fields", rdata, 0x000F7F7F);
    mrw_model_reg_write(0x16C, -1, 0xF);
    mrw_model_reg_read(0x16C, &rdata);
    expect_int("OSC_CFG fields", rdata, (int)0xFFFF7FFFu);
    expect_int("SCAN_CFG partial strobe", mrw_model_reg_write(0x170, 0, 0x1), 1);
    expect_int("OSC_CFG FSP3", mrw_model_reg_access(0x17C), 0);
    expect_int("SCAN_CFG FSP4 hole", mrw_model_reg_access(0x180), -1);

    /* set point 3 is the last one, 4 is a hole */
    expect_int("FSP3 OSC_K access", mrw_model_reg_access(0x040 + 0x60 + 0x1C), 0);
    expect_int("FSP4 RATE access", mrw_model_reg_access(0x040 + 0x80), -1);

    mrw_model_reg_read(0x044, &rdata);
    expect_int("TRAIN_CFG reset", rdata, 0x000803FF);
    expect_int("TRAIN_CFG even passes", mrw_model_reg_write(0x044, 0x000802FF, 0xF), 1);
    expect_int("TRAIN_CFG zero passes", mrw_model_reg_write(0x044, 0x000800FF, 0xF), 1);
    mrw_model_reg_read(0x044, &rdata);
    expect_int("TRAIN_CFG kept", rdata, 0x000803FF);
    expect_int("TRAIN_CFG 5 passes", mrw_model_reg_write(0x044, 0xFF0805FF, 0xF), 0);
    mrw_model_reg_read(0x044, &rdata);
    expect_int("TRAIN_CFG reserved bits", rdata, 0x000805FF);

    expect_int("EYE_CFG partial strobe", mrw_model_reg_write(0x048, 0x0102, 0x3), 1);
    expect_int("EYE_CFG write", mrw_model_reg_write(0x048, 0x00012345, 0xF), 0);
    mrw_model_reg_read(0x048, &rdata);
    expect_int("EYE_CFG data", rdata, 0x2345);

    /* shadow ch 1, set point 3, slot 17 (lane 0 gate) */
    expect_int("shadow access", mrw_model_reg_access(0x4000 + 0x1000 + 0x600 + 0x44), 7);
    mrw_model_reg_read(0x4000 + 0x1000 + 0x600 + 0x44, &rdata);
    expect_int("shadow gate reset", rdata, 0x0400);

    /* slot 25 is undefined, slot 53 is CA_DLY's offset in lane 1, slot 64 is lane 2 */
    expect_int("active slot 25", mrw_model_reg_access(0x1000 + 4 * 25), -1);
    expect_int("active slot 53", mrw_model_reg_access(0x1000 + 4 * 53), -1);
    expect_int("active slot 64", mrw_model_reg_access(0x1000 + 4 * 64), -1);
    expect_int("active ch 2", mrw_model_reg_access(0x1400), -1);
    mrw_model_reg_read(0x1000 + 0x200 + 4 * 48, &rdata);
    expect_int("active ch1 lane1 WL_DQS", rdata, 0x0100);
    expect_int("active write", mrw_model_reg_write(0x1000, 0, 0xF), 1);

    /* default table kind 11 is a hole; LOCK refuses writes and stays set */
    expect_int("default kind 11", mrw_model_reg_access(0x300 + 4 * 11), -1);
    expect_int("default write", mrw_model_reg_write(0x300 + 0x40 + 4 * 5, 0x10500, 0xF), 0);
    mrw_model_reg_read(0x300 + 0x40 + 4 * 5, &rdata);
    expect_int("default data", rdata, 0x0500);
    mrw_model_reg_write(0x008, 0x7, 0xF);
    mrw_model_reg_write(0x008, 0x0, 0xF);
    mrw_model_reg_read(0x008, &rdata);
    expect_int("CTRL lock sticks", rdata, 0x1);
    expect_int("default write locked", mrw_model_reg_write(0x300, 0x0, 0xF), 1);

    expect_int("COMMAND write", mrw_model_reg_write(0x018, 1, 0xF), 0);
    mrw_model_reg_read(0x018, &rdata);
    expect_int("COMMAND reads 0", rdata, 0);
    expect_int("SBE_COUNT write", mrw_model_reg_write(0x028, -1, 0xF), 0);
    expect_int("SBE_COUNT access", mrw_model_reg_access(0x028), 4);
}

/* ------------------------------------------------------------------ */
/* EYE SEARCH                                                         */
/* ------------------------------------------------------------------ */

typedef int (*pass_fn)(int unit, int position, int command);

typedef struct {
    int mask;
    int uniform;
    int pos0; /* linear position of the lowest masked unit */
} probe_record_t;

static probe_record_t probes[1024];
static int probe_count;

static int linear(int word, int taps) { return (word >> 8) * taps + (word & 0xFF); }

static int run_search(int taps, int passes, pass_fn fn, int *center)
{
    int pos[32];
    int mask;
    int uniform;

    probe_count = 0;
    while (mrw_model_eye_next(pos, &mask, &uniform) && probe_count < 1024) {
        int command;
        int lowest = 0;
        while (!((mask >> lowest) & 1))
            lowest++;
        probes[probe_count].mask = mask;
        probes[probe_count].uniform = uniform;
        probes[probe_count].pos0 = linear(pos[lowest], taps);
        probe_count++;
        for (command = 0; command < passes; command++) {
            int pass = 0;
            int u;
            for (u = 0; u < 32; u++)
                if (((mask >> u) & 1) && fn(u, linear(pos[u], taps), command))
                    pass |= (int)(1u << u);
            mrw_model_eye_command(pass);
        }
    }
    return mrw_model_eye_result(center);
}

/* Case A: unit 0 passes 20 to 45, unit 1 never */
static int pass_case_a(int unit, int position, int command)
{
    (void)command;
    return unit == 0 && position >= 20 && position <= 45;
}

/* Case B: window 125 to 170 with one of three commands flipped */
static int pass_case_b(int unit, int position, int command)
{
    int inside = unit == 0 && position >= 125 && position <= 170;
    return command == 1 ? !inside : inside;
}

/* Case C: 3 to 10, 20, and 26 to 33 */
static int pass_case_c(int unit, int position, int command)
{
    (void)command;
    return unit == 0 && ((position >= 3 && position <= 10) || position == 20 ||
                         (position >= 26 && position <= 33));
}

/* Case D: 0 to 12 for unit 0, 30 to 60 for unit 1 */
static int pass_case_d(int unit, int position, int command)
{
    (void)command;
    if (unit == 0)
        return position >= 0 && position <= 12;
    return unit == 1 && position >= 30 && position <= 60;
}

static int pass_none(int unit, int position, int command)
{
    (void)unit;
    (void)position;
    (void)command;
    return 0;
}

static void test_eye(void)
{
    int center[32];
    int found;
    int i;

    mrw_model_build(2, 2, 64, 4);

    /*
     * Case A, T 64, R0 0, S 8, N 8, F 4, P 1.
     * Coarse 0..56 passes at 24, 32, 40 (k 3 to 5), unit 1 has no run. m = 32.
     * Left scan 13..27 (S + 2F - 1 = 15 probes), a_L = min(27, 32) = 27, 20..27 pass:
     * left 28 - 8 = 20. Right scan 37..51, a_R = max(37, 33) = 37, 37..45 pass:
     * right 37 + 9 - 1 = 45. Centre floor(65 / 2) = 32, word 0x0020. 8 + 15 + 15 probes.
     */
    mrw_model_eye_begin(2, 0x3, 0x0000, 8, 8, 4, 1);
    found = run_search(64, 1, pass_case_a, center);
    expect_int("A found", found, 0x1);
    expect_int("A centre", center[0], 0x0020);
    expect_int("A probes", probe_count, 38);
    for (i = 0; i < 8; i++) {
        expect_int("A coarse mask", probes[i].mask, 0x3);
        expect_int("A coarse uniform", probes[i].uniform, 1);
        expect_int("A coarse position", probes[i].pos0, 8 * i);
    }
    for (i = 0; i < 15; i++) {
        expect_int("A left mask", probes[8 + i].mask, 0x1);
        expect_int("A left uniform", probes[8 + i].uniform, 0);
        expect_int("A left position", probes[8 + i].pos0, 13 + i);
        expect_int("A right position", probes[23 + i].pos0, 37 + i);
    }

    /*
     * Case B, T 64, R0 word 0x0130 = 112, S 16, N 6, F 20, P 3, command 1 of 3 inverted.
     * Coarse 112..192 passes at 128, 144, 160, a run of 3 against ceil(20 / 16) = 2, m 144.
     * Left scan 93..147, a_L = 144, 125..144 pass (20): left 145 - 20 = 125.
     * Right scan 141..195, a_R = 145, 145..170 pass (26): right 145 + 26 - 1 = 170.
     * Centre floor(295 / 2) = 147 = 2 UI + 19 taps, word 0x0213. 6 + 55 + 55 probes.
     */
    mrw_model_eye_begin(16, 0x1, 0x0130, 16, 6, 20, 3);
    found = run_search(64, 3, pass_case_b, center);
    expect_int("B found", found, 0x1);
    expect_int("B centre", center[0], 0x0213);
    expect_int("B probes", probe_count, 116);
    expect_int("B first left", probes[6].pos0, 93);
    expect_int("B first right", probes[61].pos0, 141);

    /*
     * Case C, T 64, R0 0, S 4, N 10, F 8, P 1, so a run needs 2 points.
     * Coarse passes k 1, 2 (4, 8), 5 (20), 7, 8 (28, 32). Runs of 2 tie, the lower wins,
     * m = 6. The left scan -7..11 is probed at 0..11 and counts 0..6 (a_L = 6), 3..6 pass:
     * left 7 - 4 = 3. The right scan 1..19 counts 7..19 (a_R = 7), 7..10 pass and 20 lies
     * outside it: right 7 + 4 - 1 = 10. Centre 6. 10 + 12 + 19 probes.
     */
    mrw_model_eye_begin(1, 0x1, 0x0000, 4, 10, 8, 1);
    found = run_search(64, 1, pass_case_c, center);
    expect_int("C found", found, 0x1);
    expect_int("C centre", center[0], 0x0006);
    expect_int("C probes", probe_count, 10 + 12 + 19);

    /*
     * Case D, T 64, R0 0, S 8, N 8, F 2, P 1.
     * Unit 0: coarse passes k 0, 1, so k1 = 0, m = 4 and the left scan is -9..1. Its
     * positions below 0 are left out of the mask. a_L = 1, 0 and 1 pass: left 0. Right scan
     * 7..17, a_R = 7, 7..12 pass: right 12, centre 6.
     * Unit 1: coarse passes 32..56 (k 4 to 7), m = 44. Left scan 23..33, 30..33 pass: left
     * 34 - 4 = 30. Right scan 55..65, 55..60 pass: right 60, centre 45.
     * Every left probe holds unit 1, so all 11 are issued, the first 9 with mask 0x2.
     */
    mrw_model_eye_begin(2, 0x3, 0x0000, 8, 8, 2, 1);
    found = run_search(64, 1, pass_case_d, center);
    expect_int("D found", found, 0x3);
    expect_int("D centre 0", center[0], 6);
    expect_int("D centre 1", center[1], 45);
    expect_int("D probes", probe_count, 8 + 11 + 11);
    expect_int("D left probe 0 mask", probes[8].mask, 0x2);
    expect_int("D left probe 8 mask", probes[16].mask, 0x2);
    expect_int("D left probe 9 mask", probes[17].mask, 0x3);

    /* Case D with unit 0 alone: the 9 probes below 0 are not issued, 8 + 2 + 11 */
    mrw_model_eye_begin(2, 0x1, 0x0000, 8, 8, 2, 1);
    found = run_search(64, 1, pass_case_d, center);
    expect_int("D0 found", found, 0x1);
    expect_int("D0 centre", center[0], 6);
    expect_int("D0 probes", probe_count, 8 + 2 + 11);
    expect_int("D0 first left", probes[8].pos0, 0);

    /* Case E: no passes, only the 3 coarse probes, nothing found */
    mrw_model_eye_begin(4, 0xF, 0x0000, 8, 3, 4, 1);
    found = run_search(64, 1, pass_none, center);
    expect_int("E found", found, 0);
    expect_int("E probes", probe_count, 3);

    /*
     * Case G, T 100: R0 word 0x0150 = 1 UI + 80 taps = 180, S 100, N 4, F 1.
     * Unit 0 passes 250 to 330: coarse 180, 280, 380, 480 passes only 280 (k 1), m = 280.
     * Left scan 180..280 counts up to 280, 250..280 pass: left 281 - 31 = 250. Right scan
     * 280..380 counts from 281, 281..330 pass: right 281 + 50 - 1 = 330.
     * Centre 290 = 2 UI + 90 taps, word 0x025A.
     */
    mrw_model_build(2, 2, 100, 4);
    {
        static int lo = 250;
        static int hi = 330;
        int pos[32];
        int mask;
        int uniform;
        int probes_seen = 0;
        mrw_model_eye_begin(1, 0x1, 0x0150, 100, 4, 1, 1);
        while (mrw_model_eye_next(pos, &mask, &uniform)) {
            int position = linear(pos[0], 100);
            probes_seen++;
            mrw_model_eye_command(position >= lo && position <= hi);
        }
        found = mrw_model_eye_result(center);
        expect_int("G found", found, 1);
        expect_int("G centre", center[0], 0x025A);
        expect_int("G probes", probes_seen, 4 + 101 + 101);
    }
}


/* ------------------------------------------------------------------ */
/* EYE SEARCH WITH RESCANS                                            */
/* ------------------------------------------------------------------ */

static int window_lo[32];
static int window_hi[32];

static int pass_windows(int unit, int position, int command)
{
    (void)command;
    return position >= window_lo[unit] && position <= window_hi[unit];
}

static void set_window(int unit, int lo, int hi)
{
    window_lo[unit] = lo;
    window_hi[unit] = hi;
}

static void test_rescan(void)
{
    int center[32];
    int left[32];
    int right[32];
    int found;
    int i;

    mrw_model_build(2, 2, 64, 4);
    for (i = 0; i < 32; i++)
        set_window(i, 1, 0);

    /*
     * Narrow eye 13..18, S 8, F 2, N 8. A run needs max(1, ceil(2 / 8)) = 1 point, and
     * coarse point 16 passes, so the first pass finds it with m = 16. Left scan 7..17
     * counts 7..16, 13..16 pass: left 17 - 4 = 13. Right scan 15..25 counts 17..25, 17 and
     * 18 pass: right 17 + 2 - 1 = 18, centre 15. 8 + 11 + 11 probes.
     */
    set_window(0, 13, 18);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 2, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("narrow 13 found", found, 1);
    expect_int("narrow 13 centre", center[0], 15);
    expect_int("narrow 13 pass", mrw_model_eye_pass_index(), 0);
    expect_int("narrow 13 probes", probe_count, 30);

    /*
     * Narrow eye 17..22 lies between coarse points 16 and 24, so nothing passes in the
     * first pass. The rescan has S' 4 and N' 15 (0..56), where only 20 passes, m = 20. Left
     * scan 15..21 (S' + 2F - 1 = 7 points) counts 15..20, 17..20 pass: left 17. Right scan
     * 19..25 counts 21..25, 21 and 22 pass: right 22, centre 19.
     * 8 + 15 + 7 + 7 probes.
     */
    set_window(0, 17, 22);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 2, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("narrow 17 found", found, 1);
    expect_int("narrow 17 centre", center[0], 19);
    expect_int("narrow 17 pass", mrw_model_eye_pass_index(), 1);
    expect_int("narrow 17 probes", probe_count, 37);
    expect_int("narrow 17 rescan first", probes[8].pos0, 0);
    expect_int("narrow 17 rescan last", probes[22].pos0, 56);
    expect_int("narrow 17 left first", probes[23].pos0, 15);
    expect_int("narrow 17 right first", probes[30].pos0, 19);
    mrw_model_eye_edges(left, right);
    expect_int("narrow 17 left", left[0], 17);
    expect_int("narrow 17 right", right[0], 22);

    /* Without rescans the same eye is not found: 8 coarse probes only */
    mrw_model_eye_begin(1, 0x1, 0x0000, 8, 8, 2, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("narrow 17 no rescan", found, 0);
    expect_int("narrow 17 no rescan probes", probe_count, 8);

    /*
     * Unit 0 at 20..45 is found in the first pass (left 20, right 45), unit 1 at 17..22
     * only in the rescan, whose coarse probes hold unit 1 alone and stay uniform.
     */
    set_window(0, 20, 45);
    set_window(1, 17, 22);
    mrw_model_eye_begin_rescan(2, 0x3, 0x0000, 8, 8, 2, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("two found", found, 0x3);
    expect_int("two centre 0", center[0], 32);
    expect_int("two centre 1", center[1], 19);
    mrw_model_eye_edges(left, right);
    expect_int("two left 0", left[0], 20);
    expect_int("two right 0", right[0], 45);
    /* pass 0: coarse 8, left 11 (k1 = 3, 15..25), right 11 (39..49); rescan 15 + 7 + 7 */
    expect_int("two rescan mask", probes[30].mask, 0x2);
    expect_int("two rescan uniform", probes[30].uniform, 1);
    expect_int("two probes", probe_count, 30 + 29);

    /*
     * S 4, F 9, eye 10..17 (8 taps). Pass 0 needs 3 points and sees 12, 16. Pass 1 (S 2,
     * N 15) needs 5 and sees 10..16 (4 points). Pass 2 (S 1, N 29) needs 9 and sees 8.
     * S is then 1, so the search ends with nothing found: 8 + 15 + 29 coarse probes.
     */
    set_window(0, 10, 17);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 4, 8, 9, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("short run found", found, 0);
    expect_int("short run pass", mrw_model_eye_pass_index(), 2);
    expect_int("short run probes", probe_count, 52);

    /*
     * Re-centre at T 64, S 64, F 2, units 0 and 1 around 0x0404 (260) and 0x0010 (16).
     * m is the anchor, so the left scan counts up to it and the right scan from one above.
     * Unit 0 passes 230..290: left scan 195..261, 230..260 pass: left 261 - 31 = 230. Right
     * scan 259..325, 261..290 pass: right 261 + 30 - 1 = 290, centre 260. Unit 1 passes
     * 0..40: left scan -49..17, probed from 0, 0..16 pass: left 17 - 17 = 0. Right scan
     * 15..81, 17..40 pass: right 40, centre 20. 67 + 67 probes; the first 49 hold unit 0
     * alone.
     */
    {
        int anchor[32] = {0};
        anchor[0] = 0x0404;
        anchor[1] = 0x0010;
        set_window(0, 230, 290);
        set_window(1, 0, 40);
        mrw_model_eye_begin_recentre(2, 0x3, anchor, 64, 2, 1);
        found = run_search(64, 1, pass_windows, center);
        expect_int("recentre found", found, 0x3);
        expect_int("recentre centre 0", center[0], 0x0404);
        expect_int("recentre centre 1", center[1], 20);
        expect_int("recentre probes", probe_count, 134);
        expect_int("recentre first mask", probes[0].mask, 0x1);
        expect_int("recentre first uniform", probes[0].uniform, 0);
        expect_int("recentre mask before 0", probes[48].mask, 0x1);
        expect_int("recentre mask at 0", probes[49].mask, 0x3);
        mrw_model_eye_edges(left, right);
        expect_int("recentre left 1", left[1], 0);
        expect_int("recentre right 0", right[0], 0x0422);
    }

    /* N' is capped at 255: N 200 gives 399 */
    set_window(0, 1, 0);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 2, 200, 1, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("cap probes", probe_count, 200 + 255);

    /*
     * T 100, eye 180..230 straddles the UI boundary at 200. S 8, N 32, F 4: coarse passes
     * 184..224, m = 204. Left scan 173..187, 180..187 pass: left 188 - 8 = 180. Right scan
     * 221..235, 221..230 pass: right 221 + 10 - 1 = 230.
     * Centre 205 = 2 UI + 5 taps, edges 1 UI + 80 and 2 UI + 30.
     */
    mrw_model_build(2, 2, 100, 4);
    set_window(0, 180, 230);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 32, 4, 1, 1);
    found = run_search(100, 1, pass_windows, center);
    expect_int("straddle found", found, 1);
    expect_int("straddle centre", center[0], 0x0205);
    mrw_model_eye_edges(left, right);
    expect_int("straddle left", left[0], 0x0150);
    expect_int("straddle right", right[0], 0x021E);
    mrw_model_build(2, 2, 64, 4);
}

/* ------------------------------------------------------------------ */
/* COUNTED EDGES AND WRITE LEVELING                                   */
/* ------------------------------------------------------------------ */

/*
 * Unit 0 passes 20..45 with three votes that go the other way on a majority: 17 (outer
 * end of the left scan) passes on commands 0 and 2, 27 (inner end of the left scan)
 * passes only on command 1, 47 (outer end of the right scan) passes on commands 0 and 1.
 */
static int pass_noisy_ends(int unit, int position, int command)
{
    if (unit != 0)
        return 0;
    if (position == 17)
        return command != 1;
    if (position == 27)
        return command == 1;
    if (position == 47)
        return command != 2;
    return position >= 20 && position <= 45;
}

/* WL feedback of period 128 taps, high from 120 to 183 and so on, and from 0 to 55 */
static int pass_periodic(int unit, int position, int command)
{
    int phase = position % 128;
    (void)command;
    return unit == 0 && (phase < 56 || phase >= 120);
}

static void test_counted(void)
{
    int center[32];
    int left[32];
    int right[32];
    int found;
    int i;

    mrw_model_build(2, 2, 64, 4);
    for (i = 0; i < 32; i++)
        set_window(i, 1, 0);

    /*
     * Eye 10..12, narrower than S 8 and than F 4. Coarse 0..56 misses it. The rescan
     * (S' 4, N' 15) passes at 12 only, and a run needs ceil(4 / 4) = 1 point, so m = 12.
     * Left scan 5..15 counts 5..12, 10..12 pass: left 13 - 3 = 10. Right scan 9..19
     * counts 13..19, none pass: right 13 + 0 - 1 = 12. Width 3, centre 11.
     * 8 + 15 + 11 + 11 probes.
     */
    set_window(0, 10, 12);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("below step found", found, 1);
    expect_int("below step pass", mrw_model_eye_pass_index(), 1);
    expect_int("below step centre", center[0], 11);
    expect_int("below step probes", probe_count, 45);
    expect_int("below step left first", probes[23].pos0, 5);
    mrw_model_eye_edges(left, right);
    expect_int("below step left", left[0], 10);
    expect_int("below step right", right[0], 12);

    /*
     * Eye 61..66 across the UI boundary at 64, S 8, F 4, N 16: coarse passes at 64 only,
     * m = 64. Left scan 53..67 counts up to 64, 61..64 pass: left 65 - 4 = 61 (0x003D).
     * Right scan 61..75 counts from 65, 65 and 66 pass: right 66 (1 UI + 2, 0x0102).
     * Centre floor(127 / 2) = 63 (0x003F). 16 + 15 + 15 probes.
     */
    set_window(0, 61, 66);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 16, 4, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("boundary found", found, 1);
    expect_int("boundary centre", center[0], 0x003F);
    expect_int("boundary probes", probe_count, 46);
    mrw_model_eye_edges(left, right);
    expect_int("boundary left", left[0], 0x003D);
    expect_int("boundary right", right[0], 0x0102);

    /*
     * Eye 0..5 with R0 0, S 8, F 4, N 8: coarse passes at 0 only, so k1 = k2 = 0 and m = 0.
     * Left scan -11..3 is probed at 0..3 and counts only 0, which passes: left 1 - 1 = 0.
     * Right scan -3..11 is probed at 0..11 and counts 1..11, 1..5 pass: right 1 + 5 - 1 = 5.
     * Centre 2. 8 + 4 + 12 probes, position 0 in both scans.
     */
    set_window(0, 0, 5);
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("clipped found", found, 1);
    expect_int("clipped centre", center[0], 2);
    expect_int("clipped probes", probe_count, 24);
    expect_int("clipped left first", probes[8].pos0, 0);
    expect_int("clipped right first", probes[12].pos0, 0);
    mrw_model_eye_edges(left, right);
    expect_int("clipped left", left[0], 0);
    expect_int("clipped right", right[0], 5);

    /*
     * Noisy votes, P 3, S 8, F 4, N 8, eye 20..45 (pass_noisy_ends). Coarse passes 24, 32,
     * 40, m = 32. Left scan 13..27: 17 passes by chance and 27 fails by chance, so n_L is
     * 8 (17, 20..26) and the left edge stays 28 - 8 = 20. Right scan 37..51: 37..45 and
     * 47 pass, n_R = 10, right 37 + 10 - 1 = 46. Centre floor(66 / 2) = 33.
     */
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 4, 3, 1);
    found = run_search(64, 3, pass_noisy_ends, center);
    expect_int("noisy found", found, 1);
    expect_int("noisy centre", center[0], 33);
    expect_int("noisy probes", probe_count, 38);
    mrw_model_eye_edges(left, right);
    expect_int("noisy left", left[0], 20);
    expect_int("noisy right", right[0], 46);

    /*
     * Four units, S 8, F 2, N 8 with rescans. Unit 0 passes 20..45, unit 1 30..50, unit 2
     * nowhere, unit 3 10..30.
     * Unit 0: c 24..40, m 32, left scan 15..25 (20..25 pass, left 20), right scan 39..49
     * (39..45, right 45), centre 32.
     * Unit 1: c 32..48, m 40, left scan 23..33 (30..33, left 30), right scan 47..57
     * (47..50, right 50), centre 40.
     * Unit 3: c 16..24, m 20, left scan 7..17 (10..17, left 10), right scan 23..33
     * (23..30, right 30), centre 20.
     * Unit 2 alone goes on to rescans at S 4, 2 and 1 (N 15, 29, 57), all coarse probes
     * of unit 2 alone, and is not found. 8 + 11 + 11 + 15 + 29 + 57 probes.
     */
    set_window(0, 20, 45);
    set_window(1, 30, 50);
    set_window(3, 10, 30);
    mrw_model_eye_begin_rescan(4, 0xF, 0x0000, 8, 8, 2, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("no eye found", found, 0xB);
    expect_int("no eye centre 0", center[0], 32);
    expect_int("no eye centre 1", center[1], 40);
    expect_int("no eye centre 3", center[3], 20);
    expect_int("no eye pass", mrw_model_eye_pass_index(), 3);
    expect_int("no eye probes", probe_count, 131);
    expect_int("no eye left mask", probes[8].mask, 0xB);
    expect_int("no eye left unit 0", probes[8].pos0, 15);
    expect_int("no eye rescan mask", probes[30].mask, 0x4);
    expect_int("no eye rescan uniform", probes[30].uniform, 1);
    mrw_model_eye_edges(left, right);
    expect_int("no eye left 1", left[1], 30);
    expect_int("no eye right 1", right[1], 50);
    expect_int("no eye left 2", left[2], 0);
    expect_int("no eye right 3", right[3], 30);
    for (i = 0; i < 4; i++)
        set_window(i, 1, 0);

    /*
     * WL, S 16, F 4, N 16 (0..240), feedback high at 0..55 and 120..183 (pass_periodic).
     * Coarse passes k 0..3 and k 8..11, two runs of 4 points. The WL rule takes the lowest
     * run at k 1 or above: k1 = 8 (128), k2 = 11 (176), m = 152. Left scan 109..131
     * counts all of it, 120..131 pass and 109..119 fail: left 132 - 12 = 120 (1 UI + 56,
     * 0x0138). Right scan 173..195 counts all of it, 173..183 pass: right 183 (0x0237).
     * Centre 151 (0x0217). 16 + 23 + 23 probes.
     */
    mrw_model_eye_begin_wl(1, 0x1, 0x0000, 16, 16, 4, 1, 1, 1);
    found = run_search(64, 1, pass_periodic, center);
    expect_int("wl found", found, 1);
    expect_int("wl probes", probe_count, 62);
    expect_int("wl left first", probes[16].pos0, 109);
    mrw_model_eye_edges(left, right);
    expect_int("wl left", left[0], 0x0138);
    expect_int("wl right", right[0], 0x0237);
    expect_int("wl centre", center[0], 0x0217);

    /*
     * The same feedback in any other step: the runs tie and the lower one, k1 = 0, k2 = 3
     * (0..48), wins, m = 24. Left scan -19..3 is probed at 0..3, all pass: left 0. Right
     * scan 45..67, 45..55 pass: right 55, centre 27. 16 + 4 + 23 probes.
     */
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 16, 16, 4, 1, 1);
    found = run_search(64, 1, pass_periodic, center);
    expect_int("largest run found", found, 1);
    expect_int("largest run centre", center[0], 27);
    expect_int("largest run probes", probe_count, 43);
    mrw_model_eye_edges(left, right);
    expect_int("largest run left", left[0], 0);

    /*
     * WL with N 8 (0..112): the only run starts at k = 0, so the lane is not found, nor in
     * the rescans at S 8, 4, 2 and 1 (N 15, 29, 57, 113), which end at 112 as well.
     */
    mrw_model_eye_begin_wl(1, 0x1, 0x0000, 16, 8, 4, 1, 1, 1);
    found = run_search(64, 1, pass_periodic, center);
    expect_int("wl at R0 found", found, 0);
    expect_int("wl at R0 probes", probe_count, 8 + 15 + 29 + 57 + 113);
}

/* ------------------------------------------------------------------ */
/* FINE SCANS PAST THE FAILING COARSE POINT                           */
/* ------------------------------------------------------------------ */

/* Left edge at 16 with a 2-tap band: 15 and 17 pass, 14 and 16 fail, 18..45 pass */
static int pass_band_below(int unit, int position, int command)
{
    (void)command;
    if (unit != 0)
        return 0;
    return position == 15 || position == 17 || (position >= 18 && position <= 45);
}

/* Eye 17..22 with both bands noisy: 15, 18..21 and 23 pass */
static int pass_narrow_bands(int unit, int position, int command)
{
    (void)command;
    if (unit != 0)
        return 0;
    return position == 15 || (position >= 18 && position <= 21) || position == 23;
}

/* Windows of pass_windows, except that the first probe of a unit at once_pos[u] fails */
static int once_pos[32];
static int once_armed[32];

static int pass_once(int unit, int position, int command)
{
    if (once_armed[unit] && position == once_pos[unit]) {
        if (command == 0)
            once_armed[unit] = 0;
        return 0;
    }
    return pass_windows(unit, position, command);
}

static void test_band(void)
{
    int center[32];
    int left[32];
    int right[32];
    int found;
    int i;

    mrw_model_build(2, 2, 64, 4);
    for (i = 0; i < 32; i++) {
        set_window(i, 1, 0);
        once_armed[i] = 0;
    }

    /*
     * S 8, F 4, N 8, P 1 (pass_band_below). Coarse 16 lies in the band and fails, 24, 32
     * and 40 pass: c_k1 = 24, c_k2 = 40, m = 32. Left scan 13..27 counts up to
     * a_L = min(27, 32) = 27 and sees 15, 17 and 18..27 pass (12): left 28 - 12 = 16, the
     * middle of the band, where a scan from c_k1 - S + 1 = 17 would give 17. Right scan
     * 37..51 counts from 37, 37..45 pass: right 45. Centre floor(61 / 2) = 30.
     * 8 + 15 + 15 probes.
     */
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_band_below, center);
    expect_int("band found", found, 1);
    expect_int("band probes", probe_count, 38);
    expect_int("band left first", probes[8].pos0, 13);
    expect_int("band left last", probes[22].pos0, 27);
    mrw_model_eye_edges(left, right);
    expect_int("band left", left[0], 16);
    expect_int("band right", right[0], 45);
    expect_int("band centre", center[0], 30);

    /*
     * Rescan with S' 4 below 2F = 8: S 8, F 4, N 8, P 1 (pass_narrow_bands). Coarse 0..56
     * misses 15..23 except at 16 and 24, which fail. The rescan (S' 4, N' 15, one point per
     * run) passes at 20 only, m = 20. Left scan 13..23 (S' + 2F - 1 = 11 probes) counts
     * 13..20, 15 and 18..20 pass: left 21 - 4 = 17. Right scan 17..27 overlaps it and
     * counts 21..27, 21 and 23 pass: right 21 + 2 - 1 = 22. Centre 19.
     * 8 + 15 + 11 + 11 probes.
     */
    mrw_model_eye_begin_rescan(1, 0x1, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_narrow_bands, center);
    expect_int("overlap found", found, 1);
    expect_int("overlap pass", mrw_model_eye_pass_index(), 1);
    expect_int("overlap probes", probe_count, 45);
    expect_int("overlap left first", probes[23].pos0, 13);
    expect_int("overlap right first", probes[34].pos0, 17);
    expect_int("overlap right last", probes[44].pos0, 27);
    mrw_model_eye_edges(left, right);
    expect_int("overlap left", left[0], 17);
    expect_int("overlap right", right[0], 22);
    expect_int("overlap centre", center[0], 19);

    /*
     * Left scan clipped at 0: S 8, F 4, N 8, P 1. Unit 0 passes 3..40: coarse 8..40,
     * m = 24. Its left scan -3..11 is probed at 0..11, and 3..11 pass (9) while -3..-1
     * count as fails: left 12 - 9 = 3. Right scan 37..51, 37..40 pass: right 40, centre 21.
     * Unit 1 passes 30..50: coarse 32..48, m = 40, left scan 21..35 (30..35, left 30),
     * right scan 45..59 (45..50, right 50), centre 40. The first 3 left probes hold unit 1
     * alone. 8 + 15 + 15 probes.
     */
    set_window(0, 3, 40);
    set_window(1, 30, 50);
    mrw_model_eye_begin_rescan(2, 0x3, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_windows, center);
    expect_int("clip 0 found", found, 0x3);
    expect_int("clip 0 probes", probe_count, 38);
    expect_int("clip 0 left mask 2", probes[10].mask, 0x2);
    expect_int("clip 0 left mask 3", probes[11].mask, 0x3);
    expect_int("clip 0 unit 1 first", probes[8].pos0, 21);
    mrw_model_eye_edges(left, right);
    expect_int("clip 0 left 0", left[0], 3);
    expect_int("clip 0 right 0", right[0], 40);
    expect_int("clip 0 left 1", left[1], 30);
    expect_int("clip 0 right 1", right[1], 50);
    expect_int("clip 0 centre 0", center[0], 21);
    expect_int("clip 0 centre 1", center[1], 40);

    /*
     * The same search with unit 0 passing 0..40, where its coarse probe at 0 fails by
     * chance: c_k1 = 8, and the left scan probed at 0..11 passes throughout, so
     * left 12 - 12 = 0. Outside the WL step that is an edge like any other: right 40,
     * centre 20.
     */
    set_window(0, 0, 40);
    once_pos[0] = 0;
    once_armed[0] = 1;
    mrw_model_eye_begin_rescan(2, 0x3, 0x0000, 8, 8, 4, 1, 1);
    found = run_search(64, 1, pass_once, center);
    expect_int("clip 0 chance found", found, 0x3);
    expect_int("clip 0 chance probes", probe_count, 38);
    mrw_model_eye_edges(left, right);
    expect_int("clip 0 chance left", left[0], 0);
    expect_int("clip 0 chance centre", center[0], 20);

    /*
     * WL, S 16, F 4, N 8 (0..112), P 1. Lane 0 is high 0..55 and its coarse probe at R0
     * fails by chance, so its first run after a failing point is k 1..3 (16..48), m = 32.
     * Its left scan -3..19 is probed at 0..19 and passes throughout: no transition, so the
     * lane has no result. It was found in this pass, so it takes the right scan (45..67)
     * and no rescan. Lane 1 is high from 75 on: coarse 80..112, c_k1 = 80, m = 96, left
     * scan 61..83 (75..83 pass, left 75 = 0x010B), right scan 109..131.
     * Left probes 23 (lane 0 joins at the fourth), right probes 23: 8 + 23 + 23.
     */
    set_window(0, 0, 55);
    set_window(1, 75, 10000);
    once_pos[0] = 0;
    once_armed[0] = 1;
    mrw_model_eye_begin_wl(2, 0x3, 0x0000, 16, 8, 4, 1, 1, 1);
    found = run_search(64, 1, pass_once, center);
    expect_int("wl chance found", found, 0x2);
    expect_int("wl chance pass", mrw_model_eye_pass_index(), 0);
    expect_int("wl chance probes", probe_count, 54);
    expect_int("wl chance left mask 2", probes[10].mask, 0x2);
    expect_int("wl chance left mask 3", probes[11].mask, 0x3);
    expect_int("wl chance right mask", probes[31].mask, 0x3);
    mrw_model_eye_edges(left, right);
    expect_int("wl chance left 1", left[1], 0x010B);
    expect_int("wl chance left 0", left[0], 0);
    for (i = 0; i < 32; i++) {
        set_window(i, 1, 0);
        once_armed[i] = 0;
    }
}

/* ------------------------------------------------------------------ */
/* VREF GRID                                                          */
/* ------------------------------------------------------------------ */

/* Offer one point with group widths w0 and w1 (every unit of a group alike) */
static void grid_point(int w0, int w1)
{
    int left[32] = {0};
    int right[32] = {0};
    int found = 0;
    int u;
    for (u = 0; u < 16; u++) {
        int width = u < 8 ? w0 : w1;
        if (width > 0) {
            found |= 1 << u;
            left[u] = 0x0100;
            right[u] = 0x0100 + width - 1;
        }
    }
    mrw_model_vref_point(found, left, right);
}

static void test_grid(void)
{
    int dflt[4] = {0x30, 0x31, 0, 0};
    int code[4];
    int groups;
    int uniform;
    int unit_en;
    int halve;
    int i;
    static const int fine_codes[6] = {34, 36, 38, 42, 44, 46};

    mrw_model_build(2, 2, 64, 4);

    /*
     * Two lanes, coarse 32, 40, 48. Lane 0 scores 10, 20, 20: the tie keeps 40. Lane 1
     * scores 0 everywhere, so the coarse grid is repeated with lane 1 alone and halved
     * searches; it scores 5, 7, 7 there and keeps 40. Fine grid q = 2 around 40 for both
     * lanes, halved: 34, 36, 38, 42, 44, 46, both lanes at one code. Lane 0 ties 20 at 44
     * and keeps 40; lane 1 scores 9 at 36 and takes it.
     */
    mrw_model_vref_begin(2, 1, 32, 8, 3, dflt);
    for (i = 0; i < 3; i++) {
        expect_int("grid coarse", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 1);
        expect_int("grid coarse code", code[0], 32 + 8 * i);
        expect_int("grid coarse code 1", code[1], 32 + 8 * i);
        expect_int("grid coarse groups", groups, 0x3);
        expect_int("grid coarse uniform", uniform, 1);
        expect_int("grid coarse units", unit_en, 0xFFFF);
        expect_int("grid coarse halve", halve, 0);
        grid_point(i == 0 ? 10 : 20, 0);
    }
    for (i = 0; i < 3; i++) {
        expect_int("grid repeat", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 1);
        expect_int("grid repeat code", code[1], 32 + 8 * i);
        expect_int("grid repeat groups", groups, 0x2);
        expect_int("grid repeat uniform", uniform, 1);
        expect_int("grid repeat units", unit_en, 0xFF00);
        expect_int("grid repeat halve", halve, 1);
        grid_point(0, i == 0 ? 5 : 7);
    }
    for (i = 0; i < 6; i++) {
        expect_int("grid fine", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 1);
        expect_int("grid fine code 0", code[0], fine_codes[i]);
        expect_int("grid fine code 1", code[1], fine_codes[i]);
        expect_int("grid fine groups", groups, 0x3);
        expect_int("grid fine uniform", uniform, 1);
        expect_int("grid fine halve", halve, 1);
        grid_point(fine_codes[i] == 44 ? 20 : 3, fine_codes[i] == 36 ? 9 : 2);
    }
    expect_int("grid done", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 0);
    expect_int("grid found", mrw_model_vref_result(code), 0x3);
    expect_int("grid choice 0", code[0], 40);
    expect_int("grid choice 1", code[1], 36);

    /*
     * One group, coarse 124 and 128 clamped to 127. The best is 127, q = max(1, 4 / 4) = 1,
     * so the fine codes are 124, 125, 126, 127, 127, 127.
     */
    {
        static const int high_codes[6] = {124, 125, 126, 127, 127, 127};
        mrw_model_vref_begin(2, 0, 124, 4, 2, dflt);
        mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve);
        expect_int("clamp coarse 0", code[0], 124);
        grid_point(4, 4);
        mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve);
        expect_int("clamp coarse 1", code[0], 127);
        expect_int("clamp units", unit_en, 0xFFFF);
        grid_point(6, 6);
        for (i = 0; i < 6; i++) {
            mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve);
            expect_int("clamp fine high", code[0], high_codes[i]);
            expect_int("clamp fine halve", halve, 0);
            grid_point(1, 1);
        }
        expect_int("clamp choice", mrw_model_vref_result(code), 1);
        expect_int("clamp code", code[0], 127);
    }

    /* Code 1, step 8: fine q = 2 gives -5, -3, -1 clamped to 0, then 3, 5, 7 */
    {
        static const int low_codes[6] = {0, 0, 0, 3, 5, 7};
        mrw_model_vref_begin(1, 0, 1, 8, 1, dflt);
        mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve);
        expect_int("clamp low units", unit_en, 0xFF);
        grid_point(3, 0);
        for (i = 0; i < 6; i++) {
            mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve);
            expect_int("clamp fine low", code[0], low_codes[i]);
            grid_point(0, 0);
        }
        expect_int("clamp low choice", mrw_model_vref_result(code), 1);
        expect_int("clamp low code", code[0], 1);
    }

    /* No open point anywhere: the repeat runs, no fine grid, defaults kept */
    mrw_model_vref_begin(2, 1, 10, 10, 2, dflt);
    for (i = 0; i < 4; i++) {
        expect_int("closed point", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 1);
        grid_point(0, 0);
    }
    expect_int("closed done", mrw_model_vref_next(code, &groups, &uniform, &unit_en, &halve), 0);
    expect_int("closed found", mrw_model_vref_result(code), 0);
    expect_int("closed code 0", code[0], 0x30);
    expect_int("closed code 1", code[1], 0x31);
}

/* ------------------------------------------------------------------ */
/* FIFO DATA                                                          */
/* ------------------------------------------------------------------ */

static int transfers_byte(int pattern, int dq, int first)
{
    int value = 0;
    int i;
    for (i = 0; i < 8; i++)
        value |= mrw_model_fifo_bit(pattern, dq, first + i) << i;
    return value;
}

static void test_fifo(void)
{
    int beat[8];

    /*
     * PRBS7 of DQ 0, seed 0x7F: the taps s[6] ^ s[5] stay 0 while the ones shift out, so
     * transfers 0..5 are 0 and transfer 6 is 1 (state 1000000 -> 0000001). That one sits
     * in s[5] after transfer 11, so transfers 12 and 13 are 1 and the rest 0.
     * Transfers 0..7 = 0x40, 8..15 = 0x30.
     */
    expect_int("prbs7 dq0 0..7", transfers_byte(0, 0, 0), 0x40);
    expect_int("prbs7 dq0 8..15", transfers_byte(0, 0, 8), 0x30);

    /* DQ 5, seed 0x7F ^ 0x14 = 1101011: transfers 0 1 1 1 1 0 1 1, byte 0xDE */
    expect_int("prbs7 dq5 0..7", transfers_byte(0, 5, 0), 0xDE);

    /* PRBS15 of DQ 0, seed 0x7FFF: 14 zeros, a one at transfer 14, then 0 */
    expect_int("prbs15 dq0 0..7", transfers_byte(1, 0, 0), 0x00);
    expect_int("prbs15 dq0 8..15", transfers_byte(1, 0, 8), 0x40);

    /* Aggressor: lane 0 carries DQ 0's PRBS7, pass 0 inverts bit 0, pass 1 bit 1 */
    expect_int("aggressor dq0 pass 0", transfers_byte(2, 0, 0), 0xBF);
    expect_int("aggressor dq1 pass 0", transfers_byte(2, 1, 0), 0x40);
    expect_int("aggressor dq1 pass 1", transfers_byte(2, 1, 16), transfers_byte(0, 0, 16) ^ 0xFF);
    expect_int("aggressor dq9 pass 1", transfers_byte(2, 9, 16), transfers_byte(0, 8, 16) ^ 0xFF);
    expect_int("aggressor dq10 pass 1", transfers_byte(2, 10, 16), transfers_byte(0, 8, 16));

    /* Beat layout: bit dq * 8 + t, DQ 5 in bits 47:40 */
    mrw_model_fifo_beat(0, 2, 0, 0, beat);
    expect_int("beat dq0", beat[0] & 0xFF, 0x40);
    expect_int("beat dq5", (beat[1] >> 8) & 0xFF, 0xDE);
    expect_int("beat above 16 DQ", beat[4], 0);
    mrw_model_fifo_beat(0, 2, 0, 1, beat);
    expect_int("beat 1 dq0", beat[0] & 0xFF, 0x30);

    expect_int("cbt even", mrw_model_cbt_opcode(0), 0x5A);
    expect_int("cbt odd", mrw_model_cbt_opcode(1), 0xA5);
    expect_int("cbt pass 2", mrw_model_cbt_opcode(2), 0x5A);
}


/* ------------------------------------------------------------------ */
/* TRAINING JOB                                                       */
/* ------------------------------------------------------------------ */

#define EV_END 0
#define EV_TRIM 1
#define EV_CMD 2
#define EV_RESULT 3
#define EV_STEP 4

/* A device that answers from windows, tracking the trims from the job's own events */
typedef struct {
    int lanes;
    int taps;
    int trim[128];     /* linear position or code per slot */
    int wr_vref;       /* code of the last write Vref MRW */
    int wr_vref_addr;
    int lo[9][32];     /* no-jitter window per step and unit at the best Vref */
    int hi[9][32];
    int vopt[4];       /* Vref with the widest eye, per group */
    int vref_2d;       /* 0 none, 4 RD_2D, 6 WR_2D */
    int mrr[8];        /* MRR bytes, in order */
    int mrr_next;
    int once_step;     /* the first probe of this step and unit at once_pos fails */
    int once_unit;
    int once_pos;
    int once_armed;
} device_t;

static device_t device;

static int offset_kind(int offset)
{
    if (offset < 8)
        return 0;
    if (offset < 16)
        return 8;
    return offset;
}

static void device_trim(int mode, int slot, int data)
{
    int lane;
    int value = (slot % 32 == 18 || slot % 32 == 22 || slot % 32 == 23) ? data & 0x7F
                                                                       : linear(data, device.taps);
    if (mode != 2) {
        device.trim[slot] = value;
        return;
    }
    for (lane = 0; lane < device.lanes; lane++) {
        int s;
        for (s = 0; s < 32; s++)
            if (offset_kind(s) == offset_kind(slot % 32))
                device.trim[32 * lane + s] = value;
    }
}

/* Window half-width shrinks by one tap per Vref code away from the group's best code */
static int device_pass(int step, int unit)
{
    int position;
    int lo = device.lo[step][unit];
    int hi = device.hi[step][unit];
    int shrink = 0;
    switch (step) {
    case 0:
        position = device.trim[21];
        break;
    case 1:
        position = device.trim[32 * unit + 16];
        break;
    case 2:
    case 8:
        position = device.trim[32 * unit + 17];
        step = 2;
        lo = device.lo[2][unit];
        hi = device.hi[2][unit];
        break;
    case 3:
    case 4:
        position = device.trim[32 * (unit / 8) + unit % 8];
        if (step == 4) {
            int code = device.trim[32 * (unit / 8) + 18];
            shrink = abs(code - device.vopt[unit / 8]);
        }
        break;
    default:
        position = device.trim[32 * (unit / 8) + 8 + unit % 8];
        if (step == 6)
            shrink = abs(device.wr_vref - device.vopt[0]);
        break;
    }
    if (device.once_armed && step == device.once_step && unit == device.once_unit &&
        position == device.once_pos) {
        device.once_armed = 0;
        return 0;
    }
    return position >= lo + shrink && position <= hi - shrink;
}

static int device_units(int step)
{
    if (step == 0)
        return 1;
    if (step == 1 || step == 2 || step == 8)
        return device.lanes;
    return 8 * device.lanes;
}

typedef struct {
    int type;
    int ev[8];
    int data[8];
} event_t;

static event_t events[20000];
static int event_count;

/* Run the job begun last to its end, answering every result from the device */
static void run_events(void)
{
    event_count = 0;
    for (;;) {
        event_t *e = &events[event_count < 19999 ? event_count : 19999];
        e->type = mrw_model_job_next(e->ev, e->data);
        event_count++;
        if (e->type == EV_TRIM)
            device_trim(e->ev[2], e->ev[3], e->ev[4]);
        if (e->type == EV_CMD && e->ev[2] == 0 && e->ev[3] == device.wr_vref_addr)
            device.wr_vref = e->ev[4] & 0x7F;
        if (e->type == EV_RESULT) {
            int value = 0;
            if (e->ev[2] == 1) {
                value = device.mrr[device.mrr_next++ & 7];
            } else {
                int u;
                for (u = 0; u < device_units(e->ev[1]); u++)
                    if (device_pass(e->ev[1], u))
                        value |= (int)(1u << u);
            }
            mrw_model_job_result(value);
        }
        if (e->type == EV_END || event_count > 200000)
            break;
    }
}

static void run_job(int fsp)
{
    mrw_model_job_begin_regs(fsp);
    run_events();
}

static void run_restore(int fsp, const int *words)
{
    mrw_model_restore_begin_regs(fsp, words);
    run_events();
}

static void device_reset(int lanes, int taps)
{
    memset(&device, 0, sizeof(device));
    device.lanes = lanes;
    device.taps = taps;
    device.wr_vref_addr = 0x0E;
}

/* Count events of one type, optionally of one command op or one trim slot */
static int count_events(int type, int kind, int addr)
{
    int count = 0;
    int i;
    for (i = 0; i < event_count; i++)
        if (events[i].type == type && (kind < 0 || events[i].ev[2] == kind) &&
            (addr < 0 || events[i].ev[3] == addr))
            count++;
    return count;
}

static void setup_job_regs(int train_cfg, int eye_cfg, int scan_cfg)
{
    mrw_model_reg_write(0x044, train_cfg, 0xF);
    mrw_model_reg_write(0x048, eye_cfg, 0xF);
    mrw_model_reg_write(0x140, scan_cfg, 0xF);
    mrw_model_reg_write(0x200 + 4 * 0, 0x0D01, 0xF); /* CBT_ENTER */
    mrw_model_reg_write(0x200 + 4 * 1, 0x0D00, 0xF); /* CBT_EXIT */
    mrw_model_reg_write(0x200 + 4 * 2, 0x0280, 0xF); /* WL_ENTER */
    mrw_model_reg_write(0x200 + 4 * 3, 0x0200, 0xF); /* WL_EXIT */
    mrw_model_reg_write(0x200 + 4 * 4, 0x0C80, 0xF); /* CA_VREF */
    mrw_model_reg_write(0x200 + 4 * 5, 0x0E80, 0xF); /* WR_VREF */
    mrw_model_reg_write(0x200 + 4 * 6, 0x2055, 0xF); /* RDQCAL_LO */
    mrw_model_reg_write(0x200 + 4 * 7, 0x21AA, 0xF); /* RDQCAL_HI */
    mrw_model_reg_write(0x200 + 4 * 8, 0x2001, 0xF); /* RDQCAL_INV */
    mrw_model_reg_write(0x200 + 4 * 9, 0x2500, 0xF); /* OSC_LSB */
    mrw_model_reg_write(0x200 + 4 * 10, 0x2600, 0xF); /* OSC_MSB */
}

static void expect_event(const char *what, int index, int type, int kind, int addr, int data)
{
    char name[96];
    const event_t *e = &events[index];
    snprintf(name, sizeof(name), "%s type", what);
    expect_int(name, e->type, type);
    snprintf(name, sizeof(name), "%s kind", what);
    expect_int(name, e->ev[2], kind);
    snprintf(name, sizeof(name), "%s addr", what);
    expect_int(name, e->ev[3], addr);
    snprintf(name, sizeof(name), "%s data", what);
    expect_int(name, e->ev[4], data);
}

static void test_job_ca(void)
{
    int i;

    /*
     * One channel, one lane, CA only, P 3, SETTLE 8, S 8, F 2, N 4. CA eye 10..20: coarse
     * 0, 8, 16, 24 passes at 16. Left scan 7..17 gives 10, right scan 15..25 gives 20,
     * centre 15. Events: 2 MRWs, 26 probes of (write, 3 commands, 3 results), the result
     * write, the exit MRW, the step end and the job end.
     */
    mrw_model_build(1, 1, 64, 2);
    device_reset(1, 64);
    device.lo[0][0] = 10;
    device.hi[0][0] = 20;
    setup_job_regs(0x00080301, 0x0208, 0x04);
    run_job(0);

    expect_int("ca events", event_count, 2 + 26 * 7 + 4);
    expect_event("ca enter", 0, EV_CMD, 0, 0x0D, 0x01);
    expect_event("ca vref", 1, EV_CMD, 0, 0x0C, 0x80 | 0x28);
    expect_int("ca vref last", events[1].ev[5], 1);
    for (i = 0; i < 4; i++)
        expect_event("ca coarse write", 2 + 7 * i, EV_TRIM, 0, 21, 8 * i);
    expect_event("ca pass 0", 3, EV_CMD, 6, 0, 0x5A);
    expect_event("ca pass 1", 4, EV_CMD, 6, 0, 0xA5);
    expect_event("ca pass 2", 5, EV_CMD, 6, 0, 0x5A);
    expect_int("ca settle", events[3].ev[6], 8);
    expect_int("ca pass 1 gap", events[4].ev[6], 0);
    expect_int("ca pass index", events[5].ev[7], 2);
    expect_int("ca result", events[6].type, EV_RESULT);
    expect_event("ca left first", 2 + 7 * 4, EV_TRIM, 0, 21, 7);
    expect_event("ca right first", 2 + 7 * 15, EV_TRIM, 0, 21, 15);
    expect_event("ca centre", 2 + 7 * 26, EV_TRIM, 0, 21, 15);
    expect_event("ca exit", 3 + 7 * 26, EV_CMD, 0, 0x0D, 0x00);
    expect_event("ca step", 4 + 7 * 26, EV_STEP, 0, 0, 0);
    expect_event("ca end", 5 + 7 * 26, EV_END, 0, 0, 0);
    expect_int("ca word", mrw_model_job_word(0, 21), 15);
    expect_int("ca sp valid", mrw_model_job_sp_valid(), 1);

    /* No CA eye: nothing in any pass (S 8, 4, 2, 1), the default 0x0100 is written back */
    device.lo[0][0] = 1;
    device.hi[0][0] = 0;
    run_job(0);
    expect_int("ca none writes", count_events(EV_TRIM, 0, 21), 4 + 7 + 13 + 25 + 1);
    expect_event("ca none result", event_count - 4, EV_TRIM, 0, 21, 0x0100);
    expect_event("ca none step", event_count - 2, EV_STEP, 0, 0, 1);
    expect_event("ca none end", event_count - 1, EV_END, 0, 0, 1);
    expect_int("ca none status", mrw_model_job_train_status(), 0x0001);
}

static void test_job_wl_gate(void)
{
    /*
     * Two lanes, WL and gate, P 1, S 16, F 4, N 8. WL lane 0 passes from 40 on: coarse
     * 48..112 (k1 = 3, m = 80), left scan 29..51 counts up to 51, 40..51 pass, left edge
     * 52 - 12 = 40. Lane 1 passes from 75 on: c_k1 = 80, left scan 61..83, 75..83 pass,
     * left 84 - 9 = 75 (0x010B). Left and right scans of 23 probes each.
     * Gate, R0 1 UI, S = T = 64, N 4: lane 0 passes 150..200, coarse 192 only, m = 192.
     * Left scan 125..195 counts up to 192, left 193 - 43 = 150. Right scan 189..259 counts
     * from 193, right 193 + 8 - 1 = 200. Centre 175, word 0x022F. Lane 1 has no gate eye
     * and gets its default 0x0400 back with the step error.
     */
    mrw_model_build(1, 2, 64, 2);
    device_reset(2, 64);
    device.lo[1][0] = 40;
    device.hi[1][0] = 10000;
    device.lo[1][1] = 75;
    device.hi[1][1] = 10000;
    device.lo[2][0] = 150;
    device.hi[2][0] = 200;
    device.lo[2][1] = 1;
    device.hi[2][1] = 0;
    setup_job_regs(0x00040106, 0x0410, 0x08);
    mrw_model_reg_write(0x04C, 0x00040100, 0xF);
    run_job(0);

    expect_event("wl enter", 0, EV_CMD, 0, 0x02, 0x80);
    expect_event("wl coarse", 1, EV_TRIM, 2, 16, 0);
    expect_int("wl lane 0", mrw_model_job_word(0, 16), 40);
    expect_int("wl lane 1", mrw_model_job_word(0, 48), 0x010B);
    expect_int("wl pulses", count_events(EV_CMD, 7, -1), 8 + 23 + 23);
    expect_int("gate lane 0", mrw_model_job_word(0, 17), 0x022F);
    expect_int("gate lane 1", mrw_model_job_word(0, 49), 0x0400);
    expect_int("gate mrws", count_events(EV_CMD, 0, 0x20), 2);
    expect_int("gate mrw hi", count_events(EV_CMD, 0, 0x21), 1);
    expect_int("gate probes", count_events(EV_CMD, 8, -1), 4 + 71 + 71);
    expect_int("gate status", mrw_model_job_step_err(), 0x04);
}

static void test_job_wl_first(void)
{
    /*
     * WL only, two lanes, P 1, S 16, F 4, N 8 (0..112). Lane 0 passes 0..55: its only
     * run starts at R0, so it is not found in any pass (rescans at S 8, 4, 2, 1 with N 15,
     * 29, 57, 113 over lane 0 alone), keeps its default 0x0100 and sets TRAIN_STATUS bit 1.
     * Lane 1 passes from 75 on: c_k1 = 80, left edge 75 (0x010B).
     * WL_PULSE commands: 8 + 23 + 23 + 15 + 29 + 57 + 113.
     */
    mrw_model_build(1, 2, 64, 2);
    device_reset(2, 64);
    device.lo[1][0] = 0;
    device.hi[1][0] = 55;
    device.lo[1][1] = 75;
    device.hi[1][1] = 10000;
    setup_job_regs(0x00040102, 0x0410, 0x08);
    run_job(0);
    expect_int("wl first lane 0", mrw_model_job_word(0, 16), 0x0100);
    expect_int("wl first lane 1", mrw_model_job_word(0, 48), 0x010B);
    expect_int("wl first pulses", count_events(EV_CMD, 7, -1), 8 + 23 + 23 + 15 + 29 + 57 + 113);
    expect_int("wl first status", mrw_model_job_step_err(), 0x02);

    /*
     * Lane 0 high 0..55 again, but its coarse probe at R0 fails by chance: the run 16..48
     * is chosen and its left scan, probed at 0..19, passes throughout. The lane is found
     * in the pass, so there is no rescan, and it keeps its default 0x0100 with bit 1 of
     * TRAIN_STATUS. WL_PULSE commands: 8 + 23 + 23.
     */
    device_reset(2, 64);
    device.lo[1][0] = 0;
    device.hi[1][0] = 55;
    device.lo[1][1] = 75;
    device.hi[1][1] = 10000;
    device.once_step = 1;
    device.once_unit = 0;
    device.once_pos = 0;
    device.once_armed = 1;
    run_job(0);
    expect_int("wl chance lane 0", mrw_model_job_word(0, 16), 0x0100);
    expect_int("wl chance lane 1", mrw_model_job_word(0, 48), 0x010B);
    expect_int("wl chance pulses", count_events(EV_CMD, 7, -1), 8 + 23 + 23);
    expect_int("wl chance status", mrw_model_job_step_err(), 0x02);
    expect_int("wl chance train status", mrw_model_job_train_status() & 0xFF, 0x02);
}

static void test_job_write(void)
{
    int i;
    int first_wr = -1;

    /*
     * One lane, WR_DQ, P 1, S 8, F 2, N 32, PRBS7. Unit u passes 100 + 3u .. 130 + 3u, so
     * every edge is counted exactly and the centre is 115 + 3u. Each pass is a FIFO_WR of two
     * beats and a FIFO_RD.
     */
    mrw_model_build(1, 1, 64, 2);
    device_reset(1, 64);
    for (i = 0; i < 8; i++) {
        device.lo[5][i] = 100 + 3 * i;
        device.hi[5][i] = 130 + 3 * i;
    }
    setup_job_regs(0x00100120, 0x0208, 0x20);
    run_job(0);
    for (i = 0; i < 8; i++)
        expect_int("wr centre", linear(mrw_model_job_word(0, 8 + i), 64), 115 + 3 * i);
    for (i = 0; i < event_count && first_wr < 0; i++)
        if (events[i].type == EV_CMD && events[i].ev[2] == 2)
            first_wr = i;
    expect_event("wr first trim", 0, EV_TRIM, 2, 8, 0);
    expect_int("wr beat 0 last", events[first_wr].ev[5], 0);
    expect_int("wr beat 0 settle", events[first_wr].ev[6], 16);
    expect_int("wr beat 0 dq0", events[first_wr].data[0] & 0xFF, 0x40);
    expect_int("wr beat 0 dq5", (events[first_wr].data[1] >> 8) & 0xFF, 0xDE);
    expect_int("wr beat 0 upper", events[first_wr].data[2], 0);
    expect_int("wr beat 1 last", events[first_wr + 1].ev[5], 1);
    expect_int("wr beat 1 dq0", events[first_wr + 1].data[0] & 0xFF, 0x30);
    expect_event("wr read", first_wr + 2, EV_CMD, 3, 0, 0);
    expect_int("wr read data", events[first_wr + 2].data[0], 0);
    expect_int("wr status", mrw_model_job_step_err(), 0);
}

static void test_job_wide(void)
{
    int i;

    /*
     * Four lanes (32 units) at T 256, RD_DQ, P 1, S 32, F 4, N 32. Unit u passes
     * 300 + 5u .. 360 + 5u, so its centre is 330 + 5u = 1 UI + 74 + 5u taps.
     */
    mrw_model_build(1, 4, 256, 2);
    device_reset(4, 256);
    for (i = 0; i < 32; i++) {
        device.lo[3][i] = 300 + 5 * i;
        device.hi[3][i] = 360 + 5 * i;
    }
    setup_job_regs(0x00040108, 0x0420, 0x20);
    run_job(0);
    for (i = 0; i < 32; i++)
        expect_int("wide centre", mrw_model_job_word(0, 32 * (i / 8) + i % 8), 0x0100 + 74 + 5 * i);
    expect_int("wide coarse", count_events(EV_TRIM, 2, 0), 32);
    expect_int("wide status", mrw_model_job_step_err(), 0);
}

static void test_job_2d(void)
{
    int i;
    int writes = 0;

    /*
     * RD_2D, two lanes, P 1, S 8, F 2, N 32. Every unit is centred at 120 with a half width
     * of 20 taps at its lane's best code, one tap less per code away from it: lane 0 best
     * at 50, lane 1 at 60. Coarse grid 32, 40, .. 72 (START 32, STEP 8, POINTS 6):
     * lane 0 widths 5, 21, 37, 29, 13, 0 keep 48; lane 1 0, 0, 17, 33, 33, 17 keep 56 (tie).
     * No repeat. Fine q = 2: lane 0 at 42..54 takes 50 (41), lane 1 at 50..62 takes 60.
     * Final codes 50 and 60, final centres 120 = 0x0138.
     */
    mrw_model_build(1, 2, 64, 2);
    device_reset(2, 64);
    for (i = 0; i < 16; i++) {
        device.lo[4][i] = 100;
        device.hi[4][i] = 140;
    }
    device.vopt[0] = 50;
    device.vopt[1] = 60;
    setup_job_regs(0x00080110, 0x0208, 0x20);
    mrw_model_reg_write(0x144, 0x00060820, 0xF);
    run_job(0);
    expect_int("rd2d vref 0", mrw_model_job_word(0, 18), 50);
    expect_int("rd2d vref 1", mrw_model_job_word(0, 50), 60);
    expect_int("rd2d centre", mrw_model_job_word(0, 5), 0x0138);
    expect_int("rd2d centre 15", mrw_model_job_word(0, 32 + 7), 0x0138);
    expect_int("rd2d channel vref", count_events(EV_TRIM, 2, 18), 6);
    expect_int("rd2d lane 1 vref", count_events(EV_TRIM, 0, 50), 7);
    for (i = 0; i < event_count; i++) {
        if (events[i].type == EV_TRIM && events[i].ev[2] == 0 && events[i].ev[3] == 18) {
            static const int lane0_codes[7] = {42, 44, 46, 50, 52, 54, 50};
            if (writes < 7)
                expect_int("rd2d lane 0 code", events[i].ev[4], lane0_codes[writes]);
            writes++;
        }
    }
    expect_int("rd2d lane 0 writes", writes, 7);
    expect_int("rd2d status", mrw_model_job_step_err(), 0);

    /*
     * WR_2D, one lane, P 1, SETTLE 12: write Vref best at 30, WR_VREF_CFG START 16,
     * STEP 8, POINTS 4 (16, 24, 32, 40): widths 27, 43, 57, 41 pick 32; fine q = 2 at 26, 28,
     * 30, 34, 36, 38 takes 30. Every point is an MRW {1, code} to address 0x0E, and the
     * next event waits SETTLE. Final: WR_VREF word 30, the MRW, then the final search.
     */
    mrw_model_build(1, 1, 64, 2);
    device_reset(1, 64);
    for (i = 0; i < 8; i++) {
        device.lo[6][i] = 100;
        device.hi[6][i] = 140;
    }
    device.vopt[0] = 30;
    setup_job_regs(0x000C0140, 0x0208, 0x20);
    mrw_model_reg_write(0x148, 0x00040810, 0xF);
    run_job(0);
    expect_event("wr2d first mrw", 0, EV_CMD, 0, 0x0E, 0x80 | 16);
    expect_int("wr2d settle", events[1].ev[6], 12);
    expect_int("wr2d mrws", count_events(EV_CMD, 0, 0x0E), 4 + 6 + 1);
    expect_int("wr2d vref word", mrw_model_job_word(0, 23), 30);
    expect_int("wr2d centre", mrw_model_job_word(0, 8), 0x0138);
    for (i = 0; i < event_count; i++)
        if (events[i].type == EV_TRIM && events[i].ev[3] == 23)
            break;
    expect_event("wr2d final word", i, EV_TRIM, 0, 23, 30);
    expect_event("wr2d final mrw", i + 1, EV_CMD, 0, 0x0E, 0x80 | 30);
    expect_int("wr2d final settle", events[i + 2].ev[6], 12);
}

static void test_job_osc(void)
{
    int i;
    int index = -1;

    /*
     * OSC and the closing pass, one lane, P 1, S 8, F 2. The OSC step reads count 1000
     * (LSB 0xE8, MSB 0x03): OSC_BASE 0x83E8. The closing pass sends the three calibration
     * pattern MRWs and re-centres the gate around its default 4 UI = 256 with S = 2T and
     * m = 256: left scan 127..257 counts up to 256, left 257 - 27 = 230; right scan 255..385
     * counts from 257, right 257 + 34 - 1 = 290; centre 260 = 0x0404. Then count 990: with K = 0x100000,
     * E(990) - E(1000) = 271146 - 268435 = 2711, desired floor(2839 / 256) = 11, so every
     * WR_DQ word moves from 16 to 27, and OSC_BASE becomes 0x83DE. The first probe writes
     * 127 = 0x013F.
     */
    mrw_model_build(1, 1, 64, 2);
    device_reset(1, 64);
    device.lo[2][0] = 230;
    device.hi[2][0] = 290;
    device.mrr[0] = 0xE8;
    device.mrr[1] = 0x03;
    device.mrr[2] = 0xDE;
    device.mrr[3] = 0x03;
    setup_job_regs(0x00080180, 0x0208, 0x20);
    mrw_model_reg_write(0x058, 0x00400100, 0xF); /* OSC_RUNTIME 64 */
    run_job(0);
    expect_event("osc start", 0, EV_CMD, 5, 0, 0);
    expect_event("osc lsb", 1, EV_CMD, 1, 0x25, 0);
    expect_int("osc runtime", events[1].ev[6], 64);
    expect_event("osc msb", 2, EV_CMD, 1, 0x26, 0);
    expect_int("osc result kind", events[3].ev[2], 1);
    expect_event("osc base", 5, EV_TRIM, 0, 24, 0x83E8);
    expect_event("osc step", 6, EV_STEP, 0, 0, 0);
    expect_event("closing pattern lo", 7, EV_CMD, 0, 0x20, 0x55);
    expect_event("closing pattern hi", 8, EV_CMD, 0, 0x21, 0xAA);
    expect_event("closing pattern inv", 9, EV_CMD, 0, 0x20, 0x01);
    expect_event("closing first probe", 10, EV_TRIM, 0, 17, 0x013F);
    expect_int("closing gate", mrw_model_job_word(0, 17), 0x0404);
    expect_int("closing wr", mrw_model_job_word(0, 8), 27);
    expect_int("closing wr 7", mrw_model_job_word(0, 15), 27);
    expect_int("closing base", mrw_model_job_word(0, 24), 0x83DE);
    expect_int("closing ofs", mrw_model_job_word(0, 19), 0);
    for (i = 0; i < event_count; i++)
        if (events[i].type == EV_TRIM && events[i].ev[3] == 8)
            index = i;
    expect_event("closing base after wr", index + 8, EV_TRIM, 0, 24, 0x83DE);
    expect_int("closing step", events[event_count - 2].ev[1], 8);

    /* Step limit in the OSC_START part: channel min(n, NUM_CH - 1) goes back to the
       defaults (GATE 0x0400, WR_DQ 16, OSC_BASE 0) and reports timeout 1 with that channel */
    expect_int("limit channel", mrw_model_job_limit_osc_start(1), 0);
    expect_int("limit gate", mrw_model_job_word(0, 17), 0x0400);
    expect_int("limit wr", mrw_model_job_word(0, 8), 16);
    expect_int("limit base", mrw_model_job_word(0, 24), 0);
    expect_int("limit status", mrw_model_job_train_status() & 0x7F00, 0x0100);
    mrw_model_build(2, 1, 64, 2);
    expect_int("limit in the wait", mrw_model_job_limit_osc_start(2), 1);
    expect_int("limit channel 1", mrw_model_job_train_status() & 0x7F00, 0x0300);
    expect_int("limit none taken", mrw_model_job_limit_osc_start(0), 0);
}



static void test_restore(void)
{
    static int words[512];
    int ev[8];
    int data[8];
    int first;
    int i;

    /*
     * Restore without OSC: CA_VREF then WR_VREF MRW per channel, {opcode[7], code}; the
     * handshake completes SETTLE (8) cycles after the last one. Recovery: CBT_EXIT, WL_EXIT
     * and the defaults' Vref MRWs (0x28) per channel.
     */
    mrw_model_build(2, 2, 64, 4);
    setup_job_regs(0x0008037F, 0x0408, 0x20);
    words[22] = 0x0031;
    words[23] = 0x0041;
    words[128 + 22] = 0x0032;
    words[128 + 23] = 0x0042;
    mrw_model_restore_begin_regs(0, words);
    event_count = 0;
    while ((events[event_count].type = mrw_model_job_next(events[event_count].ev,
                                                          events[event_count].data)) != EV_END &&
           event_count < 16)
        event_count++;
    expect_int("restore events", event_count, 4);
    expect_event("restore ca 0", 0, EV_CMD, 0, 0x0C, 0x80 | 0x31);
    expect_event("restore wr 0", 1, EV_CMD, 0, 0x0E, 0x80 | 0x41);
    expect_event("restore ca 1", 2, EV_CMD, 0, 0x0C, 0x80 | 0x32);
    expect_int("restore ch 1", events[3].ev[0], 1);
    expect_int("restore settle", events[4].ev[6], 8);
    expect_int("restore no sp valid", mrw_model_job_sp_valid(), 0);

    /*
     * The same restore stopped by the step limit after ch 0's WR_VREF MRW was taken: ch 1 is
     * reported and goes back to the defaults (CA_VREF and WR_VREF 0x28), ch 0 keeps its words,
     * SP_VALID of set point 0 is cleared and TRAIN_DONE and TRAIN_ERR are set. A limit in the
     * SETTLE wait (both taken) also reports ch 1, and one before any is taken ch 0.
     */
    expect_int("restore limit channel", mrw_model_job_limit(MRW_LIMIT_RESTORE, 1), 1);
    expect_int("restore limit status", mrw_model_job_train_status(), 0x0300);
    expect_int("restore limit ch 0 kept", mrw_model_job_word(0, 22), 0x0031);
    expect_int("restore limit ch 1 ca vref", mrw_model_job_word(1, 22), 0x0028);
    expect_int("restore limit ch 1 wr vref", mrw_model_job_word(1, 23), 0x0028);
    expect_int("restore limit sp valid", mrw_model_job_sp_valid_clear(), 1);
    expect_int("restore limit irq", mrw_model_job_irq(), 6);
    expect_int("restore limit in the settle", mrw_model_job_limit(MRW_LIMIT_RESTORE, 2), 1);
    expect_int("restore limit none taken", mrw_model_job_limit(MRW_LIMIT_RESTORE, 0), 0);
    expect_int("restore limit ch 0 default", mrw_model_job_word(0, 22), 0x0028);
    expect_int("restore limit read of ch 1", mrw_model_job_limit(MRW_LIMIT_READ, 1), 1);
    expect_int("restore limit re-centre of ch 0", mrw_model_job_limit(MRW_LIMIT_RECENTRE, 0), 0);

    /*
     * Restore with OSC, one channel and lane: after the MRWs and SETTLE, the closing pass
     * sends the calibration pattern MRWs and re-centres around the loaded gate word 0x0404 (260) over two UI: left scan from 131 = 0x0203, with the gate
     * window 230..290 centred at 260 again. Count 1000 against the loaded baseline 0x83DE
     * (990): desired floor((268435 - 271146 + 128) / 256) = -11, so WR_DQ 0x0030 (48) moves
     * to 37 = 0x0025, and OSC_BASE becomes 0x83E8.
     */
    mrw_model_build(1, 1, 64, 2);
    device_reset(1, 64);
    device.lo[2][0] = 230;
    device.hi[2][0] = 290;
    device.mrr[0] = 0xE8;
    device.mrr[1] = 0x03;
    setup_job_regs(0x000803FF, 0x0208, 0x20);
    memset(words, 0, sizeof(words));
    words[17] = 0x0404;
    words[8] = 0x0030;
    words[24] = 0x83DE;
    mrw_model_restore_begin_regs(0, words);
    event_count = 0;
    for (;;) {
        event_t *e = &events[event_count];
        e->type = mrw_model_job_next(e->ev, e->data);
        if (e->type == EV_TRIM)
            device_trim(e->ev[2], e->ev[3], e->ev[4]);
        if (e->type == EV_RESULT)
            mrw_model_job_result(e->ev[2] == 1 ? device.mrr[device.mrr_next++ & 7]
                                               : device_pass(8, 0));
        event_count++;
        if (e->type == EV_END || event_count > 5000)
            break;
    }
    expect_event("restore osc pattern", 2, EV_CMD, 0, 0x20, 0x55);
    expect_int("restore osc settle", events[2].ev[6], 8);
    expect_event("restore osc first probe", 5, EV_TRIM, 0, 17, 0x0203);
    expect_int("restore osc gate", mrw_model_job_word(0, 17), 0x0404);
    expect_int("restore osc wr", mrw_model_job_word(0, 8), 0x0025);
    expect_int("restore osc base", mrw_model_job_word(0, 24), 0x83E8);

    /*
     * Restore with OSC, one channel of four lanes, loaded OSC_BASE 0x83E8 (1000) and count
     * 990: desired 11, as in the OSC job above. Each lane moves its WR_DQ words by 11 less
     * its WR_OFS word and then clears a non-zero WR_OFS, lane 0 first; OSC_BASE comes last.
     *   lane 0, WR_OFS 0: 0x0030 (48) to 59 = 0x003B, no WR_OFS write
     *   lane 1, WR_OFS 20: move -9, bit 0 0x0005 saturates at 0x0000, 0x0110 (80) to
     *     71 = 0x0107; WR_OFS 0
     *   lane 2, WR_OFS 11: move 0, no WR_DQ write; WR_OFS 0
     *   lane 3, WR_OFS -3: move 14, bit 0 0xFF30 (16368) to 16382 = 0xFF3E, bit 1 0xFF38
     *     (16376) saturates at 0xFF3F, 0x0100 (64) to 78 = 0x010E; WR_OFS 0
     * then OSC_BASE 0x83DE: 28 writes after the second MRR byte.
     */
    mrw_model_build(1, 4, 64, 2);
    device_reset(4, 64);
    memset(words, 0, sizeof(words));
    for (i = 0; i < 4; i++) {
        device.lo[2][i] = 230;
        device.hi[2][i] = 290;
        words[32 * i + 17] = 0x0404;
    }
    device.mrr[0] = 0xDE;
    device.mrr[1] = 0x03;
    setup_job_regs(0x00080180, 0x0208, 0x20);
    for (i = 0; i < 8; i++) {
        words[8 + i] = 0x0030;
        words[32 + 8 + i] = i == 0 ? 0x0005 : 0x0110;
        words[64 + 8 + i] = 0x0200;
        words[96 + 8 + i] = i == 0 ? 0xFF30 : (i == 1 ? 0xFF38 : 0x0100);
    }
    words[19] = 0;
    words[32 + 19] = 20;
    words[64 + 19] = 11;
    words[96 + 19] = 0xFFFD;
    words[24] = 0x83E8;
    run_restore(0, words);
    first = -1;
    for (i = 0; i < event_count; i++)
        if (events[i].type == EV_RESULT && events[i].ev[2] == 1)
            first = i + 1;
    expect_int("offset restore mrr results", count_events(EV_RESULT, 1, -1), 2);
    for (i = 0; i < 8; i++)
        expect_event("offset lane 0 wr", first + i, EV_TRIM, 0, 8 + i, 0x003B);
    expect_event("offset lane 1 wr 0", first + 8, EV_TRIM, 0, 40, 0x0000);
    for (i = 1; i < 8; i++)
        expect_event("offset lane 1 wr", first + 8 + i, EV_TRIM, 0, 40 + i, 0x0107);
    expect_event("offset lane 1 ofs", first + 16, EV_TRIM, 0, 51, 0);
    expect_event("offset lane 2 ofs", first + 17, EV_TRIM, 0, 83, 0);
    expect_event("offset lane 3 wr 0", first + 18, EV_TRIM, 0, 104, 0xFF3E);
    expect_event("offset lane 3 wr 1", first + 19, EV_TRIM, 0, 105, 0xFF3F);
    for (i = 2; i < 8; i++)
        expect_event("offset lane 3 wr", first + 18 + i, EV_TRIM, 0, 104 + i, 0x010E);
    expect_event("offset lane 3 ofs", first + 26, EV_TRIM, 0, 115, 0);
    expect_event("offset base", first + 27, EV_TRIM, 0, 24, 0x83DE);
    expect_int("offset step after base", events[first + 28].type, EV_STEP);
    expect_int("offset lane 2 wr kept", mrw_model_job_word(0, 64 + 8), 0x0200);
    expect_int("offset lane 1 ofs word", mrw_model_job_word(0, 51), 0);

    /*
     * The same words with the baseline's valid bit clear: the count is rejected, no WR_DQ
     * word moves, and WR_OFS of lanes 1, 2 and 3 is still cleared before OSC_BASE 0x83DE.
     */
    device_reset(4, 64);
    for (i = 0; i < 4; i++) {
        device.lo[2][i] = 230;
        device.hi[2][i] = 290;
    }
    device.mrr[0] = 0xDE;
    device.mrr[1] = 0x03;
    words[24] = 0x03E8;
    run_restore(0, words);
    first = -1;
    for (i = 0; i < event_count; i++)
        if (events[i].type == EV_RESULT && events[i].ev[2] == 1)
            first = i + 1;
    expect_event("rejected lane 1 ofs", first, EV_TRIM, 0, 51, 0);
    expect_event("rejected lane 2 ofs", first + 1, EV_TRIM, 0, 83, 0);
    expect_event("rejected lane 3 ofs", first + 2, EV_TRIM, 0, 115, 0);
    expect_event("rejected base", first + 3, EV_TRIM, 0, 24, 0x83DE);
    expect_int("rejected step after base", events[first + 4].type, EV_STEP);
    expect_int("rejected lane 3 wr kept", mrw_model_job_word(0, 104), 0xFF30);

    mrw_model_build(2, 2, 64, 4);
    setup_job_regs(0x000803FF, 0x0408, 0x20);
    mrw_model_recovery_begin_regs(0);
    expect_int("recovery 0", mrw_model_job_next(ev, data), EV_CMD);
    expect_int("recovery cbt exit", ev[3], 0x0D);
    mrw_model_job_next(ev, data);
    expect_int("recovery wl exit", ev[3], 0x02);
    expect_int("recovery wl opcode", ev[4], 0x00);
    mrw_model_job_next(ev, data);
    expect_int("recovery ca vref", ev[4], 0xA8);
    mrw_model_job_next(ev, data);
    expect_int("recovery wr vref", ev[4], 0xA8);
    mrw_model_job_next(ev, data);
    expect_int("recovery ch 1", ev[0], 1);
}

/* ------------------------------------------------------------------ */
/* TRUE CENTRES AND OSCILLATOR CONVERSION                             */
/* ------------------------------------------------------------------ */

static void expect_real(const char *what, double seen, double expected)
{
    checks++;
    if (seen != expected) {
        failures++;
        printf("FAIL %s: seen %g expected %g\n", what, seen, expected);
    }
}

static void test_chan(void)
{
    double center[32];
    int lo;
    int hi;
    int desired = 0;

    mrw_model_build(2, 2, 64, 4);
    mrw_model_chan_reset();

    /* CA: H(v) = max(0, 12 - floor(|v - 40| * 24 / 16)); at 44 that is 12 - 6 = 6 */
    mrw_model_chan_set(1, 0, 0, 150);
    mrw_model_chan_set(1, 1, 0, 12);
    mrw_model_chan_set(1, 2, 0, 40);
    mrw_model_chan_set(1, 3, 0, 24);
    expect_int("ca open", mrw_model_true_centers(1, 0, 44, center), 1);
    expect_real("ca centre", center[0], 150.0);
    expect_int("ca window", mrw_model_true_window(1, 0, 0, 44, &lo, &hi), 1);
    expect_int("ca lo", lo, 144);
    expect_int("ca hi", hi, 156);
    /* |48 - 40| * 24 / 16 = 12, so no eye */
    expect_int("ca closed", mrw_model_true_centers(1, 0, 48, center), 0);

    /* WL edge and the gate window's middle */
    mrw_model_chan_set(0, 4, 1, 77);
    mrw_model_chan_set(0, 5, 0, 300);
    mrw_model_chan_set(0, 6, 0, 351);
    mrw_model_chan_set(0, 5, 1, 10);
    mrw_model_chan_set(0, 6, 1, 9);
    expect_int("wl lanes", mrw_model_true_centers(0, 1, 0, center), 0x3);
    expect_real("wl edge", center[1], 77.0);
    expect_int("gate open", mrw_model_true_centers(0, 2, 0, center), 0x1);
    expect_real("gate centre", center[0], 325.5);

    /* RD unit 9 (lane 1): H0 20, VOPT 60, SLOPE 32, at 57: 20 - 6 = 14 */
    mrw_model_chan_set(0, 7, 9, 200);
    mrw_model_chan_set(0, 8, 9, 20);
    mrw_model_chan_set(0, 9, 1, 60);
    mrw_model_chan_set(0, 10, 1, 32);
    expect_int("rd open", (mrw_model_true_centers(0, 4, 57, center) >> 9) & 1, 1);
    expect_real("rd centre", center[9], 200.0);
    mrw_model_true_window(0, 3, 9, 57, &lo, &hi);
    expect_int("rd lo", lo, 186);
    expect_int("rd hi", hi, 214);

    /* WR unit 3: one Vref for the channel */
    mrw_model_chan_set(0, 11, 3, 90);
    mrw_model_chan_set(0, 12, 3, 5);
    mrw_model_chan_set(0, 13, 0, 20);
    mrw_model_chan_set(0, 14, 0, 16);
    expect_int("wr open", (mrw_model_true_centers(0, 6, 24, center) >> 3) & 1, 1);
    expect_real("wr centre", center[3], 90.0);
    expect_int("wr closed", (mrw_model_true_centers(0, 6, 25, center) >> 3) & 1, 0);

    /*
     * Oscillator, K = 0x100000: E(1000) = 268435, E(1010) = 265777, so desired is
     * floor((265777 - 268435 + 128) / 256) = floor(-2530 / 256) = -10. A lane that has
     * applied -3 steps by -4, one that has applied -10 by 0.
     */
    expect_int("osc accepted", mrw_model_osc_desired(0x100000, 1010, 0x83E8, 256, &desired), 0);
    expect_int("osc desired", desired, -10);
    expect_int("osc lane step", mrw_model_osc_lane_step(desired, 0xFFFD), -4);
    expect_int("osc lane done", mrw_model_osc_lane_step(desired, 0xFFF6), 0);
    expect_int("osc up", mrw_model_osc_lane_step(7, 0x0000), 4);
    /* |n - b| = 257 is above WINDOW 256 */
    expect_int("osc window", mrw_model_osc_desired(0x100000, 1257, 0x83E8, 256, &desired), 1);
    expect_int("osc invalid base", mrw_model_osc_desired(0x100000, 1000, 0x03E8, 256, &desired), 1);
    expect_int("osc zero count", mrw_model_osc_desired(0x100000, 0, 0x83E8, 256, &desired), 1);
    expect_int("osc zero base", mrw_model_osc_desired(0x100000, 5, 0x8000, 256, &desired), 1);

    /* Deltas at T 64: 0x0003 - 4 saturates at {0, 0}; {255, 62} + 4 at {255, 63} */
    {
        int saturated = 0;
        expect_int("delta carry", mrw_model_delta_word(0x013E, 3, 0, &saturated), 0x0201);
        expect_int("delta carry flag", saturated, 0);
        expect_int("delta borrow", mrw_model_delta_word(0x0201, -4, 0, &saturated), 0x013D);
        expect_int("delta floor", mrw_model_delta_word(0x0003, -4, 0, &saturated), 0x0000);
        expect_int("delta floor flag", saturated, 1);
        expect_int("delta top", mrw_model_delta_word(0xFF3E, 4, 0, &saturated), 0xFF3F);
        expect_int("delta top flag", saturated, 1);
        expect_int("offset down", mrw_model_delta_word(0x0002, -4, 1, &saturated), 0xFFFE);
        expect_int("offset flag", saturated, 0);
        expect_int("offset top", mrw_model_delta_word(0x7FFE, 3, 1, &saturated), 0x7FFF);
        expect_int("offset top flag", saturated, 1);
        expect_int("offset bottom", mrw_model_delta_word(0x8001, -2, 1, &saturated), 0x8000);
    }
}


/* ------------------------------------------------------------------ */
/* OWED RESPONSES                                                     */
/* ------------------------------------------------------------------ */

static void test_rsp(void)
{
    mrw_model_build(2, 2, 64, 4);

    /*
     * STEP_LIMIT 10. Channel 0 is owed an RDQ_CAL (2 beats) and an MRR; an MRW is owed
     * nothing. The RDQ_CAL's first beat goes to the engines; a stop in cycle 5 turns the
     * rest stale, the second beat included. The MRR's beat in cycle 14 (t + 9) is still
     * stale; had it come in cycle 15 the give-up would have come first.
     */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(1, 0, 4, 0);
    mrw_model_rsp_command(2, 0, 1, 0);
    mrw_model_rsp_command(2, 1, 0, 0);
    expect_int("owed", mrw_model_rsp_owed(0), 2);
    expect_int("beat 0", mrw_model_rsp_beat(3, 0, 0), 0);
    mrw_model_rsp_stop(5, 0);
    expect_int("stale", mrw_model_rsp_stale(0), 2);
    expect_int("beat 1 stale", mrw_model_rsp_beat(6, 0, 1), 1);
    expect_int("no give-up at t + 9", mrw_model_rsp_check(14), 0);
    expect_int("mrr stale", mrw_model_rsp_beat(14, 0, 1), 1);
    expect_int("nothing left", mrw_model_rsp_check(15), 0);
    expect_int("no rsp err", mrw_model_rsp_err(), 0);

    /* Nothing owed: dropped with RSP_ERR, and so is a channel beyond NUM_CH */
    expect_int("unowed beat", mrw_model_rsp_beat(16, 1, 1), 2);
    expect_int("rsp err", mrw_model_rsp_err(), 1);
    mrw_model_rsp_reset(10);
    expect_int("channel 3", mrw_model_rsp_beat(1, 3, 1), 2);

    /*
     * A command taken while the fault is latched is stale at once; channel 1 and then
     * channel 0 turn stale, and the give-up 10 cycles after the last one names channel 0.
     * Both channels drain from the give-up (g = 17). A beat in cycle 18 is consumed with
     * RSP_ERR and keeps them draining through 28; a command taken then is not counted and
     * moves the end to 30. From 31 a beat is judged by the counts, which are 0.
     */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(3, 1, 8, 1);
    mrw_model_rsp_command(7, 0, 3, 1);
    expect_int("give-up early", mrw_model_rsp_check(16), 0);
    expect_int("give-up", mrw_model_rsp_check(17), 1);
    expect_int("cleared", mrw_model_rsp_stale(1), 0);
    expect_int("draining", mrw_model_rsp_draining(1), 1);
    expect_int("late beat", mrw_model_rsp_beat(18, 1, 0), 3);
    expect_int("late beat rsp err", mrw_model_rsp_err(), 1);
    expect_int("drain end", (int)mrw_model_rsp_drain_end(), 28);
    expect_int("still draining at 20", mrw_model_rsp_check(20), 0);
    mrw_model_rsp_command(20, 0, 1, 0);
    expect_int("command in the drain not owed", mrw_model_rsp_owed(0), 0);
    expect_int("drain end after the command", (int)mrw_model_rsp_drain_end(), 30);
    expect_int("draining at 30", mrw_model_rsp_check(30), 0);
    expect_int("drain through 30", mrw_model_rsp_draining(0), 1);
    expect_int("drain over at 31", mrw_model_rsp_check(31), 0);
    expect_int("left together", mrw_model_rsp_draining(0) + mrw_model_rsp_draining(1), 0);
    expect_int("beat after the drain", mrw_model_rsp_beat(31, 1, 1), 2);

    /*
     * The example of Owed responses: give-up at g = 13 with L = 10. A late beat in g + L
     * (23) is consumed and keeps the channel draining through g + 2L (33); a late beat in
     * g + L + 1 (24) finds the drain over and is dropped.
     */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(3, 0, 1, 1);
    expect_int("example give-up", mrw_model_rsp_check(13), 1);
    expect_int("example g + L", mrw_model_rsp_check(23), 0);
    expect_int("example beat in g + L", mrw_model_rsp_beat(23, 0, 1), 3);
    expect_int("example drain through g + 2L", mrw_model_rsp_check(33), 0);
    expect_int("example draining in g + 2L", mrw_model_rsp_draining(0), 1);
    expect_int("example over in g + 2L + 1", mrw_model_rsp_check(34), 0);
    expect_int("example not draining", mrw_model_rsp_draining(0), 0);
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(3, 0, 1, 1);
    expect_int("example give-up again", mrw_model_rsp_check(13), 1);
    expect_int("example g + L + 1", mrw_model_rsp_check(24), 0);
    expect_int("example beat in g + L + 1", mrw_model_rsp_beat(24, 0, 1), 2);

    /* Resynchronisation: every channel drains from the clear, owed counts forgotten */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(2, 1, 1, 0);
    mrw_model_rsp_drain_all(5);
    expect_int("resync forgets owed", mrw_model_rsp_owed(1), 0);
    expect_int("resync drains channel 0", mrw_model_rsp_draining(0), 1);
    expect_int("resync beat", mrw_model_rsp_beat(9, 1, 1), 3);
    expect_int("resync drain end", (int)mrw_model_rsp_drain_end(), 19);

    /*
     * Safe-state entry in cycle 4 with a CBT_PAT of channel 0 on offer and ready low. The
     * MRR owed on channel 1 turns stale as usual. The CBT_PAT stays owed a stale response
     * through a resynchronising drain from 20 (end 30) and the filter reset in 33, so its
     * take in 40, in the next job, counts it stale and its beat in 45 is consumed. The
     * MRR taken after it is owed to the engines again.
     */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(2, 1, 1, 0);
    mrw_model_rsp_stop(4, 1);
    expect_int("held stale mrr", mrw_model_rsp_stale(1), 1);
    expect_int("held flag", mrw_model_rsp_left_offer(), 1);
    expect_int("held mrr beat", mrw_model_rsp_beat(6, 1, 1), 1);
    expect_int("held no give-up", mrw_model_rsp_check(14), 0);
    mrw_model_rsp_drain_all(20);
    expect_int("held drain end", (int)mrw_model_rsp_drain_end(), 30);
    expect_int("held drain over", mrw_model_rsp_check(31), 0);
    mrw_model_rsp_clear();
    expect_int("held flag after the clear", mrw_model_rsp_left_offer(), 1);
    mrw_model_rsp_command(40, 0, 6, 0);
    expect_int("held take stale", mrw_model_rsp_stale(0), 1);
    expect_int("held take not owed", mrw_model_rsp_owed(0), 0);
    expect_int("held flag taken", mrw_model_rsp_left_offer(), 0);
    expect_int("held beat", mrw_model_rsp_beat(45, 0, 1), 1);
    mrw_model_rsp_command(50, 0, 1, 0);
    expect_int("after the held take", mrw_model_rsp_owed(0), 1);
    expect_int("after the held beat", mrw_model_rsp_beat(52, 0, 1), 0);

    /* A held command taken during a drain is not counted and ends the flag */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_stop(3, 1);
    mrw_model_rsp_drain_all(4);
    mrw_model_rsp_command(6, 0, 1, 0);
    expect_int("held take in drain", mrw_model_rsp_stale(0) + mrw_model_rsp_owed(0), 0);
    expect_int("held flag after drain take", mrw_model_rsp_left_offer(), 0);
    expect_int("held take extends", (int)mrw_model_rsp_drain_end(), 16);

    /*
     * Drain bound at NUM_CH 2: 40 cycles of traffic after the entry extend the drain.
     * Give-up at g = 11; the beat in 11 is the entry cycle and is not counted, the beat and
     * command of 12 count once, and the beats of 13 to 51 make 40, so the drain ends in 61
     * however many beats follow. Channel 1 turns stale in 50 and is given up in 60, a new
     * entry, after which the beat of 61 extends the drain to 71 again.
     */
    mrw_model_rsp_reset(10);
    mrw_model_rsp_command(1, 0, 1, 1);
    expect_int("bound give-up", mrw_model_rsp_check(11), 1);
    expect_int("bound entry beat", mrw_model_rsp_beat(11, 0, 1), 3);
    expect_int("bound entry end", (int)mrw_model_rsp_drain_end(), 21);
    mrw_model_rsp_command(12, 0, 1, 0);
    expect_int("bound beat 12", mrw_model_rsp_beat(12, 0, 1), 3);
    expect_int("bound end after 12", (int)mrw_model_rsp_drain_end(), 22);
    {
        int c;
        int checks = 0;
        int judged = 0;
        for (c = 13; c < 60; c++) {
            checks += mrw_model_rsp_check(c);
            if (c == 50)
                mrw_model_rsp_command(50, 1, 1, 1);
            judged += mrw_model_rsp_beat(c, 0, 1) == 3;
            if (c == 51)
                expect_int("bound end at the cap", (int)mrw_model_rsp_drain_end(), 61);
        }
        expect_int("bound no give-up before 60", checks, 0);
        expect_int("bound beats drained", judged, 47);
    }
    expect_int("bound end past the cap", (int)mrw_model_rsp_drain_end(), 61);
    expect_int("bound re-entry", mrw_model_rsp_check(60), 2);
    expect_int("bound re-entry beat", mrw_model_rsp_beat(60, 0, 1), 3);
    expect_int("bound re-entry end", (int)mrw_model_rsp_drain_end(), 70);
    expect_int("bound counted again", mrw_model_rsp_beat(61, 0, 1), 3);
    expect_int("bound end after re-entry", (int)mrw_model_rsp_drain_end(), 71);
    expect_int("bound still draining", mrw_model_rsp_check(71), 0);
    expect_int("bound draining in 71", mrw_model_rsp_draining(0), 1);
    expect_int("bound over", mrw_model_rsp_check(72), 0);
    expect_int("bound left", mrw_model_rsp_draining(0) + mrw_model_rsp_draining(1), 0);

    /* STEP_LIMIT 0 acts as 1 */
    mrw_model_rsp_reset(0);
    mrw_model_rsp_command(3, 1, 6, 1);
    expect_int("limit 0 same cycle", mrw_model_rsp_check(3), 0);
    expect_int("limit 0 next cycle", mrw_model_rsp_check(4), 2);
}

/* ------------------------------------------------------------------ */
/* GATE STEP WRITES                                                   */
/* ------------------------------------------------------------------ */

static void test_gate(void)
{
    int pos[32] = {0};
    int slot[32];
    int mode[32];
    int data[32];
    int dflt[32] = {0};
    int count;

    pos[0] = 0x0305;
    pos[1] = 0x0407;
    count = mrw_model_gate_probe_writes(2, 1, 0x3, pos, slot, mode, data);
    expect_int("uniform count", count, 1);
    expect_int("uniform slot", slot[0], 17);
    expect_int("uniform mode", mode[0], 2);
    expect_int("uniform data", data[0], 0x0305);

    count = mrw_model_gate_probe_writes(2, 0, 0x2, pos, slot, mode, data);
    expect_int("lane 1 count", count, 1);
    expect_int("lane 1 slot", slot[0], 49);
    expect_int("lane 1 mode", mode[0], 0);
    expect_int("lane 1 data", data[0], 0x0407);

    dflt[0] = 0x0400;
    dflt[1] = 0x0400;
    count = mrw_model_gate_final_writes(2, 0x1, pos, dflt, slot, data);
    expect_int("final count", count, 2);
    expect_int("final lane 0", data[0], 0x0305);
    expect_int("final lane 1 default", data[1], 0x0400);
    expect_int("final lane 1 slot", slot[1], 49);

    /* pattern {0xAA, 0x55}, DQ 1 and 9 inverted by bit 1 of 0x02 */
    expect_int("rdqcal dq1 beat0", mrw_model_rdqcal_expected(0x55, 0xAA, 0x02, 0, 1), 0xAA);
    expect_int("rdqcal dq9 beat1", mrw_model_rdqcal_expected(0x55, 0xAA, 0x02, 1, 9), 0x55);
    expect_int("rdqcal dq0 beat1", mrw_model_rdqcal_expected(0x55, 0xAA, 0x02, 1, 0), 0xAA);
    checks++;
    if (mrw_model_true_center(20, 45) != 32.5) {
        failures++;
        printf("FAIL true centre of 20..45\n");
    }
}

/* Oscillator check and conversion, lane steps, votes and lane operations (Drift tracking) */
#define TRACK_WR_DQ 8
#define TRACK_GATE 17
#define TRACK_WR_OFS 19
#define TRACK_GATE_OFS 20
#define TRACK_OSC_BASE 24

static void test_track(void)
{
    int info[MRW_TRACK_INFO_COUNT];
    int mask;
    int base;
    long long t;

    mrw_model_build(2, 2, 64, 4);

    /* K = 2^20: E(3600) = 74565, E(3500) = 76695, -2130 + 128 rounds down to -8 taps */
    expect_int("n 3600 accepted", mrw_model_track_convert(0x100000, 3600, 0x8000 | 3500, 100, info), 0);
    expect_int("E(n)", info[MRW_TRACK_EN], 74565);
    expect_int("E(b)", info[MRW_TRACK_EB], 76695);
    expect_int("desired -8", info[MRW_TRACK_DESIRED], -8);
    expect_int("n 3400 accepted", mrw_model_track_convert(0x100000, 3400, 0x8000 | 3500, 100, info), 0);
    expect_int("desired +9", info[MRW_TRACK_DESIRED], 9);
    expect_int("n 3601 rejected", mrw_model_track_convert(0x100000, 3601, 0x8000 | 3500, 100, info), 1);
    expect_int("n 3399 rejected", mrw_model_track_convert(0x100000, 3399, 0x8000 | 3500, 100, info), 1);
    expect_int("n 0 rejected", mrw_model_track_convert(0x100000, 0, 0x8000 | 3500, 0x7FFF, info), 1);
    expect_int("b 0 rejected", mrw_model_track_convert(0x100000, 5, 0x8000, 0x7FFF, info), 1);
    expect_int("invalid baseline", mrw_model_track_convert(0x100000, 3500, 3500, 100, info), 1);

    /* halves: K = 1 gives E(1) = 256 and E(2) = 128, so +0.5 tap rounds up, -0.5 tap to 0 */
    mrw_model_track_convert(1, 1, 0x8002, 10, info);
    expect_int("+0.5 tap", info[MRW_TRACK_DESIRED], 1);
    mrw_model_track_convert(1, 2, 0x8001, 10, info);
    expect_int("-0.5 tap", info[MRW_TRACK_DESIRED], 0);

    /* lane steps from the offsets: desired -8 with offsets 0 and -5 */
    mrw_model_track_config(0x02001000, 0x100000, 100);
    mrw_model_track_set_word(1, TRACK_OSC_BASE, 0x8000 | 3500);
    mrw_model_track_set_word(1, TRACK_WR_OFS, 0);
    mrw_model_track_set_word(1, 32 + TRACK_WR_OFS, 0xFFFB);
    mrw_model_track_set_word(1, TRACK_WR_DQ + 3, 0x0002);
    mask = mrw_model_track_read(1, 3600 & 0xFF, 0x80 | (3600 >> 8), info);
    expect_int("lanes with a step", mask, 3);
    expect_int("lane 0 step", mrw_model_track_pending(1, 0, 0), -4);
    expect_int("lane 1 step", mrw_model_track_pending(1, 1, 0), -3);
    expect_int("lane 0 applied", mrw_model_track_apply(1, 0, 0, 10), -4);
    expect_int("lane 0 bit 3 saturates at 0", mrw_model_track_word(1, TRACK_WR_DQ + 3), 0);
    expect_int("lane 0 bit 0 moved", mrw_model_track_word(1, TRACK_WR_DQ), 0);
    expect_int("lane 0 offset", mrw_model_track_word(1, TRACK_WR_OFS), 0xFFFC);
    expect_int("saturation flag", mrw_model_track_flags(), 2);
    expect_int("nothing left on lane 0", mrw_model_track_apply(1, 0, 0, 11), 0);
    mrw_model_track_start(1);
    expect_int("start drops lane 1", mrw_model_track_pending(1, 1, 0), 0);
    /* the next read makes up the rest: -8 - (-4) */
    mrw_model_track_read(1, 3600 & 0xFF, 3600 >> 8, info);
    expect_int("lane 0 rest", mrw_model_track_pending(1, 0, 0), -4);
    expect_int("lane 1 rest", mrw_model_track_pending(1, 1, 0), -3);
    expect_int("reject", mrw_model_track_read(1, 0, 0, info), -1);
    expect_int("reject flag", mrw_model_track_flags() & 1, 1);

    /* votes: seven late, one early, two late reach +8; lane 1 of channel 0 is bit 1 */
    mrw_model_build(2, 2, 64, 4);
    base = 0x0205;
    mrw_model_track_set_word(0, 32 + TRACK_GATE, base);
    for (t = 0; t < 7; t++)
        expect_int("no step below 8", mrw_model_track_gate_cycle(t, 1, 0, 0x2), 0);
    mrw_model_track_gate_cycle(7, 1, 0x2, 0);
    mrw_model_track_gate_cycle(8, 1, 0x2, 0x2);
    expect_int("both cancel", mrw_model_track_vote(0, 1), 6);
    mrw_model_track_gate_cycle(9, 1, 0, 0x2);
    expect_int("step at +8", mrw_model_track_gate_cycle(10, 1, 0, 0x2), 0x2);
    expect_int("pending +1", mrw_model_track_pending(0, 1, 1), 1);
    expect_int("pending from the next cycle", (int)mrw_model_track_gate_since(0, 1), 11);
    mrw_model_track_gate_cycle(11, 1, 0x2, 0);
    expect_int("samples ignored while pending", mrw_model_track_vote(0, 1), 0);
    expect_int("gate applied", mrw_model_track_apply(0, 1, 1, 100), 1);
    expect_int("gate word", mrw_model_track_word(0, 32 + TRACK_GATE), 0x0206);
    expect_int("gate offset", mrw_model_track_word(0, 32 + TRACK_GATE_OFS), 1);
    mrw_model_track_gate_cycle(164, 1, 0, 0x2);
    expect_int("settle through 64 cycles", mrw_model_track_vote(0, 1), 0);
    mrw_model_track_gate_cycle(165, 1, 0, 0x2);
    expect_int("counted after the settle", mrw_model_track_vote(0, 1), 1);
    mrw_model_track_gate_cycle(166, 0, 0, 0x2);
    expect_int("stopped loop holds no vote", mrw_model_track_vote(0, 1), 0);

    /* gate steps during a job: lane 1 of channel 0 (bit 1) and lane 0 of channel 1 (bit 2)
       reach +8 in cycle 19 and are pending from 20 */
    mrw_model_track_stop(1, 1);
    for (t = 12; t < 20; t++)
        mrw_model_track_gate_cycle(t, 1, 0, 0x6);
    expect_int("job step not yet pending", mrw_model_track_job_pick(19, 3, 0, 0, 0, 0), -1);
    expect_int("job step lowest channel", mrw_model_track_job_pick(20, 3, 0, 0, 0, 0), 1);
    expect_int("job offer in a", mrw_model_track_job_pick(20, 3, 1, 0, 0, 0), 2);
    expect_int("job offer in a + 1", mrw_model_track_job_pick(20, 3, 0, 1, 0, 0), 2);
    expect_int("job owed in a - 1", mrw_model_track_job_pick(20, 3, 0, 0, 1, 0), 2);
    expect_int("job owed in a", mrw_model_track_job_pick(20, 3, 0, 0, 0, 1), 2);
    expect_int("job other channel out", mrw_model_track_job_pick(20, 3, 2, 2, 2, 2), 1);
    expect_int("job both held", mrw_model_track_job_pick(20, 3, 1, 2, 0, 0), -1);
    expect_int("job not handed over", mrw_model_track_job_pick(20, 2, 0, 0, 0, 0), 2);
    mrw_model_build(2, 2, 64, 4);
}

/* Runs every check; called by the simulator's selftest top or by main below */
int mrw_model_selftest(void)
{
    failures = 0;
    checks = 0;
    test_secded();
    test_registers();
    test_eye();
    test_rescan();
    test_counted();
    test_band();
    test_grid();
    test_fifo();
    test_gate();
    test_job_ca();
    test_job_wl_gate();
    test_job_wl_first();
    test_job_write();
    test_job_wide();
    test_job_2d();
    test_job_osc();
    test_restore();
    test_chan();
    test_rsp();
    test_track();
    mrw_model_build(2, 2, 64, 4);
    printf("%d checks, %d failed\n", checks, failures);
    printf(failures ? "SELFTEST FAILED\n" : "SELFTEST PASSED\n");
    return failures;
}

#ifdef MRW_MODEL_SELFTEST_MAIN
int main(void) { return mrw_model_selftest() ? 1 : 0; }
#endif

#include "mrw_model.h"

#include <stdio.h>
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
    expect_int("IRQ_ENABLE RSP_ERR and DELTA_SAT", rdata, 0xFF);

    /* second per-set-point block, set point 2 at 0x160 */
    mrw_model_reg_read(0x160, &rdata);
    expect_int("SCAN_CFG reset", rdata, 0x20);
    mrw_model_reg_read(0x164, &rdata);
    expect_int("RD_VREF_CFG reset", rdata, 0x00060820);
    mrw_model_reg_read(0x168, &rdata);
    expect_int("WR_VREF_CFG reset", rdata, 0x00060810);
    mrw_model_reg_read(0x16C, &rdata);
    expect_int("OSC_CFG reset", rdata, 0x100);
    expect_int("SCAN_CFG write", mrw_model_reg_write(0x160, -1, 0xF), 0);
    mrw_model_reg_read(0x160, &rdata);
    expect_int("SCAN_CFG fields", rdata, 0x000300FF);
    mrw_model_reg_write(0x164, -1, 0xF);
    mrw_model_reg_read(0x164, &rdata);
    expect_int("RD_VREF_CFG fields", rdata, 0x000F7F7F);
    mrw_model_reg_write(0x16C, -1, 0xF);
    mrw_model_reg_read(0x16C, &rdata);
    expect_int("OSC_CFG fields", rdata, 0x7FFF);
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
                if (fn(u, linear(pos[u], taps), command))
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
     * Coarse 0..56 passes at 24, 32, 40 (k 3 to 5), unit 1 has no run.
     * Left scan 17..27 (11 probes): lowest x with x..x+3 passing is 20.
     * Right scan 37..47: highest x in 40..47 with x-3..x passing is 45.
     * Centre floor(65 / 2) = 32, word 0x0020. 8 + 11 + 11 = 30 probes.
     */
    mrw_model_eye_begin(2, 0x3, 0x0000, 8, 8, 4, 1);
    found = run_search(64, 1, pass_case_a, center);
    expect_int("A found", found, 0x1);
    expect_int("A centre", center[0], 0x0020);
    expect_int("A probes", probe_count, 30);
    for (i = 0; i < 8; i++) {
        expect_int("A coarse mask", probes[i].mask, 0x3);
        expect_int("A coarse uniform", probes[i].uniform, 1);
        expect_int("A coarse position", probes[i].pos0, 8 * i);
    }
    for (i = 0; i < 11; i++) {
        expect_int("A left mask", probes[8 + i].mask, 0x1);
        expect_int("A left uniform", probes[8 + i].uniform, 0);
        expect_int("A left position", probes[8 + i].pos0, 17 + i);
        expect_int("A right position", probes[19 + i].pos0, 37 + i);
    }

    /*
     * Case B, T 64, R0 word 0x0130 = 112, S 16, N 6, F 20, P 3, command 1 of 3 inverted.
     * Coarse 112..192 passes at 128, 144, 160, a run of 3 against ceil(20 / 16) = 2.
     * Left scan 113..147: x = 125 is the lowest with 125..144 passing.
     * Right scan 141..175: x = 170 is the highest with 151..170 passing.
     * Centre floor(295 / 2) = 147 = 2 UI + 19 taps, word 0x0213. 6 + 35 + 35 probes.
     */
    mrw_model_eye_begin(16, 0x1, 0x0130, 16, 6, 20, 3);
    found = run_search(64, 3, pass_case_b, center);
    expect_int("B found", found, 0x1);
    expect_int("B centre", center[0], 0x0213);
    expect_int("B probes", probe_count, 76);
    expect_int("B first left", probes[6].pos0, 113);
    expect_int("B first right", probes[41].pos0, 141);

    /*
     * Case C, T 64, R0 0, S 4, N 10, F 8, P 1, so a run needs 2 points.
     * Coarse passes k 1, 2 (4, 8), 5 (20), 7, 8 (28, 32). Runs of 2 tie, the lower wins.
     * Left scan 1..11: x = 3 (3..10 pass). Right scan 1..11: x = 10 (3..10 pass).
     * Centre floor(13 / 2) = 6.
     */
    mrw_model_eye_begin(1, 0x1, 0x0000, 4, 10, 8, 1);
    found = run_search(64, 1, pass_case_c, center);
    expect_int("C found", found, 0x1);
    expect_int("C centre", center[0], 0x0006);
    expect_int("C probes", probe_count, 10 + 11 + 11);

    /*
     * Case D, T 64, R0 0, S 8, N 8, F 2, P 1.
     * Unit 0: coarse passes k 0, 1, so k1 = 0 and the left scan is -7..1. Its positions
     * below 0 are left out of the mask. Left edge 0, right scan 7..15 gives 12, centre 6.
     * Unit 1: coarse passes 32..56 (k 4 to 7), left scan 25..33 gives 30, right scan
     * 55..63 gives 60, centre 45.
     * Every left probe holds unit 1, so all 9 are issued, the first 7 with mask 0x2.
     */
    mrw_model_eye_begin(2, 0x3, 0x0000, 8, 8, 2, 1);
    found = run_search(64, 1, pass_case_d, center);
    expect_int("D found", found, 0x3);
    expect_int("D centre 0", center[0], 6);
    expect_int("D centre 1", center[1], 45);
    expect_int("D probes", probe_count, 8 + 9 + 9);
    expect_int("D left probe 0 mask", probes[8].mask, 0x2);
    expect_int("D left probe 6 mask", probes[14].mask, 0x2);
    expect_int("D left probe 7 mask", probes[15].mask, 0x3);

    /* Case D with unit 0 alone: the 7 probes below 0 are not issued, 8 + 2 + 9 */
    mrw_model_eye_begin(2, 0x1, 0x0000, 8, 8, 2, 1);
    found = run_search(64, 1, pass_case_d, center);
    expect_int("D0 found", found, 0x1);
    expect_int("D0 centre", center[0], 6);
    expect_int("D0 probes", probe_count, 8 + 2 + 9);
    expect_int("D0 first left", probes[8].pos0, 0);

    /*
     * Case H, F = 0: T 64, R0 0, S 8, N 4, P 1, unit 0 passes 0 to 12 (pass_case_d).
     * Coarse 0, 8, 16, 24 passes k 0 and 1, a run of 2 against max(1, 0) = 1.
     * Left scan has S + F - 1 = 7 positions, -7..-1, none probed, so the left edge
     * stays c_k1 = 0. Right scan 9..15 (7 probes), the highest passing position is 12.
     * An edge is read as a passing position, a run of max(1, F) taps.
     * Centre floor((0 + 12) / 2) = 6. 4 + 0 + 7 = 11 probes.
     */
    mrw_model_eye_begin(1, 0x1, 0x0000, 8, 4, 0, 1);
    found = run_search(64, 1, pass_case_d, center);
    expect_int("H found", found, 0x1);
    expect_int("H centre", center[0], 6);
    expect_int("H probes", probe_count, 11);
    expect_int("H first right", probes[4].pos0, 9);

    /* Case E: no passes, only the 3 coarse probes, nothing found */
    mrw_model_eye_begin(4, 0xF, 0x0000, 8, 3, 4, 1);
    found = run_search(64, 1, pass_none, center);
    expect_int("E found", found, 0);
    expect_int("E probes", probe_count, 3);

    /*
     * Case G, T 100: R0 word 0x0150 = 1 UI + 80 taps = 180, S 100, N 4, F 1.
     * Unit 0 passes 250 to 330: coarse 180, 280, 380, 480 passes only 280 (k 1).
     * Left scan 181..280, lowest pass 250. Right scan 280..379, highest pass 330.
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
        expect_int("G probes", probes_seen, 4 + 100 + 100);
    }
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

int main(void)
{
    test_secded();
    test_registers();
    test_eye();
    test_gate();
    printf("%d checks, %d failed\n", checks, failures);
    printf(failures ? "SELFTEST FAILED\n" : "SELFTEST PASSED\n");
    return failures ? 1 : 0;
}

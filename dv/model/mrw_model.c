#include "mrw_model_int.h"

#include <stdio.h>
#include <string.h>

mrw_build_t mrw_build = {2, 2, 64, 4};

/* ------------------------------------------------------------------ */
/* SECDED                                                             */
/* ------------------------------------------------------------------ */

static const int data_position[16] = {3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, 18, 19, 20, 21};

#define CW_BITS 22
#define CW_MASK ((1 << CW_BITS) - 1)

static int bit_of(int value, int index) { return (value >> index) & 1; }

int mrw_model_secded_encode(int data)
{
    int codeword = 0;
    int i;
    int k;
    int parity = 0;

    for (i = 0; i < 16; i++)
        codeword |= bit_of(data, i) << data_position[i];

    for (k = 0; k < 5; k++) {
        int check = 0;
        for (i = 1; i <= 21; i++)
            if ((i >> k) & 1)
                check ^= bit_of(codeword, i);
        codeword |= check << (1 << k);
    }

    for (i = 1; i <= 21; i++)
        parity ^= bit_of(codeword, i);
    return codeword | parity;
}

static int extract_data(int codeword)
{
    int data = 0;
    int i;
    for (i = 0; i < 16; i++)
        data |= bit_of(codeword, data_position[i]) << i;
    return data;
}

int mrw_model_secded_decode(int codeword, int *data)
{
    int syndrome = 0;
    int parity = 0;
    int i;

    codeword &= CW_MASK;
    for (i = 1; i <= 21; i++)
        if (bit_of(codeword, i))
            syndrome ^= i;
    for (i = 0; i < CW_BITS; i++)
        parity ^= bit_of(codeword, i);

    if (syndrome == 0 && parity == 0) {
        *data = extract_data(codeword);
        return 0;
    }
    if (parity == 1 && syndrome == 0) {
        *data = extract_data(codeword);
        return 1;
    }
    if (parity == 1 && syndrome <= 21) {
        *data = extract_data(codeword ^ (1 << syndrome));
        return 1;
    }
    *data = extract_data(codeword);
    return 2;
}

/* ------------------------------------------------------------------ */
/* SLOT MAP AND KINDS                                                 */
/* ------------------------------------------------------------------ */

typedef struct {
    const char *name;
    int reset_value;
} mrw_kind_t;

static const mrw_kind_t kind_table[NUM_KINDS] = {
    {"CA_DLY", 0x0100},  {"CA_VREF", 0x0028}, {"WR_VREF", 0x0028}, {"OSC_BASE", 0x0000},
    {"WL_DQS", 0x0100},  {"GATE", 0x0400},    {"RD_VREF", 0x0040}, {"RD_DQ", 0x0010},
    {"WR_DQ", 0x0010},   {"WR_OFS", 0x0000},  {"GATE_OFS", 0x0000},
};

/* Kind of each offset inside a lane block, and whether it exists in lane 0 only */
typedef struct {
    int kind;
    int lane0_only;
} mrw_slot_t;

static const mrw_slot_t lane_slot_table[SLOTS_PER_LANE] = {
    {7, 0},  {7, 0},  {7, 0},  {7, 0},  {7, 0},  {7, 0},  {7, 0},  {7, 0},
    {8, 0},  {8, 0},  {8, 0},  {8, 0},  {8, 0},  {8, 0},  {8, 0},  {8, 0},
    {4, 0},  {5, 0},  {6, 0},  {9, 0},  {10, 0}, {0, 1},  {1, 1},  {2, 1},
    {3, 1},  {KIND_NONE, 0}, {KIND_NONE, 0}, {KIND_NONE, 0},
    {KIND_NONE, 0}, {KIND_NONE, 0}, {KIND_NONE, 0}, {KIND_NONE, 0},
};

int mrw_slot_kind(int slot)
{
    const mrw_slot_t *entry;
    if (slot < 0 || slot >= SLOTS_PER_LANE * mrw_build.lanes)
        return KIND_NONE;
    entry = &lane_slot_table[slot % SLOTS_PER_LANE];
    if (entry->lane0_only && slot >= SLOTS_PER_LANE)
        return KIND_NONE;
    return entry->kind;
}

int mrw_kind_reset(int kind) { return kind >= 0 && kind < NUM_KINDS ? kind_table[kind].reset_value : 0; }

int mrw_split_word(int linear)
{
    int ui = linear / mrw_build.taps;
    int tap = linear % mrw_build.taps;
    return ((ui & 0xFF) << 8) | (tap & 0xFF);
}

int mrw_linear(int word) { return ((word >> 8) & 0xFF) * mrw_build.taps + (word & 0xFF); }

/* ------------------------------------------------------------------ */
/* REGISTERS                                                          */
/* ------------------------------------------------------------------ */

enum {
    REG_ID,
    REG_PARAM,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_COMMAND,
    REG_FAULT_INFO,
    REG_SP_VALID,
    REG_TRAIN_STATUS,
    REG_SBE_COUNT,
    REG_PHYUPD_TIMEOUTS,
    REG_SCRUB_CFG,
    NUM_REGS
};

typedef struct {
    const char *name;
    int offset;
    int access;
    unsigned wmask; /* bits a write changes; 0 for RO and WO */
    unsigned reset;
} mrw_reg_t;

/* PARAM and SP_VALID depend on the build and are filled in at reset */
static mrw_reg_t reg_table[NUM_REGS] = {
    {"ID", 0x000, MRW_ACC_RO, 0, 0x4D525701u},
    {"PARAM", 0x004, MRW_ACC_RO, 0, 0},
    {"CTRL", 0x008, MRW_ACC_RW, 0x7, 0},
    {"STATUS", 0x00C, MRW_ACC_RO, 0, 0x1},
    {"IRQ_STATUS", 0x010, MRW_ACC_W1C, 0x1FF, 0},
    {"IRQ_ENABLE", 0x014, MRW_ACC_RW, 0x1FF, 0},
    {"COMMAND", 0x018, MRW_ACC_WO, 0, 0},
    {"FAULT_INFO", 0x01C, MRW_ACC_RO, 0, 0},
    {"SP_VALID", 0x020, MRW_ACC_W1C, 0, 0},
    {"TRAIN_STATUS", 0x024, MRW_ACC_RO, 0, 0},
    {"SBE_COUNT", 0x028, MRW_ACC_RO_WC, 0, 0},
    {"PHYUPD_TIMEOUTS", 0x02C, MRW_ACC_RO_WC, 0, 0},
    {"SCRUB_CFG", 0x030, MRW_ACC_RW, 0xFFFF, 0x0100},
};

enum {
    FSP_RATE,
    FSP_TRAIN_CFG,
    FSP_EYE_CFG,
    FSP_GATE_CFG,
    FSP_STEP_LIMIT,
    FSP_UPD_CFG,
    FSP_TRACK_CFG,
    FSP_OSC_K,
    FSP_SCAN_CFG,
    FSP_RD_VREF_CFG,
    FSP_WR_VREF_CFG,
    FSP_OSC_CFG,
    NUM_FSP_REGS
};

/* The first eight sit in the block at 0x040, the rest in the block at 0x140 */
#define FSP_FIRST_BLOCK 8

static const mrw_reg_t fsp_reg_table[NUM_FSP_REGS] = {
    {"RATE", 0x00, MRW_ACC_RW, 0x00001FFFu, 4266},
    {"TRAIN_CFG", 0x04, MRW_ACC_RW, 0x00FF07FFu, 0x000803FFu},
    {"EYE_CFG", 0x08, MRW_ACC_RW, 0x0000FFFFu, 0x00000408u},
    {"GATE_CFG", 0x0C, MRW_ACC_RW, 0x00FFFFFFu, 0x00080000u},
    {"STEP_LIMIT", 0x10, MRW_ACC_RW, 0x00FFFFFFu, 200000},
    {"UPD_CFG", 0x14, MRW_ACC_RW, 0x00FFFFFFu, 0x00040100u},
    {"TRACK_CFG", 0x18, MRW_ACC_RW, 0xFFFFFFFFu, 0x02001000u},
    {"OSC_K", 0x1C, MRW_ACC_RW, 0x00FFFFFFu, 0x00100000u},
    {"SCAN_CFG", 0x0, MRW_ACC_RW, 0x000300FFu, 0x00000020u},
    {"RD_VREF_CFG", 0x4, MRW_ACC_RW, 0x000F7F7Fu, 0x00060820u},
    {"WR_VREF_CFG", 0x8, MRW_ACC_RW, 0x000F7F7Fu, 0x00060810u},
    {"OSC_CFG", 0xC, MRW_ACC_RW, 0xFFFF7FFFu, 0x04000100u},
};

#define CTRL_LOCK 0x1u
#define PASSES_SHIFT 8
#define PASSES_MASK 0x7u

/* Window bases and strides, byte addresses */
#define FSP_REG_BASE 0x040
#define FSP_REG_STRIDE 0x20
#define FSP_REG2_BASE 0x140
#define FSP_REG2_STRIDE 0x10
#define MRT_BASE 0x200
#define DFLT_BASE 0x300
#define DFLT_FSP_STRIDE 0x40
#define DFLT_KIND_SLOTS 16
#define ACTIVE_BASE 0x1000
#define ACTIVE_CH_STRIDE 0x200
#define SHADOW_BASE 0x4000
#define SHADOW_CH_STRIDE 0x1000
#define SHADOW_FSP_STRIDE 0x200

typedef enum {
    TGT_NONE,
    TGT_REG,
    TGT_FSP_REG,
    TGT_MRT,
    TGT_DFLT,
    TGT_ACTIVE,
    TGT_SHADOW
} target_kind_t;

typedef struct {
    target_kind_t kind;
    int index; /* register, MR entry, kind or slot */
    int fsp;
    int ch;
} target_t;

typedef struct {
    unsigned reg[NUM_REGS];
    unsigned fsp_reg[MAX_FSP][NUM_FSP_REGS];
    int mrt[MRT_ENTRIES];
    int dflt[MAX_FSP][NUM_KINDS];
    int active[MAX_CH][MAX_SLOTS];
    int shadow[MAX_CH][MAX_FSP][MAX_SLOTS]; /* codewords */
} mrw_regs_t;

static mrw_regs_t regs;

static target_t decode_address(int addr)
{
    target_t target = {TGT_NONE, 0, 0, 0};
    int i;

    addr &= 0xFFFF;
    if (addr & 3)
        return target;

    for (i = 0; i < NUM_REGS; i++) {
        if (addr == reg_table[i].offset) {
            target.kind = TGT_REG;
            target.index = i;
            return target;
        }
    }

    if (addr >= FSP_REG_BASE && addr < FSP_REG_BASE + FSP_REG_STRIDE * mrw_build.num_fsp) {
        target.kind = TGT_FSP_REG;
        target.fsp = (addr - FSP_REG_BASE) / FSP_REG_STRIDE;
        target.index = ((addr - FSP_REG_BASE) % FSP_REG_STRIDE) / 4;
        return target;
    }

    if (addr >= FSP_REG2_BASE && addr < FSP_REG2_BASE + FSP_REG2_STRIDE * mrw_build.num_fsp) {
        target.kind = TGT_FSP_REG;
        target.fsp = (addr - FSP_REG2_BASE) / FSP_REG2_STRIDE;
        target.index = FSP_FIRST_BLOCK + ((addr - FSP_REG2_BASE) % FSP_REG2_STRIDE) / 4;
        return target;
    }

    if (addr >= MRT_BASE && addr < MRT_BASE + 4 * MRT_ENTRIES) {
        target.kind = TGT_MRT;
        target.index = (addr - MRT_BASE) / 4;
        return target;
    }

    if (addr >= DFLT_BASE && addr < DFLT_BASE + DFLT_FSP_STRIDE * mrw_build.num_fsp) {
        int kind = ((addr - DFLT_BASE) % DFLT_FSP_STRIDE) / 4;
        if (kind >= NUM_KINDS)
            return target;
        target.kind = TGT_DFLT;
        target.fsp = (addr - DFLT_BASE) / DFLT_FSP_STRIDE;
        target.index = kind;
        return target;
    }

    if (addr >= ACTIVE_BASE && addr < ACTIVE_BASE + ACTIVE_CH_STRIDE * mrw_build.num_ch) {
        int slot = ((addr - ACTIVE_BASE) % ACTIVE_CH_STRIDE) / 4;
        if (mrw_slot_kind(slot) == KIND_NONE)
            return target;
        target.kind = TGT_ACTIVE;
        target.ch = (addr - ACTIVE_BASE) / ACTIVE_CH_STRIDE;
        target.index = slot;
        return target;
    }

    if (addr >= SHADOW_BASE && addr < SHADOW_BASE + SHADOW_CH_STRIDE * mrw_build.num_ch) {
        int offset = (addr - SHADOW_BASE) % SHADOW_CH_STRIDE;
        int fsp = offset / SHADOW_FSP_STRIDE;
        int slot = (offset % SHADOW_FSP_STRIDE) / 4;
        if (fsp >= mrw_build.num_fsp || mrw_slot_kind(slot) == KIND_NONE)
            return target;
        target.kind = TGT_SHADOW;
        target.ch = (addr - SHADOW_BASE) / SHADOW_CH_STRIDE;
        target.fsp = fsp;
        target.index = slot;
        return target;
    }

    return target;
}

void mrw_model_reg_reset(void)
{
    int ch;
    int fsp;
    int slot;
    int i;

    memset(&regs, 0, sizeof(regs));

    reg_table[REG_PARAM].reset = (unsigned)mrw_build.num_ch | ((unsigned)mrw_build.lanes << 8) |
                                 ((unsigned)mrw_build.taps << 16) | ((unsigned)mrw_build.num_fsp << 28);
    reg_table[REG_SP_VALID].wmask = (1u << mrw_build.num_fsp) - 1;
    for (i = 0; i < NUM_REGS; i++)
        regs.reg[i] = reg_table[i].reset;

    for (fsp = 0; fsp < MAX_FSP; fsp++) {
        for (i = 0; i < NUM_FSP_REGS; i++)
            regs.fsp_reg[fsp][i] = fsp_reg_table[i].reset;
        for (i = 0; i < NUM_KINDS; i++)
            regs.dflt[fsp][i] = kind_table[i].reset_value;
    }

    /* Active bank shows the reset values, the sweep leaves shadow encoded the same */
    for (ch = 0; ch < MAX_CH; ch++) {
        for (slot = 0; slot < MAX_SLOTS; slot++) {
            int kind = mrw_slot_kind(slot);
            int value = (kind == KIND_NONE) ? 0 : kind_table[kind].reset_value;
            regs.active[ch][slot] = value;
            for (fsp = 0; fsp < MAX_FSP; fsp++)
                regs.shadow[ch][fsp][slot] = mrw_model_secded_encode(value);
        }
    }
}

int mrw_model_reg_access(int addr)
{
    target_t target = decode_address(addr);
    switch (target.kind) {
    case TGT_REG:
        return reg_table[target.index].access;
    case TGT_FSP_REG:
        return fsp_reg_table[target.index].access;
    case TGT_MRT:
    case TGT_DFLT:
        return MRW_ACC_TABLE;
    case TGT_ACTIVE:
        return MRW_ACC_ACTIVE;
    case TGT_SHADOW:
        return MRW_ACC_SHADOW;
    default:
        return MRW_ACC_UNMAPPED;
    }
}

static int write_register(int index, unsigned wdata)
{
    const mrw_reg_t *reg = &reg_table[index];
    unsigned *value = &regs.reg[index];

    switch (reg->access) {
    case MRW_ACC_RO:
        return 1;
    case MRW_ACC_WO:
        /* FAULT_CLEAR with no fault latched has no visible effect */
        return 0;
    case MRW_ACC_W1C:
        *value &= ~(wdata & reg->wmask);
        return 0;
    case MRW_ACC_RO_WC:
        *value = 0;
        return 0;
    default:
        break;
    }

    if (index == REG_CTRL) {
        unsigned lock = (*value | wdata) & CTRL_LOCK;
        *value = lock | (wdata & reg->wmask & ~CTRL_LOCK);
        return 0;
    }
    *value = wdata & reg->wmask;
    return 0;
}

int mrw_model_reg_write(int addr, int wdata, int strb)
{
    target_t target = decode_address(addr);
    unsigned data = (unsigned)wdata;

    if (target.kind == TGT_NONE || (strb & 0xF) != 0xF)
        return 1;

    switch (target.kind) {
    case TGT_REG:
        return write_register(target.index, data);
    case TGT_FSP_REG:
        if (target.index == FSP_TRAIN_CFG) {
            unsigned passes = (data >> PASSES_SHIFT) & PASSES_MASK;
            if (passes == 0 || (passes & 1) == 0)
                return 1;
        }
        regs.fsp_reg[target.fsp][target.index] = data & fsp_reg_table[target.index].wmask;
        return 0;
    case TGT_MRT:
        regs.mrt[target.index] = wdata & 0xFFFF;
        return 0;
    case TGT_DFLT:
        if (regs.reg[REG_CTRL] & CTRL_LOCK)
            return 1;
        regs.dflt[target.fsp][target.index] = wdata & 0xFFFF;
        return 0;
    case TGT_ACTIVE:
        return 1;
    case TGT_SHADOW:
        regs.shadow[target.ch][target.fsp][target.index] = mrw_model_secded_encode(wdata & 0xFFFF);
        return 0;
    default:
        return 1;
    }
}

int mrw_model_reg_read(int addr, int *rdata)
{
    target_t target = decode_address(addr);
    int data = 0;

    *rdata = 0;
    switch (target.kind) {
    case TGT_REG:
        if (reg_table[target.index].access != MRW_ACC_WO)
            *rdata = (int)regs.reg[target.index];
        return 0;
    case TGT_FSP_REG:
        *rdata = (int)regs.fsp_reg[target.fsp][target.index];
        return 0;
    case TGT_MRT:
        *rdata = regs.mrt[target.index];
        return 0;
    case TGT_DFLT:
        *rdata = regs.dflt[target.fsp][target.index];
        return 0;
    case TGT_ACTIVE:
        *rdata = regs.active[target.ch][target.index];
        return 0;
    case TGT_SHADOW:
        if (mrw_model_secded_decode(regs.shadow[target.ch][target.fsp][target.index], &data) == 2) {
            *rdata = data;
            return 1;
        }
        *rdata = data;
        return 0;
    default:
        return 1;
    }
}

/* Configuration, MR table and default row of set point fsp, as a training job reads them */
void mrw_regs_job_config(int fsp, int *cfg, int *mrt, int *dflt)
{
    int i;
    for (i = 0; i < MRW_CFG_COUNT; i++)
        cfg[i] = (int)regs.fsp_reg[fsp][i];
    for (i = 0; i < MRT_ENTRIES; i++)
        mrt[i] = regs.mrt[i];
    for (i = 0; i < NUM_KINDS; i++)
        dflt[i] = regs.dflt[fsp][i];
}

/* ------------------------------------------------------------------ */
/* BUILD                                                              */
/* ------------------------------------------------------------------ */

void mrw_model_build(int num_ch, int lanes, int taps, int num_fsp)
{
    mrw_build.num_ch = num_ch < 1 ? 1 : (num_ch > MAX_CH ? MAX_CH : num_ch);
    mrw_build.lanes = lanes < 1 ? 1 : (lanes > MAX_LANES ? MAX_LANES : lanes);
    mrw_build.taps = taps < 1 ? 1 : (taps > 256 ? 256 : taps);
    mrw_build.num_fsp = num_fsp < 1 ? 1 : (num_fsp > MAX_FSP ? MAX_FSP : num_fsp);
    mrw_model_reg_reset();
    mrw_eye_clear_all();
    mrw_model_track_reset();
}

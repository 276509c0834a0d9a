#ifndef MRW_REGS_H
#define MRW_REGS_H

/* Byte offsets from the block's APB base. Every register is 32 bits. */

/* ID, RO */
#define MRW_ID                      0x000U
#define MRW_ID_VALUE                0x4D525701U

/* PARAM, RO */
#define MRW_PARAM                   0x004U
#define MRW_PARAM_NUM_CH_SHIFT      0U
#define MRW_PARAM_NUM_CH_MASK       0x000000FFU
#define MRW_PARAM_LANES_SHIFT       8U
#define MRW_PARAM_LANES_MASK        0x0000FF00U
#define MRW_PARAM_TAPS_SHIFT        16U
#define MRW_PARAM_TAPS_MASK         0x01FF0000U
#define MRW_PARAM_NUM_FSP_SHIFT     28U
#define MRW_PARAM_NUM_FSP_MASK      0xF0000000U

/* CTRL, RW; LOCK is write-1-to-set and only reset clears it */
#define MRW_CTRL                    0x008U
#define MRW_CTRL_LOCK               (1U << 0)
#define MRW_CTRL_TRACK_EN           (1U << 1)
#define MRW_CTRL_GATE_TRACK_EN      (1U << 2)

/* STATUS, RO */
#define MRW_STATUS                  0x00CU
#define MRW_STATUS_INIT_DONE        (1U << 0)
#define MRW_STATUS_FAULT            (1U << 1)
#define MRW_STATUS_HS_BUSY          (1U << 2)
#define MRW_STATUS_TRAINING         (1U << 3)
#define MRW_STATUS_ACTIVE_FSP_SHIFT 8U
#define MRW_STATUS_ACTIVE_FSP_MASK  0x00000700U
#define MRW_STATUS_DFI_COMPLETE     (1U << 11)

/* IRQ_STATUS, W1C; IRQ_ENABLE, RW; same bits */
#define MRW_IRQ_STATUS              0x010U
#define MRW_IRQ_ENABLE              0x014U
#define MRW_IRQ_FAULT               (1U << 0)
#define MRW_IRQ_TRAIN_DONE          (1U << 1)
#define MRW_IRQ_TRAIN_ERR           (1U << 2)
#define MRW_IRQ_FREQ_ERR            (1U << 3)
#define MRW_IRQ_PHYUPD_TIMEOUT      (1U << 4)
#define MRW_IRQ_SBE                 (1U << 5)
#define MRW_IRQ_RSP_ERR             (1U << 6)
#define MRW_IRQ_DELTA_SAT           (1U << 7)
#define MRW_IRQ_OSC_REJECT          (1U << 8)
#define MRW_IRQ_ALL                 0x000001FFU

/* COMMAND, WO, reads 0 */
#define MRW_COMMAND                 0x018U
#define MRW_COMMAND_FAULT_CLEAR     (1U << 0)

/* FAULT_INFO, RO, first fault since the last clear */
#define MRW_FAULT_INFO              0x01CU
#define MRW_FAULT_INFO_CAUSE_SHIFT  0U
#define MRW_FAULT_INFO_CAUSE_MASK   0x00000007U
#define MRW_FAULT_INFO_FSP_SHIFT    4U
#define MRW_FAULT_INFO_FSP_MASK     0x00000070U
#define MRW_FAULT_INFO_CH_SHIFT     8U
#define MRW_FAULT_INFO_CH_MASK      0x00000300U
#define MRW_FAULT_INFO_INDEX_SHIFT  16U
#define MRW_FAULT_INFO_INDEX_MASK   0x007F0000U

#define MRW_CAUSE_NONE              0U
#define MRW_CAUSE_LOCKSTEP          1U
#define MRW_CAUSE_SHADOW            2U
#define MRW_CAUSE_ACTIVE            3U
#define MRW_CAUSE_DEFAULT           4U
#define MRW_CAUSE_MRT               5U

/* SP_VALID, W1C, bit f for set point f */
#define MRW_SP_VALID                0x020U
#define MRW_SP_VALID_BIT(f)         (1U << (f))

/* TRAIN_STATUS, RO, updated when a training job ends */
#define MRW_TRAIN_STATUS                   0x024U
#define MRW_TRAIN_STATUS_STEP_ERR_SHIFT    0U
#define MRW_TRAIN_STATUS_STEP_ERR_MASK     0x000000FFU
#define MRW_TRAIN_STATUS_TIMEOUT           (1U << 8)
#define MRW_TRAIN_STATUS_TIMEOUT_CH_SHIFT  9U
#define MRW_TRAIN_STATUS_TIMEOUT_CH_MASK   0x00000600U
#define MRW_TRAIN_STATUS_FSP_SHIFT         12U
#define MRW_TRAIN_STATUS_FSP_MASK          0x00007000U

/* SBE_COUNT, saturating counters of corrected words; any write clears all four */
#define MRW_SBE_COUNT               0x028U
#define MRW_SBE_SHADOW_SHIFT        0U
#define MRW_SBE_SHADOW_MASK         0x000000FFU
#define MRW_SBE_ACTIVE_SHIFT        8U
#define MRW_SBE_ACTIVE_MASK         0x0000FF00U
#define MRW_SBE_DEFAULT_SHIFT       16U
#define MRW_SBE_DEFAULT_MASK        0x00FF0000U
#define MRW_SBE_MRT_SHIFT           24U
#define MRW_SBE_MRT_MASK            0xFF000000U

/* PHYUPD_TIMEOUTS, saturating; any write clears it */
#define MRW_PHYUPD_TIMEOUTS         0x02CU
#define MRW_PHYUPD_TIMEOUTS_MASK    0x0000FFFFU

/* SCRUB_CFG, RW; cycles between scrub steps, 0 stops the scrubbers */
#define MRW_SCRUB_CFG               0x030U
#define MRW_SCRUB_CFG_INTERVAL_MASK 0x0000FFFFU
#define MRW_SCRUB_CFG_RESET         0x00000100U

/* Per-set-point block, eight RW registers for set point f */
#define MRW_FSP_BASE                0x040U
#define MRW_FSP_STRIDE              0x020U
#define MRW_FSP_REG(f, reg)         (MRW_FSP_BASE + MRW_FSP_STRIDE * (unsigned)(f) + (reg))

#define MRW_FSP_RATE                0x00U
#define MRW_FSP_RATE_MASK           0x00001FFFU

/* PASSES must be odd; an even or zero value gets PSLVERR */
#define MRW_FSP_TRAIN_CFG           0x04U
#define MRW_TRAIN_CFG_STEP_EN_SHIFT 0U
#define MRW_TRAIN_CFG_STEP_EN_MASK  0x000000FFU
#define MRW_TRAIN_CFG_PASSES_SHIFT  8U
#define MRW_TRAIN_CFG_PASSES_MASK   0x00000700U
#define MRW_TRAIN_CFG_SETTLE_SHIFT  16U
#define MRW_TRAIN_CFG_SETTLE_MASK   0x00FF0000U

#define MRW_FSP_EYE_CFG                0x08U
#define MRW_EYE_CFG_COARSE_STEP_SHIFT  0U
#define MRW_EYE_CFG_COARSE_STEP_MASK   0x000000FFU
#define MRW_EYE_CFG_MIN_RUN_SHIFT      8U
#define MRW_EYE_CFG_MIN_RUN_MASK       0x0000FF00U

#define MRW_FSP_GATE_CFG               0x0CU
#define MRW_GATE_CFG_START_SHIFT       0U
#define MRW_GATE_CFG_START_MASK        0x0000FFFFU
#define MRW_GATE_CFG_POINTS_SHIFT      16U
#define MRW_GATE_CFG_POINTS_MASK       0x00FF0000U

#define MRW_FSP_STEP_LIMIT             0x10U
#define MRW_STEP_LIMIT_MASK            0x00FFFFFFU

#define MRW_FSP_UPD_CFG                0x14U
#define MRW_UPD_CFG_TPHYUPD_RESP_SHIFT 0U
#define MRW_UPD_CFG_TPHYUPD_RESP_MASK  0x00000FFFU
#define MRW_UPD_CFG_TCTRLUPD_MAX_SHIFT 12U
#define MRW_UPD_CFG_TCTRLUPD_MAX_MASK  0x00FFF000U

#define MRW_FSP_TRACK_CFG              0x18U
#define MRW_TRACK_CFG_INTERVAL_SHIFT   0U
#define MRW_TRACK_CFG_INTERVAL_MASK    0x0000FFFFU
#define MRW_TRACK_CFG_OSC_RUNTIME_SHIFT 16U
#define MRW_TRACK_CFG_OSC_RUNTIME_MASK 0xFFFF0000U

#define MRW_FSP_OSC_K                  0x1CU
#define MRW_OSC_K_MASK                 0x00FFFFFFU

/* Reset values of the per-set-point block */
#define MRW_FSP_RATE_RESET             4266U
#define MRW_FSP_TRAIN_CFG_RESET        0x000803FFU
#define MRW_FSP_EYE_CFG_RESET          0x00000408U
#define MRW_FSP_GATE_CFG_RESET         0x00080000U
#define MRW_FSP_STEP_LIMIT_RESET       200000U
#define MRW_FSP_UPD_CFG_RESET          0x00040100U
#define MRW_FSP_TRACK_CFG_RESET        0x02001000U
#define MRW_FSP_OSC_K_RESET            0x00100000U

/* Second per-set-point block, four RW registers for set point f */
#define MRW_FSP2_BASE                  0x140U
#define MRW_FSP2_STRIDE                0x010U
#define MRW_FSP2_REG(f, reg)           (MRW_FSP2_BASE + MRW_FSP2_STRIDE * (unsigned)(f) + (reg))

/* PATTERN 0 PRBS7, 1 PRBS15, 2 aggressor-victim; 3 acts as 0 */
#define MRW_FSP_SCAN_CFG               0x0U
#define MRW_SCAN_CFG_POINTS_SHIFT      0U
#define MRW_SCAN_CFG_POINTS_MASK       0x000000FFU
#define MRW_SCAN_CFG_PATTERN_SHIFT     16U
#define MRW_SCAN_CFG_PATTERN_MASK      0x00030000U
#define MRW_PATTERN_PRBS7              0U
#define MRW_PATTERN_PRBS15             1U
#define MRW_PATTERN_AGGRESSOR          2U

/* Coarse Vref grid of a 2D step: START + j * STEP for j = 0 to POINTS - 1 */
#define MRW_FSP_RD_VREF_CFG            0x4U
#define MRW_FSP_WR_VREF_CFG            0x8U
#define MRW_VREF_CFG_START_SHIFT       0U
#define MRW_VREF_CFG_START_MASK        0x0000007FU
#define MRW_VREF_CFG_STEP_SHIFT        8U
#define MRW_VREF_CFG_STEP_MASK         0x00007F00U
#define MRW_VREF_CFG_POINTS_SHIFT      16U
#define MRW_VREF_CFG_POINTS_MASK       0x000F0000U

#define MRW_FSP_OSC_CFG                0xCU
#define MRW_OSC_CFG_WINDOW_MASK        0x00007FFFU
#define MRW_OSC_CFG_GATE_WAIT_SHIFT    16U
#define MRW_OSC_CFG_GATE_WAIT_MASK     0xFFFF0000U

#define MRW_FSP_SCAN_CFG_RESET         0x00000020U
#define MRW_FSP_RD_VREF_CFG_RESET      0x00060820U
#define MRW_FSP_WR_VREF_CFG_RESET      0x00060810U
#define MRW_FSP_OSC_CFG_RESET          0x04000100U

/* Table and window entries carry 16 data bits in [15:0] */
#define MRW_ENTRY_DATA_MASK            0x0000FFFFU

/* MR table, RW, entry {addr[15:8], opcode[7:0]} */
#define MRW_MRT_BASE                   0x200U
#define MRW_MRT_ENTRIES                32U
#define MRW_MRT_ENTRY(i)               (MRW_MRT_BASE + 4U * (unsigned)(i))
#define MRW_MRT_ADDR_SHIFT             8U
#define MRW_MRT_ADDR_MASK              0x0000FF00U
#define MRW_MRT_OPCODE_MASK            0x000000FFU
#define MRW_MRT_VALUE(addr, opcode) \
  ((((unsigned)(addr) & 0xFFU) << MRW_MRT_ADDR_SHIFT) | ((unsigned)(opcode) & 0xFFU))

#define MRW_MRT_CBT_ENTER              0U
#define MRW_MRT_CBT_EXIT               1U
#define MRW_MRT_WL_ENTER               2U
#define MRW_MRT_WL_EXIT                3U
#define MRW_MRT_CA_VREF                4U
#define MRW_MRT_WR_VREF                5U
#define MRW_MRT_RDQCAL_LO              6U
#define MRW_MRT_RDQCAL_HI              7U
#define MRW_MRT_RDQCAL_INV             8U
#define MRW_MRT_OSC_LSB                9U
#define MRW_MRT_OSC_MSB                10U

/* Default table, RW until CTRL.LOCK is set; kinds 11 to 15 are unmapped */
#define MRW_DFLT_BASE                  0x300U
#define MRW_DFLT_STRIDE                0x040U
#define MRW_DFLT_ENTRY(f, kind) \
  (MRW_DFLT_BASE + MRW_DFLT_STRIDE * (unsigned)(f) + 4U * (unsigned)(kind))

#define MRW_KIND_CA_DLY                0U
#define MRW_KIND_CA_VREF               1U
#define MRW_KIND_WR_VREF               2U
#define MRW_KIND_OSC_BASE              3U
#define MRW_KIND_WL_DQS                4U
#define MRW_KIND_GATE                  5U
#define MRW_KIND_RD_VREF               6U
#define MRW_KIND_RD_DQ                 7U
#define MRW_KIND_WR_DQ                 8U
#define MRW_KIND_WR_OFS                9U
#define MRW_KIND_GATE_OFS              10U
#define MRW_NUM_KINDS                  11U

#define MRW_KIND_CA_DLY_RESET          0x0100U
#define MRW_KIND_CA_VREF_RESET         0x0028U
#define MRW_KIND_WR_VREF_RESET         0x0028U
#define MRW_KIND_OSC_BASE_RESET        0x0000U
#define MRW_KIND_WL_DQS_RESET          0x0100U
#define MRW_KIND_GATE_RESET            0x0400U
#define MRW_KIND_RD_VREF_RESET         0x0040U
#define MRW_KIND_RD_DQ_RESET           0x0010U
#define MRW_KIND_WR_DQ_RESET           0x0010U
#define MRW_KIND_WR_OFS_RESET          0x0000U
#define MRW_KIND_GATE_OFS_RESET        0x0000U

/* Slots: lane l owns 32 * l to 32 * l + 31; channel words sit in lane 0 */
#define MRW_SLOTS_PER_LANE             32U
#define MRW_SLOT(lane, offset)         (MRW_SLOTS_PER_LANE * (unsigned)(lane) + (unsigned)(offset))
#define MRW_SLOT_RD_DQ(bit)            (0U + (unsigned)(bit))
#define MRW_SLOT_WR_DQ(bit)            (8U + (unsigned)(bit))
#define MRW_SLOT_WL_DQS                16U
#define MRW_SLOT_GATE                  17U
#define MRW_SLOT_RD_VREF               18U
#define MRW_SLOT_WR_OFS                19U
#define MRW_SLOT_GATE_OFS              20U
#define MRW_SLOT_CA_DLY                21U
#define MRW_SLOT_CA_VREF               22U
#define MRW_SLOT_WR_VREF               23U
#define MRW_SLOT_OSC_BASE              24U

/* Active window, RO, the active set point's words */
#define MRW_ACTIVE_BASE                0x1000U
#define MRW_ACTIVE_CH_STRIDE           0x200U
#define MRW_ACTIVE_WORD(ch, slot) \
  (MRW_ACTIVE_BASE + MRW_ACTIVE_CH_STRIDE * (unsigned)(ch) + 4U * (unsigned)(slot))

/* Shadow window, RW; completes after the bank serves it; a write to the set point of
   a running handshake gets PSLVERR */
#define MRW_SHADOW_BASE                0x4000U
#define MRW_SHADOW_CH_STRIDE           0x1000U
#define MRW_SHADOW_FSP_STRIDE          0x200U
#define MRW_SHADOW_WORD(ch, f, slot)                                                       \
  (MRW_SHADOW_BASE + MRW_SHADOW_CH_STRIDE * (unsigned)(ch) +                               \
   MRW_SHADOW_FSP_STRIDE * (unsigned)(f) + 4U * (unsigned)(slot))

/* Delay words are {ui[7:0], tap[7:0]} */
#define MRW_DELAY(ui, tap)             ((((unsigned)(ui) & 0xFFU) << 8) | ((unsigned)(tap) & 0xFFU))
#define MRW_DELAY_UI(word)             (((unsigned)(word) >> 8) & 0xFFU)
#define MRW_DELAY_TAP(word)            ((unsigned)(word) & 0xFFU)

#endif

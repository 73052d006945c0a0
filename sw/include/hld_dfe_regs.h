/* ==========================================================================
 * hld_dfe_regs.h : Headland-DFE register map
 * ========================================================================== */

#ifndef HLD_DFE_REGS_H
#define HLD_DFE_REGS_H

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */
#define HLD_ID                      0x0000u
#define HLD_VERSION                 0x0004u
#define HLD_CTRL                    0x0008u
#define HLD_IRQ_STATUS              0x0010u
#define HLD_IRQ_ENABLE              0x0014u
#define HLD_IRQ_RAW                 0x0018u

#define HLD_ID_VALUE                0x484C4446u
#define HLD_VERSION_VALUE           0x00010000u
#define HLD_CTRL_ENGINE_RESET       (1u << 0)

/* Interrupt event bits, path p */
#define HLD_IRQ_SWAP_DONE(p)        (1u << (0 + (p)))
#define HLD_IRQ_CFR_SWITCH(p)       (1u << (4 + (p)))
#define HLD_IRQ_CFR_CLIP(p)         (1u << (8 + (p)))
#define HLD_IRQ_UNDERFLOW(p)        (1u << (12 + (p)))
#define HLD_IRQ_JOB_FAULT(p)        (1u << (16 + (p)))
#define HLD_IRQ_QUARANTINE(p)       (1u << (20 + (p)))
#define HLD_IRQ_DEADLINE_MISS(p)    (1u << (24 + (p)))
#define HLD_IRQ_ALL_MASK            0x0FFFFFFFu

/* --------------------------------------------------------------------------
 * Path registers, path p
 * -------------------------------------------------------------------------- */
#define HLD_PATH_BASE(p)            (0x1000u * ((p) + 1u))
#define HLD_PATH_CTRL(p)            (HLD_PATH_BASE(p) + 0x000u)
#define HLD_PATH_STATUS(p)          (HLD_PATH_BASE(p) + 0x004u)
#define HLD_SWAP_REQ(p)             (HLD_PATH_BASE(p) + 0x008u)
#define HLD_BOUNDARY_PERIOD(p)      (HLD_PATH_BASE(p) + 0x00Cu)
#define HLD_BOUNDARY_OFFSET(p)      (HLD_PATH_BASE(p) + 0x010u)
#define HLD_SAMPLE_INDEX(p)         (HLD_PATH_BASE(p) + 0x014u)
#define HLD_SWAP_INDEX(p)           (HLD_PATH_BASE(p) + 0x018u)
#define HLD_SWITCH_INDEX(p)         (HLD_PATH_BASE(p) + 0x01Cu)
#define HLD_UNDERFLOW_COUNT(p)      (HLD_PATH_BASE(p) + 0x020u)
#define HLD_CFR1_PULSE_COUNT(p)     (HLD_PATH_BASE(p) + 0x024u)
#define HLD_CFR1_CLIP_COUNT(p)      (HLD_PATH_BASE(p) + 0x028u)
#define HLD_CFR2_PULSE_COUNT(p)     (HLD_PATH_BASE(p) + 0x02Cu)
#define HLD_CFR2_CLIP_COUNT(p)      (HLD_PATH_BASE(p) + 0x030u)
#define HLD_CFR_THRESH1(p)          (HLD_PATH_BASE(p) + 0x040u)
#define HLD_CFR_THRESH2(p)          (HLD_PATH_BASE(p) + 0x044u)
#define HLD_CFR_COMMIT(p)           (HLD_PATH_BASE(p) + 0x048u)
#define HLD_CAR_CTRL(p, c)          (HLD_PATH_BASE(p) + 0x050u + 0x10u * (c))
#define HLD_CAR_FREQ(p, c)          (HLD_PATH_BASE(p) + 0x054u + 0x10u * (c))
#define HLD_CAR_WEIGHT(p, c)        (HLD_PATH_BASE(p) + 0x058u + 0x10u * (c))
#define HLD_CAR_PROTO(p, c, k)      (HLD_PATH_BASE(p) + 0x100u + 0x80u * (c) + 4u * (k))
#define HLD_DPD_TERM_CFG(p, t)      (HLD_PATH_BASE(p) + 0x200u + 4u * (t))
#define HLD_DPD_LUT_STAGE(p)        (HLD_PATH_BASE(p) + 0x240u)
#define HLD_DPD_LUT(p, t, i)        (HLD_PATH_BASE(p) + 0x800u + 0x100u * (t) + 4u * (i))

#define HLD_PATH_CTRL_RESET         (1u << 0)

#define HLD_PATH_STATUS_RESET_ACTIVE      (1u << 0)
#define HLD_PATH_STATUS_DPD_BANK          (1u << 1)
#define HLD_PATH_STATUS_DPD_VALID         (1u << 2)
#define HLD_PATH_STATUS_SWAP_ARMED        (1u << 3)
#define HLD_PATH_STATUS_DPD_WRITE_BLOCKED (1u << 4)
#define HLD_PATH_STATUS_CFR_BANK          (1u << 5)
#define HLD_PATH_STATUS_CFR_ACTIVE        (1u << 6)
#define HLD_PATH_STATUS_COMMIT_PENDING    (1u << 7)
#define HLD_PATH_STATUS_MODE_REQ_SHIFT    8u
#define HLD_PATH_STATUS_MODE_SHIFT        10u

#define HLD_CAR_CTRL_ENABLE         (1u << 0)
#define HLD_TERM_CFG_EN             (1u << 0)
#define HLD_TERM_CFG_SIG_SHIFT      1u
#define HLD_TERM_CFG_ENV_SHIFT      3u
#define HLD_TERM_CFG(en, m, l)      (((en) ? 1u : 0u) | ((unsigned)(m) << 1) | ((unsigned)(l) << 3))

#define HLD_NUM_PATHS               4u
#define HLD_NUM_CARRIERS            2u
#define HLD_PROTO_LEN               25u
#define HLD_DPD_NUM_TERMS           8u
#define HLD_LUT_DEPTH               64u
#define HLD_LATENCY_CLOCKS          122u
#define HLD_DPD_INDEX_OFFSET        103u
#define HLD_CFR_SWITCH_DELAY        512u

/* --------------------------------------------------------------------------
 * Adaptation engine
 * -------------------------------------------------------------------------- */
#define HLD_ENG_SLOT_LEN            0x0100u
#define HLD_ENG_SETTLE              0x0104u
#define HLD_ENG_OBS_OFFSET          0x0108u
#define HLD_ENG_NUM_BASIS           0x010Cu
#define HLD_ENG_MU                  0x0110u
#define HLD_ENG_LAMBDA              0x0114u
#define HLD_ENG_FAULT_LIMIT         0x0118u
#define HLD_ENG_NMSE_MARGIN         0x011Cu
#define HLD_ENG_NMSE_CEILING        0x0120u
#define HLD_ENG_OBS_POWER_MIN       0x0124u
#define HLD_ENG_SAT_LIMIT           0x0128u
#define HLD_ENG_CORR_MIN            0x012Cu
#define HLD_ENG_TX_POWER_MIN        0x0130u
#define HLD_ENG_STATUS              0x0134u
#define HLD_ENG_SLOT_INDEX          0x0138u
#define HLD_ENG_BASIS(j)            (0x0180u + 4u * (j))
#define HLD_ENG_TERM_CFG(t)         (0x0140u + 4u * (t))

#define HLD_ENG_PATH_BASE(p)        (0x0200u + 0x40u * (p))
#define HLD_MODE(p)                 (HLD_ENG_PATH_BASE(p) + 0x00u)
#define HLD_JOB_PERIOD(p)           (HLD_ENG_PATH_BASE(p) + 0x04u)
#define HLD_JOB_DEADLINE(p)         (HLD_ENG_PATH_BASE(p) + 0x08u)
#define HLD_JOB_PHASE(p)            (HLD_ENG_PATH_BASE(p) + 0x0Cu)
#define HLD_JOB_STATUS(p)           (HLD_ENG_PATH_BASE(p) + 0x10u)
#define HLD_FAULT_COUNT(p)          (HLD_ENG_PATH_BASE(p) + 0x14u)
#define HLD_MISS_COUNT(p)           (HLD_ENG_PATH_BASE(p) + 0x18u)
#define HLD_MIN_SLACK(p)            (HLD_ENG_PATH_BASE(p) + 0x1Cu)
#define HLD_LAST_NMSE(p)            (HLD_ENG_PATH_BASE(p) + 0x20u)
#define HLD_CAPTURE_INDEX(p)        (HLD_ENG_PATH_BASE(p) + 0x24u)
#define HLD_QUARANTINE_CLEAR(p)     (HLD_ENG_PATH_BASE(p) + 0x28u)
#define HLD_GAIN_REF(p)             (HLD_ENG_PATH_BASE(p) + 0x2Cu)
#define HLD_COMPLETE_COUNT(p)       (HLD_ENG_PATH_BASE(p) + 0x30u)
#define HLD_ENG_DELAY(p)            (HLD_ENG_PATH_BASE(p) + 0x34u)
#define HLD_ENG_DELAY_VALUE_MASK    0x000007FFu
#define HLD_ENG_DELAY_HELD          (1u << 16)

#define HLD_MODE_OFF                0u
#define HLD_MODE_MONITOR            1u
#define HLD_MODE_ADAPT              2u

#define HLD_COEF_STORE(p, j)        (0x0400u + 0x100u * (p) + 8u * (j))
#define HLD_NE_WINDOW(k)            (0x8000u + 16u * (k))
#define HLD_SOLVE_WINDOW(j)         (0xA400u + 8u * (j))
#define HLD_GOOD_WINDOW(p, j)       (0xA800u + 0x100u * (p) + 8u * (j))
#define HLD_NE_ENTRIES              560u
#define HLD_MAX_BASIS               32u

/* AXI4-Lite responses */
#define HLD_RESP_OKAY               0u
#define HLD_RESP_SLVERR             2u

#endif

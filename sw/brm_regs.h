/* Broome-PFC register map */
#ifndef BRM_REGS_H
#define BRM_REGS_H

#include <stdint.h>

/* Chip registers */
#define BRM_ID                  0x0000u
#define BRM_COMMIT              0x0004u
#define BRM_SOFT_RESET          0x0008u
#define BRM_CNT_CLEAR           0x000Cu
#define BRM_IRQ_STATUS          0x0010u
#define BRM_IRQ_MASK            0x0014u
#define BRM_TM_ERRORS           0x0018u
#define BRM_SUBSTITUTED         0x001Cu
#define BRM_ORDER_ERRORS        0x0020u
#define BRM_DISCARDED           0x0024u
#define BRM_JET_OVERFLOW(s)     (0x0028u + 4u * (uint32_t)(s))
#define BRM_TAU_OVERFLOW(s)     (0x0040u + 4u * (uint32_t)(s))

#define BRM_ID_VALUE            0x42524D31u

/* COMMIT: write 1 to commit the shadow configuration, reads 1 while pending */
#define BRM_COMMIT_GO           (1u << 0)

/* SOFT_RESET and CNT_CLEAR: bit i is instance i. CNT_CLEAR_CHIP clears the chip counters, JET_OVERFLOW and TAU_OVERFLOW included. */
#define BRM_INST_BIT(i)         (1u << (i))
#define BRM_CNT_CLEAR_CHIP      (1u << 8)

/* IRQ_STATUS (write 1 to clear) and IRQ_MASK */
#define BRM_IRQ_INST_FLAGGED(i) (1u << (i))
#define BRM_IRQ_TM_ERROR        (1u << 8)
#define BRM_IRQ_ORDER_ERROR     (1u << 9)
#define BRM_IRQ_SUBST           (1u << 10)
#define BRM_IRQ_COMMIT_DONE     (1u << 11)
#define BRM_IRQ_ALL             0x00000F3Fu

/* Shadow configuration, written to every instance */
#define BRM_LINK_CONE           0x0100u
#define BRM_MUON_CONE           0x0104u
#define BRM_EP_WINDOW           0x0108u
#define BRM_RES_THR(n)          (0x0140u + 4u * (uint32_t)(n))
#define BRM_N_RES_THR           16u

#define BRM_CONE_MASK           0x000FFFFFu
#define BRM_EP_MIN_SHIFT        0
#define BRM_EP_MIN_MASK         0x000000FFu
#define BRM_EP_MAX_SHIFT        8
#define BRM_EP_MAX_MASK         0x0000FF00u
#define BRM_RES_THR_MASK        0x00003FFFu

#define BRM_LINK_CONE_DEFAULT   529u
#define BRM_MUON_CONE_DEFAULT   2116u
#define BRM_EP_WINDOW_DEFAULT   0x00002008u
#define BRM_RES_THR_DEFAULT(n)  (8u + 4u * (uint32_t)(n))

/* Vertex cuts per eta bin n, pile-up distance cuts and weight tables per band b */
#define BRM_DZ_CUT(n)           (0x0110u + 4u * (uint32_t)(n))
#define BRM_N_DZ_CUT            4u
#define BRM_PU_R0               0x0120u
#define BRM_PU_RMIN             0x0124u
#define BRM_PU_ALPHA0(b)        (0x0130u + 4u * (uint32_t)(b))
#define BRM_PU_WEIGHT(b, t)     (0x0200u + 0x80u * (uint32_t)(b) + 4u * (uint32_t)(t))
#define BRM_N_BANDS             3u
#define BRM_N_PU_WEIGHT         32u

#define BRM_DZ_CUT_MASK         0x000003FFu
#define BRM_PU_DIST_MASK        0x000FFFFFu
#define BRM_PU_ALPHA0_MASK      0x000FFFFFu
#define BRM_PU_WEIGHT_MASK      0x0000FFFFu
#define BRM_PU_WEIGHT_ONE       32768u

/* PU_WEIGHT resets to samples of the default weight function, which software can read back */
#define BRM_DZ_CUT_DEFAULT(n)   ((n) == 0 ? 12u : (n) == 1 ? 14u : (n) == 2 ? 16u : 20u)
#define BRM_PU_R0_DEFAULT       4728u
#define BRM_PU_RMIN_DEFAULT     5u
#define BRM_PU_ALPHA0_DEFAULT   0x000F736Du

/* Jet finder seed threshold and squared cone */
#define BRM_JET_SEED            0x0180u
#define BRM_JET_CONE            0x0184u

#define BRM_JET_SEED_MASK       0x000FFFFFu
#define BRM_JET_CONE_MASK       0x0000FFFFu
#define BRM_JET_SEED_DEFAULT    1280u
#define BRM_JET_CONE_DEFAULT    8403u

/* Tau builder seed threshold, squared signal and isolation cones, strip half-widths and relative isolation */
#define BRM_TAU_SEED            0x0188u
#define BRM_TAU_CONE            0x018Cu
#define BRM_TAU_STRIP           0x0190u
#define BRM_TAU_ISO_REL         0x0194u

#define BRM_TAU_SEED_MASK       0x000FFFFFu
#define BRM_TAU_SIGNAL_SHIFT    0
#define BRM_TAU_SIGNAL_MASK     0x0000FFFFu
#define BRM_TAU_ISO_SHIFT       16
#define BRM_TAU_ISO_MASK        0xFFFF0000u
#define BRM_TAU_STRIP_ETA_SHIFT 0
#define BRM_TAU_STRIP_ETA_MASK  0x000000FFu
#define BRM_TAU_STRIP_PHI_SHIFT 8
#define BRM_TAU_STRIP_PHI_MASK  0x0000FF00u
#define BRM_TAU_ISO_REL_MASK    0x000000FFu
#define BRM_TAU_ISO_REL_ONE     256u

#define BRM_TAU_SEED_DEFAULT    1280u
#define BRM_TAU_CONE_DEFAULT    0x20D3020Du
#define BRM_TAU_STRIP_DEFAULT   0x00001605u
#define BRM_TAU_ISO_REL_DEFAULT 64u

/* Instance registers, i = 0 to 5 */
#define BRM_N_INST              6u
#define BRM_INST_BASE(i)        (0x1000u * ((uint32_t)(i) + 1u))
#define BRM_INST_EVENTS(i)      (BRM_INST_BASE(i) + 0x800u)
#define BRM_INST_FLAGGED(i)     (BRM_INST_BASE(i) + 0x804u)
#define BRM_INST_OVERRUNS(i)    (BRM_INST_BASE(i) + 0x808u)
#define BRM_INST_STATUS(i)      (BRM_INST_BASE(i) + 0x80Cu)

#define BRM_STATUS_EPOCH        (1u << 0)
#define BRM_STATUS_PENDING      (1u << 1)

/* LINK_ERR: link k = 0 to 20 (20 is the vertex link) */
#define BRM_LINK_ERR_CRC        0u
#define BRM_LINK_ERR_FRAMING    1u
#define BRM_LINK_ERR_ID         2u
#define BRM_INST_LINK_ERR(i, k, e) \
  (BRM_INST_BASE(i) + 0x900u + 4u * (3u * (uint32_t)(k) + (uint32_t)(e)))

/* TRUNC: region r = 0 to 17, objects dropped per type, truncated or late after a force-close */
#define BRM_TYPE_TRACK          0u
#define BRM_TYPE_CLUSTER        1u
#define BRM_TYPE_MUON           2u
#define BRM_INST_TRUNC(i, r, t) \
  (BRM_INST_BASE(i) + 0xA00u + 4u * (3u * (uint32_t)(r) + (uint32_t)(t)))

/* Spy and playback memory, written and read only while SPY_STATUS reads idle */
#define BRM_INST_SPY_CTRL(i)        (BRM_INST_BASE(i) + 0xC00u)
#define BRM_INST_SPY_STATUS(i)      (BRM_INST_BASE(i) + 0xC04u)
#define BRM_INST_SPY_RECORDED_ID(i) (BRM_INST_BASE(i) + 0xC08u)
#define BRM_INST_SPY_PLAY_LEFT(i)   (BRM_INST_BASE(i) + 0xC0Cu)
#define BRM_INST_SPY_DISCARDED(i)   (BRM_INST_BASE(i) + 0xC10u)
#define BRM_INST_SPY_ADDR(i)        (BRM_INST_BASE(i) + 0xC14u)
#define BRM_INST_SPY_DATA(i)        (BRM_INST_BASE(i) + 0xC18u)

/* SPY_CTRL: one command bit per write */
#define BRM_SPY_CAPTURE             (1u << 0)
#define BRM_SPY_PLAY(n)             ((1u << 1) | (((uint32_t)(n) & 0xFFu) << 16))
#define BRM_SPY_CLEAR               (1u << 2)
#define BRM_SPY_STOP                (1u << 3)

/* SPY_STATUS */
#define BRM_SPY_STATE_MASK          0x00000007u
#define BRM_SPY_STATE_IDLE          0u
#define BRM_SPY_STATE_CAP_ARMED     1u
#define BRM_SPY_STATE_CAPTURING     2u
#define BRM_SPY_STATE_CAP_FILL      3u
#define BRM_SPY_STATE_PLAY_PREP     4u
#define BRM_SPY_STATE_PLAY_ARMED    5u
#define BRM_SPY_STATE_PLAYING       6u
#define BRM_SPY_STATE_CLEARING      7u
#define BRM_SPY_DONE                (1u << 8)

/* SPY_ADDR and the row layout: 64 rows of 48 words, rows 0 to 59 are T0 + row */
#define BRM_SPY_ROWS                64u
#define BRM_SPY_WINDOW_ROWS         60u
#define BRM_SPY_ROW_WORDS           48u
#define BRM_SPY_ADDR(row, word)     ((((uint32_t)(row) & 0x3Fu) << 8) | ((uint32_t)(word) & 0x3Fu))
#define BRM_SPY_WORD_DATA_LO(k)     (2u * (uint32_t)(k))
#define BRM_SPY_WORD_DATA_HI(k)     (2u * (uint32_t)(k) + 1u)
#define BRM_SPY_WORD_TVALID         42u
#define BRM_SPY_WORD_TLAST          43u

#endif /* BRM_REGS_H */

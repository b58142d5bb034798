#ifndef GMD_REGS_H
#define GMD_REGS_H

/* Masks are in place, so (reg & MASK) >> SHIFT extracts a field. */

/* ADDRESSES */
#define GMD_ID                      0x000u
#define GMD_BUILD                   0x004u
#define GMD_LEVELS                  0x008u
#define GMD_CHAINS                  0x00Cu
#define GMD_DESC0                   0x010u
#define GMD_DESC1                   0x014u
#define GMD_DESC2                   0x018u
#define GMD_PUSH                    0x01Cu
#define GMD_STATUS                  0x020u
#define GMD_IRQ_ENABLE              0x024u
#define GMD_FRAME_ID                0x028u
#define GMD_REG_FLOOR               0x030u
#define GMD_CONFIG                  0x034u
#define GMD_ABORT                   0x038u
#define GMD_RELEASE                 0x03Cu
#define GMD_CMPL0                   0x040u
#define GMD_CMPL1                   0x044u
#define GMD_CMPL2                   0x048u
#define GMD_CMPL_POP                0x04Cu

/* RESET VALUES */
#define GMD_ID_RESET                0x474D0102u
#define GMD_REG_FLOOR_RESET         0x00000400u
#define GMD_CONFIG_RESET            0x0000000Au

/* ID */
#define GMD_ID_BLOCK_SHIFT          16u
#define GMD_ID_BLOCK_MASK           0xFFFF0000u
#define GMD_ID_MAJOR_SHIFT          8u
#define GMD_ID_MAJOR_MASK           0x0000FF00u
#define GMD_ID_MINOR_SHIFT          0u
#define GMD_ID_MINOR_MASK           0x000000FFu

/* BUILD */
#define GMD_BUILD_NUM_RX_SHIFT          0u
#define GMD_BUILD_NUM_RX_MASK           0x0000000Fu
#define GMD_BUILD_NUM_STREAMS_SHIFT     4u
#define GMD_BUILD_NUM_STREAMS_MASK      0x000000F0u
#define GMD_BUILD_MAX_SUBCARRIERS_SHIFT 16u
#define GMD_BUILD_MAX_SUBCARRIERS_MASK  0x07FF0000u

/* LEVELS */
#define GMD_LEVELS_DESC_LEVEL_SHIFT 0u
#define GMD_LEVELS_DESC_LEVEL_MASK  0x0000000Fu
#define GMD_LEVELS_STARTED_SHIFT    4u
#define GMD_LEVELS_STARTED_MASK     0x000000F0u
#define GMD_LEVELS_CMPL_LEVEL_SHIFT 8u
#define GMD_LEVELS_CMPL_LEVEL_MASK  0x00000F00u
#define GMD_LEVELS_BANK0_SHIFT      16u
#define GMD_LEVELS_BANK0_MASK       0x00030000u
#define GMD_LEVELS_BANK1_SHIFT      18u
#define GMD_LEVELS_BANK1_MASK       0x000C0000u
#define GMD_LEVELS_SQUASH_SHIFT     20u
#define GMD_LEVELS_SQUASH_MASK      0x00300000u
#define GMD_LEVELS_RETAINED_SHIFT   24u
#define GMD_LEVELS_RETAINED_MASK    0x03000000u

/* Bank states in LEVELS */
#define GMD_BANK_FREE               0u
#define GMD_BANK_FILLING            1u
#define GMD_BANK_READY              2u
#define GMD_BANK_DRAINING           3u

/* CHAINS, chain slot c = 0 or 1 in bits 16c + 12 : 16c */
#define GMD_CHAINS_NAME_SHIFT(c)      (16u * (c))
#define GMD_CHAINS_NAME_MASK(c)       (0xFFu << (16u * (c)))
#define GMD_CHAINS_OPEN_MASK(c)       (0x100u << (16u * (c)))
#define GMD_CHAINS_RELEASED_MASK(c)   (0x200u << (16u * (c)))
#define GMD_CHAINS_END_MASK(c)        (0x400u << (16u * (c)))
#define GMD_CHAINS_BANK_MASK(c)       (0x800u << (16u * (c)))
#define GMD_CHAINS_STARTED_MASK(c)    (0x1000u << (16u * (c)))

/* DESC0 */
#define GMD_DESC0_PKT_ID_SHIFT      0u
#define GMD_DESC0_PKT_ID_MASK       0x000000FFu
#define GMD_DESC0_MODE_SHIFT        8u
#define GMD_DESC0_MODE_MASK         0x00000100u
#define GMD_DESC0_COUNTER_HYP_SHIFT 9u
#define GMD_DESC0_COUNTER_HYP_MASK  0x00000200u
#define GMD_DESC0_KEEP_SHIFT        10u
#define GMD_DESC0_KEEP_MASK         0x00000400u
#define GMD_DESC0_PRIOR_SHIFT       11u
#define GMD_DESC0_PRIOR_MASK        0x00000800u
#define GMD_DESC0_REPASS_SHIFT      12u
#define GMD_DESC0_REPASS_MASK       0x00001000u
#define GMD_DESC0_PAIR_SHIFT        13u
#define GMD_DESC0_PAIR_MASK         0x00002000u
#define GMD_DESC0_STREAMS_SHIFT     16u
#define GMD_DESC0_STREAMS_MASK      0x000F0000u
#define GMD_DESC0_ANTENNAS_SHIFT    20u
#define GMD_DESC0_ANTENNAS_MASK     0x00F00000u
#define GMD_DESC0_LLR_SCALE_SHIFT   24u
#define GMD_DESC0_LLR_SCALE_MASK    0xFF000000u

#define GMD_MODE_MMSE               0u
#define GMD_MODE_DRSD               1u

/* DESC1, stream s in bits 3s + 2 : 3s */
#define GMD_DESC1_QAM_SHIFT(s)      (3u * (s))
#define GMD_DESC1_QAM_MASK(s)       (0x7u << (3u * (s)))
#define GMD_DESC1_SOURCE_ID_SHIFT   24u
#define GMD_DESC1_SOURCE_ID_MASK    0xFF000000u

#define GMD_QAM_NONE                0u
#define GMD_QAM_4                   1u
#define GMD_QAM_16                  2u
#define GMD_QAM_64                  3u
#define GMD_QAM_256                 4u
#define GMD_QAM_1024                5u

/* DESC2 */
#define GMD_DESC2_SUBCARRIERS_SHIFT 0u
#define GMD_DESC2_SUBCARRIERS_MASK  0x000007FFu
#define GMD_DESC2_SYMBOLS_SHIFT     16u
#define GMD_DESC2_SYMBOLS_MASK      0x0FFF0000u

/* STATUS and IRQ_ENABLE */
#define GMD_STATUS_DESC_ERR         0x00000001u
#define GMD_STATUS_OVERFLOW         0x00000002u
#define GMD_STATUS_ABORT_MISS       0x00000004u
#define GMD_STATUS_ABORTED          0x00000008u
#define GMD_STATUS_CHAN_FRAME       0x00000010u
#define GMD_STATUS_VEC_FRAME        0x00000020u
#define GMD_STATUS_ILL              0x00000040u
#define GMD_STATUS_CMPL_AVAIL       0x00000080u
#define GMD_STATUS_PRIOR_FRAME      0x00000100u
#define GMD_STATUS_CHAIN_ERR        0x00000200u
#define GMD_STATUS_RELEASED         0x00000400u
#define GMD_STATUS_RELEASE_MISS     0x00000800u
#define GMD_STATUS_CHAIN_CLOSED     0x00001000u

/* FRAME_ID */
#define GMD_FRAME_ID_CHAN_ID_SHIFT  0u
#define GMD_FRAME_ID_CHAN_ID_MASK   0x000000FFu
#define GMD_FRAME_ID_VEC_ID_SHIFT   8u
#define GMD_FRAME_ID_VEC_ID_MASK    0x0000FF00u
#define GMD_FRAME_ID_PRIOR_ID_SHIFT 16u
#define GMD_FRAME_ID_PRIOR_ID_MASK  0x00FF0000u

/* CONFIG */
#define GMD_CONFIG_ILL_SHIFT_SHIFT  0u
#define GMD_CONFIG_ILL_SHIFT_MASK   0x0000000Fu

/* ABORT */
#define GMD_ABORT_PKT_ID_SHIFT      0u
#define GMD_ABORT_PKT_ID_MASK       0x000000FFu
#define GMD_ABORT_STAGE_SHIFT       8u
#define GMD_ABORT_STAGE_MASK        0x00000100u

#define GMD_STAGE_PRE               0u
#define GMD_STAGE_DET               1u

/* RELEASE */
#define GMD_RELEASE_CHAIN_ID_SHIFT  0u
#define GMD_RELEASE_CHAIN_ID_MASK   0x000000FFu

/* CMPL0 */
#define GMD_CMPL0_PKT_ID_SHIFT      0u
#define GMD_CMPL0_PKT_ID_MASK       0x000000FFu
#define GMD_CMPL0_OUTCOME_SHIFT     8u
#define GMD_CMPL0_OUTCOME_MASK      0x00000300u
#define GMD_CMPL0_RETAINED_MASK     0x00000400u
#define GMD_CMPL0_REPASS_MASK       0x00000800u
#define GMD_CMPL0_PRIOR_FRAME_MASK  0x00001000u
#define GMD_CMPL0_ILL_COUNT_SHIFT   16u
#define GMD_CMPL0_ILL_COUNT_MASK    0x07FF0000u
#define GMD_CMPL0_VALID_SHIFT       31u
#define GMD_CMPL0_VALID_MASK        0x80000000u

#define GMD_OUTCOME_OK              0u
#define GMD_OUTCOME_ABORTED         1u
#define GMD_OUTCOME_DRAINED         2u

/* CMPL1 and CMPL2 */
#define GMD_CMPL1_RECORDS_SHIFT     0u
#define GMD_CMPL1_RECORDS_MASK      0x007FFFFFu
#define GMD_CMPL2_ERASURES_SHIFT    0u
#define GMD_CMPL2_ERASURES_MASK     0x007FFFFFu

/* LIMITS */
#define GMD_DESC_DEPTH              8u
#define GMD_CMPL_DEPTH              8u
#define GMD_CHAIN_SLOTS             2u

#endif

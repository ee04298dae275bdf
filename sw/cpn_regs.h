#ifndef CPN_REGS_H
#define CPN_REGS_H

/* byte offsets from the base of the block */
#define CPN_ID                      0x000u
#define CPN_CTRL                    0x004u
#define CPN_WIDTH                   0x008u
#define CPN_ERR                     0x00Cu
#define CPN_IRQ_EN                  0x010u
#define CPN_STALE_CNT               0x014u
#define CPN_CRC_CNT                 0x018u
#define CPN_EPOCH                   0x01Cu
#define CPN_TIMEOUT_SCALE           0x020u
#define CPN_DRAIN_TIMEOUT           0x024u
#define CPN_ISO_TIMEOUT             0x028u
#define CPN_RESET_TIMEOUT           0x02Cu
#define CPN_OCC_TIMEOUT             0x030u
#define CPN_STAGE_EPOCH             0x100u
#define CPN_STAGE_FRAME             0x104u
#define CPN_LAUNCH                  0x108u
#define CPN_LAUNCH_STATUS           0x10Cu
#define CPN_STAGE_RECORD(n)         (0x140u + 4u * (unsigned)(n))
#define CPN_ERR_LAUNCH_REFUSED      0x00000400u
#define CPN_STAGE_EPOCH_MASK        0x00000007u
#define CPN_LAUNCH_START            0x00000001u
#define CPN_LAUNCH_APPEND_DATA      0x00000002u
#define CPN_LAUNCH_STATUS_OUTSTANDING 0x00000001u
#define CPN_LAUNCH_STATUS_ACCEPTED  0x00000002u
#define CPN_LAUNCH_STATUS_REFUSED   0x00000004u
#define CPN_LAUNCH_STATUS_REJECTED  0x00000008u

#define CPN_CORE_BASE               0x400u
#define CPN_CORE_STRIDE             0x100u
#define CPN_CORE_REG(c, off)        (CPN_CORE_BASE + CPN_CORE_STRIDE * (unsigned)(c) + (off))
#define CPN_CORE_STATUS(c)          CPN_CORE_REG(c, 0x00u)
#define CPN_CORE_SETTLE(c)          CPN_CORE_REG(c, 0x04u)
#define CPN_LBIST_CTRL(c)           CPN_CORE_REG(c, 0x08u)
#define CPN_LBIST_PATTERNS(c)       CPN_CORE_REG(c, 0x0Cu)
#define CPN_LBIST_SEED_LO(c)        CPN_CORE_REG(c, 0x10u)
#define CPN_LBIST_SEED_HI(c)        CPN_CORE_REG(c, 0x14u)
#define CPN_LBIST_EXPECTED_LO(c)    CPN_CORE_REG(c, 0x18u)
#define CPN_LBIST_EXPECTED_HI(c)    CPN_CORE_REG(c, 0x1Cu)
#define CPN_LBIST_SIGNATURE_LO(c)   CPN_CORE_REG(c, 0x20u)
#define CPN_LBIST_SIGNATURE_HI(c)   CPN_CORE_REG(c, 0x24u)
#define CPN_DIAG_CTRL(c)            CPN_CORE_REG(c, 0x28u)
#define CPN_DIAG_COUNT(c)           CPN_CORE_REG(c, 0x2Cu)
#define CPN_DIAG_ENTRY_A(c, n)      CPN_CORE_REG(c, 0x30u + 8u * (unsigned)(n))
#define CPN_DIAG_ENTRY_B(c, n)      CPN_CORE_REG(c, 0x34u + 8u * (unsigned)(n))
#define CPN_LBIST_MASK(c, k)        CPN_CORE_REG(c, 0x60u + 4u * (unsigned)(k))

#define CPN_DIAG_ENTRIES            4u
#define CPN_LBIST_MASK_WORDS        8u

/* ID */
#define CPN_ID_CODE_SHIFT           16u
#define CPN_ID_CODE_MASK            0xFFFF0000u
#define CPN_ID_CODE                 0xC0E5u
#define CPN_ID_VERSION_SHIFT        8u
#define CPN_ID_VERSION_MASK         0x0000FF00u
#define CPN_ID_VERSION              0x01u
#define CPN_ID_CORES_SHIFT          0u
#define CPN_ID_CORES_MASK           0x000000FFu

/* CTRL */
#define CPN_CTRL_COUNTER_CLEAR      0x00000001u

/* WIDTH */
#define CPN_WIDTH_LANES_SHIFT       0u
#define CPN_WIDTH_LANES_MASK        0x00000003u
#define CPN_WIDTH_8                 0u
#define CPN_WIDTH_16                1u
#define CPN_WIDTH_32                2u

/* ERR and IRQ_EN */
#define CPN_ERR_HEADER              0x00000001u
#define CPN_ERR_CRC                 0x00000002u
#define CPN_ERR_CFG_REJECT          0x00000004u
#define CPN_ERR_CFG_EPOCH           0x00000008u
#define CPN_ERR_STALE               0x00000010u
#define CPN_ERR_LAYOUT_MISMATCH     0x00000020u
#define CPN_ERR_DISAGREE            0x00000040u
#define CPN_ERR_CORE                0x00000080u
#define CPN_ERR_LBIST_DONE          0x00000100u
#define CPN_ERR_LBIST_REFUSED       0x00000200u
#define CPN_ERR_LAYOUT_LOST         0x00000800u
#define CPN_ERR_STRAY_ACK           0x00001000u
#define CPN_ERR_CAPTURE_REFUSED     0x00002000u
#define CPN_ERR_W1C_MASK            0x00000C7Fu
#define CPN_IRQ_EN_MASK             0x00003FFFu

/* STALE_CNT and CRC_CNT */
#define CPN_COUNT_MASK              0x0000FFFFu

/* TIMEOUT_SCALE and the timeout counts, N * 2^SHIFT bus cycles (2 to 524280) */
#define CPN_TIMEOUT_SCALE_SHIFT_MASK 0x00000003u
#define CPN_TIMEOUT_SCALE_MAX       3u
#define CPN_TIMEOUT_COUNT_MASK      0x0000FFFFu
#define CPN_TIMEOUT_COUNT_MIN       2u

/* timeout reset values with the default parameters of cpn_top */
#define CPN_TIMEOUT_SCALE_RESET     0u
#define CPN_DRAIN_TIMEOUT_RESET     4096u
#define CPN_ISO_TIMEOUT_RESET       1024u
#define CPN_RESET_TIMEOUT_RESET     1024u
#define CPN_OCC_TIMEOUT_RESET       256u

/* EPOCH */
#define CPN_EPOCH_ACTIVE_SHIFT      0u
#define CPN_EPOCH_ACTIVE_MASK       0x0000000Fu
#define CPN_EPOCH_ACTIVE_VALID      0x00000010u
#define CPN_EPOCH_ACTIVE_RETIRED    0x00000020u
#define CPN_EPOCH_PENDING_SHIFT     8u
#define CPN_EPOCH_PENDING_MASK      0x00000F00u
#define CPN_EPOCH_PENDING_VALID     0x00001000u

/* CORE_STATUS(c) */
#define CPN_CORE_STATUS_FAIL        0x00000001u
#define CPN_CORE_STATUS_REFUSED     0x00000002u
#define CPN_CORE_STATUS_OCC_TIMEOUT 0x00000004u
#define CPN_CORE_STATUS_RESTORE_TIMEOUT 0x00000008u
#define CPN_CORE_STATUS_ERR_MASK    0x0000000Eu
#define CPN_CORE_STATUS_LBIST_REFUSED 0x00000010u
#define CPN_CORE_STATUS_LBIST_DONE  0x00000020u
#define CPN_CORE_STATUS_LBIST_PASS  0x00000040u
#define CPN_CORE_STATUS_LBIST_BUSY  0x00000080u
#define CPN_CORE_STATUS_GRANTED     0x00000100u
#define CPN_CORE_STATUS_OWNER_SHIFT 9u
#define CPN_CORE_STATUS_OWNER_MASK  0x00000600u
#define CPN_CORE_STATUS_WRITE_REFUSED 0x00000800u
#define CPN_CORE_STATUS_STRAY_ACK   0x00001000u
#define CPN_CORE_STATUS_CAPTURE_REFUSED 0x00002000u
#define CPN_CORE_STATUS_TILE_PHASE_SHIFT 14u
#define CPN_CORE_STATUS_TILE_PHASE_MASK 0x0000C000u
#define CPN_CORE_STATUS_W1C_MASK    0x0000383Eu
#define CPN_OWNER_IDLE              0u
#define CPN_OWNER_STREAM            1u
#define CPN_OWNER_LBIST             2u
#define CPN_TILE_PHASE_IDLE         0u
#define CPN_TILE_PHASE_TEST         1u
#define CPN_TILE_PHASE_RESTORE      2u

/* CORE_SETTLE(c) */
#define CPN_CORE_SETTLE_MASK        0x0000000Fu
#define CPN_CORE_SETTLE_RESET       2u

/* LBIST_CTRL(c) and DIAG_CTRL(c) */
#define CPN_LBIST_CTRL_START        0x00000001u
#define CPN_DIAG_CTRL_CLEAR         0x00000001u

/* LBIST run registers */
#define CPN_LBIST_PATTERNS_MASK     0x0000FFFFu
#define CPN_LBIST_SEED_HI_MASK      0x0000FFFFu
#define CPN_LBIST_MASK_RESET        0xFFFFFFFFu

/* DIAG_COUNT(c) */
#define CPN_DIAG_COUNT_FAILS_MASK   0x0000FFFFu
#define CPN_DIAG_COUNT_ENTRIES_SHIFT 16u
#define CPN_DIAG_COUNT_ENTRIES_MASK 0x00070000u

/* DIAG_ENTRY_A(c, n) and DIAG_ENTRY_B(c, n) */
#define CPN_DIAG_ENTRY_A_PATTERN_MASK 0x0000FFFFu
#define CPN_DIAG_ENTRY_A_SHIFT_SHIFT 16u
#define CPN_DIAG_ENTRY_A_SHIFT_MASK 0x001F0000u
#define CPN_DIAG_ENTRY_B_COMPACTED_MASK 0x000000FFu
#define CPN_DIAG_ENTRY_B_MISMATCH_SHIFT 8u
#define CPN_DIAG_ENTRY_B_MISMATCH_MASK 0x0000FF00u

#endif

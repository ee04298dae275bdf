#ifndef CPN_SCHED_REGS_H
#define CPN_SCHED_REGS_H

/* byte offsets from the base of the block */
#define CPN_SCHED_ID                0x000u
#define CPN_SCHED_CTRL              0x004u
#define CPN_SCHED_STATUS            0x008u
#define CPN_SCHED_IRQ_STATUS        0x00Cu
#define CPN_SCHED_IRQ_EN            0x010u
#define CPN_SCHED_PRESCALE          0x014u
#define CPN_SCHED_GRACE             0x018u
#define CPN_SCHED_TILE_STRIDE       0x01Cu
#define CPN_SCHED_EPOCH_ADDR        0x020u
#define CPN_SCHED_RETURN_TIMEOUT    0x024u
#define CPN_SCHED_POLL_TIMEOUT      0x028u
#define CPN_SCHED_APB_TIMEOUT       0x02Cu
#define CPN_SCHED_RUN_NOW           0x030u
#define CPN_SCHED_HOLD              0x034u
#define CPN_SCHED_OVERDUE           0x038u
#define CPN_SCHED_DUE               0x03Cu
#define CPN_SCHED_RUN_CNT           0x040u
#define CPN_SCHED_PASS_CNT          0x044u
#define CPN_SCHED_FAIL_CNT          0x048u
#define CPN_SCHED_NOT_RUN_CNT       0x04Cu
#define CPN_SCHED_ERROR_CNT         0x050u
#define CPN_SCHED_OVERDUE_CNT       0x054u
#define CPN_SCHED_LOG_COUNT         0x058u
#define CPN_SCHED_LOG_A(n)          (0x060u + 8u * (unsigned)(n))
#define CPN_SCHED_LOG_B(n)          (0x064u + 8u * (unsigned)(n))

#define CPN_SCHED_TILE_BASE         0x100u
#define CPN_SCHED_TILE_WINDOW      0x010u
#define CPN_SCHED_TILE_REG(t, off)  (CPN_SCHED_TILE_BASE + CPN_SCHED_TILE_WINDOW * (unsigned)(t) + (off))
#define CPN_SCHED_PROG(t)           CPN_SCHED_TILE_REG(t, 0x0u)
#define CPN_SCHED_PERIOD(t)         CPN_SCHED_TILE_REG(t, 0x4u)
#define CPN_SCHED_TILE_CTRL(t)      CPN_SCHED_TILE_REG(t, 0x8u)
#define CPN_SCHED_RESULT(t)         CPN_SCHED_TILE_REG(t, 0xCu)

#define CPN_SCHED_MAX_TILES         24u
#define CPN_SCHED_LOG_ENTRIES       4u

/* ID */
#define CPN_SCHED_ID_CODE_SHIFT     16u
#define CPN_SCHED_ID_CODE_MASK      0xFFFF0000u
#define CPN_SCHED_ID_CODE           0xC0E6u
#define CPN_SCHED_ID_VERSION_SHIFT  8u
#define CPN_SCHED_ID_VERSION_MASK   0x0000FF00u
#define CPN_SCHED_ID_VERSION        0x01u
#define CPN_SCHED_ID_TILES_SHIFT    0u
#define CPN_SCHED_ID_TILES_MASK     0x000000FFu

/* CTRL */
#define CPN_SCHED_CTRL_ENABLE       0x00000001u
#define CPN_SCHED_CTRL_ABORT        0x00000002u
#define CPN_SCHED_CTRL_COUNTER_CLEAR 0x00000004u
#define CPN_SCHED_CTRL_LOG_CLEAR    0x00000008u

/* STATUS */
#define CPN_SCHED_STATUS_BUSY       0x00000001u
#define CPN_SCHED_STATUS_STOPPED    0x00000002u
#define CPN_SCHED_STATUS_PHASE_SHIFT 2u
#define CPN_SCHED_STATUS_PHASE_MASK 0x0000000Cu
#define CPN_SCHED_STATUS_TILE_SHIFT 8u
#define CPN_SCHED_STATUS_TILE_MASK  0x00001F00u
#define CPN_SCHED_PHASE_IDLE        0u
#define CPN_SCHED_PHASE_START       1u
#define CPN_SCHED_PHASE_PROGRAM     2u
#define CPN_SCHED_PHASE_CLEANUP     3u

/* IRQ_STATUS and IRQ_EN */
#define CPN_SCHED_IRQ_FAIL          0x00000001u
#define CPN_SCHED_IRQ_NOT_RUN       0x00000002u
#define CPN_SCHED_IRQ_ERROR         0x00000004u
#define CPN_SCHED_IRQ_OVERDUE       0x00000008u
#define CPN_SCHED_IRQ_MASK          0x0000000Fu

/* timing registers */
#define CPN_SCHED_PRESCALE_MASK     0x0000FFFFu
#define CPN_SCHED_GRACE_MASK        0x0000FFFFu
#define CPN_SCHED_TILE_STRIDE_MASK  0x0000FFFFu
#define CPN_SCHED_EPOCH_ADDR_MASK   0x0000FFFFu
#define CPN_SCHED_RETURN_TIMEOUT_MASK 0x00FFFFFFu
#define CPN_SCHED_POLL_TIMEOUT_MASK 0x00FFFFFFu
#define CPN_SCHED_APB_TIMEOUT_MASK  0x0000FFFFu
#define CPN_SCHED_PRESCALE_RESET    0x0000018Fu
#define CPN_SCHED_GRACE_RESET       0x00000010u
#define CPN_SCHED_TILE_STRIDE_RESET 0x00000100u
#define CPN_SCHED_EPOCH_ADDR_RESET  0x0000001Cu
#define CPN_SCHED_RETURN_TIMEOUT_RESET 0x00010000u
#define CPN_SCHED_POLL_TIMEOUT_RESET 0x00100000u
#define CPN_SCHED_APB_TIMEOUT_RESET 0x00000400u

/* RUN_NOW, HOLD, OVERDUE and DUE */
#define CPN_SCHED_TILE_BIT(t)       (1u << (unsigned)(t))

/* counters */
#define CPN_SCHED_COUNT_MASK        0x0000FFFFu
#define CPN_SCHED_LOG_COUNT_KEPT_SHIFT 16u
#define CPN_SCHED_LOG_COUNT_KEPT_MASK 0x00070000u

/* LOG_A(n) */
#define CPN_SCHED_LOG_A_TILE_SHIFT  0u
#define CPN_SCHED_LOG_A_TILE_MASK   0x0000001Fu
#define CPN_SCHED_LOG_A_RESULT_SHIFT 8u
#define CPN_SCHED_LOG_A_RESULT_MASK 0x00000700u
#define CPN_SCHED_LOG_A_ERROR_SHIFT 12u
#define CPN_SCHED_LOG_A_ERROR_MASK  0x0000F000u
#define CPN_SCHED_LOG_A_INDEX_SHIFT 16u
#define CPN_SCHED_LOG_A_INDEX_MASK  0x0FFF0000u
#define CPN_SCHED_INDEX_RUN_START   0xFFFu

/* PROG(t), PERIOD(t), TILE_CTRL(t) and RESULT(t) */
#define CPN_SCHED_PROG_MASK         0xFFFFFFFCu
#define CPN_SCHED_PERIOD_MASK       0x00FFFFFFu
#define CPN_SCHED_TILE_CTRL_ENABLE  0x00000001u
#define CPN_SCHED_RESULT_SHIFT      0u
#define CPN_SCHED_RESULT_MASK       0x00000007u
#define CPN_SCHED_RESULT_ERROR_SHIFT 4u
#define CPN_SCHED_RESULT_ERROR_MASK 0x000000F0u

/* results */
#define CPN_SCHED_RESULT_NONE       0u
#define CPN_SCHED_RESULT_PASS       1u
#define CPN_SCHED_RESULT_FAIL       2u
#define CPN_SCHED_RESULT_NOT_RUN    3u
#define CPN_SCHED_RESULT_ERROR      4u

/* error codes */
#define CPN_SCHED_ERR_NONE          0u
#define CPN_SCHED_ERR_FLASH_DATA    1u
#define CPN_SCHED_ERR_AXI_SLVERR    2u
#define CPN_SCHED_ERR_AXI_DECERR    3u
#define CPN_SCHED_ERR_FORMAT        4u
#define CPN_SCHED_ERR_RETURN_MISSING 5u
#define CPN_SCHED_ERR_RETURN_EXTRA  6u
#define CPN_SCHED_ERR_RETURN_CRC    7u
#define CPN_SCHED_ERR_RETURN_TIMEOUT 8u
#define CPN_SCHED_ERR_APB           9u
#define CPN_SCHED_ERR_APB_TIMEOUT   10u
#define CPN_SCHED_ERR_ABORT         11u

/* command words of a test program */
#define CPN_SCHED_OP_SHIFT          28u
#define CPN_SCHED_OP_MASK           0xF0000000u
#define CPN_SCHED_OP_END            0u
#define CPN_SCHED_OP_STREAM         1u
#define CPN_SCHED_OP_WRITE          2u
#define CPN_SCHED_OP_CHECK          3u
#define CPN_SCHED_OP_POLL           4u
#define CPN_SCHED_OP_WAIT           5u
#define CPN_SCHED_CMD_RETARGET      0x08000000u
#define CPN_SCHED_CMD_RELATIVE      0x08000000u
#define CPN_SCHED_CMD_NOT_RUN       0x04000000u
#define CPN_SCHED_CMD_LENGTH_MASK   0x000FFFFFu
#define CPN_SCHED_CMD_ADDR_MASK     0x0000FFFFu
#define CPN_SCHED_CMD_TICKS_MASK    0x00FFFFFFu
#define CPN_SCHED_MAX_COMMANDS      4095u

/* first words of the commands, flags are CPN_SCHED_CMD_RETARGET, _RELATIVE and _NOT_RUN */
#define CPN_SCHED_CMD(op)           ((unsigned)(op) << CPN_SCHED_OP_SHIFT)
#define CPN_SCHED_END()             CPN_SCHED_CMD(CPN_SCHED_OP_END)
#define CPN_SCHED_STREAM(flags, words) \
  (CPN_SCHED_CMD(CPN_SCHED_OP_STREAM) | (flags) | ((unsigned)(words) & CPN_SCHED_CMD_LENGTH_MASK))
#define CPN_SCHED_WRITE(flags, addr) \
  (CPN_SCHED_CMD(CPN_SCHED_OP_WRITE) | (flags) | ((unsigned)(addr) & CPN_SCHED_CMD_ADDR_MASK))
#define CPN_SCHED_CHECK(flags, addr) \
  (CPN_SCHED_CMD(CPN_SCHED_OP_CHECK) | (flags) | ((unsigned)(addr) & CPN_SCHED_CMD_ADDR_MASK))
#define CPN_SCHED_POLL(flags, addr) \
  (CPN_SCHED_CMD(CPN_SCHED_OP_POLL) | (flags) | ((unsigned)(addr) & CPN_SCHED_CMD_ADDR_MASK))
#define CPN_SCHED_WAIT(ticks) \
  (CPN_SCHED_CMD(CPN_SCHED_OP_WAIT) | ((unsigned)(ticks) & CPN_SCHED_CMD_TICKS_MASK))

#endif

/* Larkspur-D2D register map */

#ifndef LK_REGS_H
#define LK_REGS_H

/* Register offsets in the 4 KB window */
#define LK_REG_ID          0x000u
#define LK_REG_CTRL        0x004u
#define LK_REG_CAP_EN      0x008u
#define LK_REG_PARITY      0x00Cu
#define LK_REG_REPLAY      0x010u
#define LK_REG_CE_LOG      0x020u
#define LK_REG_CE_IRQ_EN   0x024u
#define LK_REG_UE_LOG      0x028u
#define LK_REG_UE_IRQ_EN   0x02Cu
#define LK_REG_REPLAY_CNT  0x030u
#define LK_REG_NAK_CNT     0x034u
#define LK_REG_RESULT      0x040u
#define LK_REG_STATE       0x044u

/* Mapped only when the adapter is built with two modules; a one-module
   adapter reads them as zero and completes with PSLVERR high */
#define LK_REG_MODULES     0x048u
#define LK_REG_MOD_LOG     0x04Cu

/* Reset values */
#define LK_ID_VALUE           0x4C4B0100u
#define LK_CTRL_RESET         0x00000008u
#define LK_CAP_EN_RESET       0x000003FEu
#define LK_PARITY_RESET       0x00000000u
#define LK_REPLAY_RESET       0x00000100u
#define LK_CE_LOG_RESET       0x00000000u
#define LK_CE_IRQ_EN_RESET    0x00000000u
#define LK_UE_LOG_RESET       0x00000000u
#define LK_UE_IRQ_EN_RESET    0x00000000u
#define LK_REPLAY_CNT_RESET   0x00000000u
#define LK_NAK_CNT_RESET      0x00000000u
#define LK_MODULES_RESET_M2   0x00000001u
#define LK_MOD_LOG_RESET      0x00000000u

/* CTRL; retrain is write-one and reads 0 */
#define LK_CTRL_DP_SHIFT         0
#define LK_CTRL_DP_MASK          0x00000001u
#define LK_CTRL_STREAMING_SHIFT  1
#define LK_CTRL_STREAMING_MASK   0x00000002u
#define LK_CTRL_CAP_HOLD_SHIFT   2
#define LK_CTRL_CAP_HOLD_MASK    0x00000004u
#define LK_CTRL_LINK_EN_SHIFT    3
#define LK_CTRL_LINK_EN_MASK     0x00000008u
#define LK_CTRL_RETRAIN_SHIFT    4
#define LK_CTRL_RETRAIN_MASK     0x00000010u

/* CAP_EN, in the capability word layout */
#define LK_CAP_FMT_RAW_MASK       0x00000001u
#define LK_CAP_FMT_STD_MASK       0x00000002u
#define LK_CAP_FMT_LAT_MASK       0x00000004u
#define LK_CAP_FMT_LATSPARE_MASK  0x00000008u
#define LK_CAP_FMT_68B_MASK       0x00000010u
#define LK_CAP_RETRY_MASK         0x00000020u
#define LK_CAP_MUX_STATIC_MASK    0x00000040u
#define LK_CAP_MUX_DYNAMIC_MASK   0x00000080u
#define LK_CAP_STACK0_MASK        0x00000100u
#define LK_CAP_STACK1_MASK        0x00000200u
#define LK_CAP_LIMIT0_MASK        0x00000400u
#define LK_CAP_LIMIT1_MASK        0x00000800u
#define LK_CAP_EN_MASK            0x00000FFFu

/* Capability word bits outside CAP_EN */
#define LK_CAP_RETIMER_MASK       0x00001000u
#define LK_CAP_CREDITS_SHIFT      13
#define LK_CAP_CREDITS_MASK       0x003FE000u
#define LK_CAP_DP_MASK            0x00400000u
#define LK_CAP_STREAMING_MASK     0x00800000u
#define LK_CAP_MODULES_SHIFT      24
#define LK_CAP_MODULES_MASK       0x01000000u
#define LK_CAP_WORD_MASK          0x01FFFFFFu

/* PARITY; N code 0 is N=1, 1 is N=2, 2 is N=4 */
#define LK_PARITY_ENABLE_SHIFT  0
#define LK_PARITY_ENABLE_MASK   0x00000001u
#define LK_PARITY_N_SHIFT       1
#define LK_PARITY_N_MASK        0x00000006u
#define LK_PARITY_N1            0u
#define LK_PARITY_N2            1u
#define LK_PARITY_N4            2u

/* REPLAY */
#define LK_REPLAY_THRESHOLD_SHIFT  0
#define LK_REPLAY_THRESHOLD_MASK   0x000001FFu

/* CE_LOG and CE_IRQ_EN bits; write one to clear a log bit */
#define LK_CE_CRC             0x00000001u
#define LK_CE_SEQ_GAP         0x00000002u
#define LK_CE_REPLAY_TIMEOUT  0x00000004u
#define LK_CE_REPLAY_ROLL     0x00000008u
#define LK_CE_PARITY          0x00000010u
#define LK_CE_SB              0x00000020u
#define LK_CE_PHY             0x00000040u
#define LK_CE_MASK            0x000000FFu

/* UE_LOG and UE_IRQ_EN bits; write one to clear a log bit */
#define LK_UE_ACK_WINDOW    0x00000001u
#define LK_UE_CAP_TIMEOUT   0x00000002u
#define LK_UE_HS_TIMEOUT    0x00000004u
#define LK_UE_RESOLVE       0x00000008u
#define LK_UE_SLOT_RULE     0x00000010u
#define LK_UE_CLOSED_STACK  0x00000020u
#define LK_UE_PHY           0x00000040u
#define LK_UE_MASK          0x000000FFu

/* MODULES, two-module build only: the module count minus one */
#define LK_MODULES_COUNT_SHIFT  0
#define LK_MODULES_COUNT_MASK   0x00000001u

/* MOD_LOG, two-module build only; write one to clear. A CRC failure or
   parity mismatch on a module sets its bit here and the CE_LOG bit, and
   MOD_LOG does not drive the interrupt */
#define LK_MOD_CRC0     0x00000001u
#define LK_MOD_CRC1     0x00000002u
#define LK_MOD_PARITY0  0x00000010u
#define LK_MOD_PARITY1  0x00000020u
#define LK_MOD_MASK     0x00000033u

/* REPLAY_CNT and NAK_CNT saturate at all ones; any write clears them */
#define LK_CNT_MAX  0xFFFFFFFFu

/* RESULT */
#define LK_RESULT_FMT_SHIFT             0
#define LK_RESULT_FMT_MASK              0x00000007u
#define LK_RESULT_RETRY_SHIFT           3
#define LK_RESULT_RETRY_MASK            0x00000008u
#define LK_RESULT_MUX_SHIFT             4
#define LK_RESULT_MUX_MASK              0x00000030u
#define LK_RESULT_STACK_EN_SHIFT        6
#define LK_RESULT_STACK_EN_MASK         0x000000C0u
#define LK_RESULT_PARTNER_LIMIT_SHIFT   8
#define LK_RESULT_PARTNER_LIMIT_MASK    0x00000300u
#define LK_RESULT_PARTNER_RETIMER_SHIFT 10
#define LK_RESULT_PARTNER_RETIMER_MASK  0x00000400u
#define LK_RESULT_PARTNER_CREDITS_SHIFT 11
#define LK_RESULT_PARTNER_CREDITS_MASK  0x000FF800u
#define LK_RESULT_VALID_SHIFT           31
#define LK_RESULT_VALID_MASK            0x80000000u

/* RESULT format and mode codes */
#define LK_FMT_RAW       0u
#define LK_FMT_STD       1u
#define LK_FMT_LAT       2u
#define LK_FMT_LATSPARE  3u
#define LK_FMT_68B       4u
#define LK_MUX_SINGLE    0u
#define LK_MUX_STATIC    1u
#define LK_MUX_DYNAMIC   2u

/* STATE */
#define LK_STATE_RAW_SHIFT     0
#define LK_STATE_RAW_MASK      0x0000000Fu
#define LK_STATE_STACK0_SHIFT  4
#define LK_STATE_STACK0_MASK   0x000000F0u
#define LK_STATE_STACK1_SHIFT  8
#define LK_STATE_STACK1_MASK   0x00000F00u
#define LK_STATE_PAR_TX_SHIFT  12
#define LK_STATE_PAR_TX_MASK   0x00001000u
#define LK_STATE_PAR_RX_SHIFT  13
#define LK_STATE_PAR_RX_MASK   0x00002000u

/* State codes in STATE */
#define LK_ST_RESET         0x0u
#define LK_ST_ACTIVE        0x1u
#define LK_ST_ACTIVE_PMNAK  0x3u
#define LK_ST_L1            0x4u
#define LK_ST_L2            0x8u
#define LK_ST_LINKRESET     0x9u
#define LK_ST_LINKERROR     0xAu
#define LK_ST_RETRAIN       0xBu
#define LK_ST_DISABLED      0xCu

#endif

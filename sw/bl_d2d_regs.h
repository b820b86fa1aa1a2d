#ifndef BL_D2D_REGS_H
#define BL_D2D_REGS_H

/* register offsets from the APB base */
#define BL_D2D_ID                       0x000u
#define BL_D2D_BUILD                    0x004u
#define BL_D2D_LINK_CTRL                0x008u
#define BL_D2D_LINK_STATUS              0x00Cu
#define BL_D2D_IRQ_STATUS               0x010u
#define BL_D2D_IRQ_ENABLE               0x014u
#define BL_D2D_RATE_SUM                 0x018u
#define BL_D2D_HOLD_CYCLES              0x020u
#define BL_D2D_REPLAY_TIMEOUT           0x024u
#define BL_D2D_REPLAY_LIMIT             0x028u
#define BL_D2D_ACK_REFRESH              0x02Cu
#define BL_D2D_POOL_CAP                 0x030u
#define BL_D2D_LP_CTRL                  0x034u
#define BL_D2D_TUNNEL_TIMEOUT           0x038u
#define BL_D2D_FRAME_PERIOD             0x040u
#define BL_D2D_PULSE_OFFSET             0x044u
#define BL_D2D_ASYM_CORRECTION          0x048u
#define BL_D2D_RATE(c)                  (0x080u + 4u * (c))
#define BL_D2D_RESERVE(c)               (0x0C0u + 4u * (c))
#define BL_D2D_CNT_CRC_ERROR            0x100u
#define BL_D2D_CNT_SEQ_ERROR            0x104u
#define BL_D2D_CNT_DUP_FLIT             0x108u
#define BL_D2D_CNT_PROTO_ERROR          0x10Cu
#define BL_D2D_CNT_SEG_DROP             0x110u
#define BL_D2D_CNT_REPLAY               0x114u
#define BL_D2D_CNT_RETRAIN              0x118u
#define BL_D2D_CNT_PEER_RESET           0x11Cu
#define BL_D2D_CNT_TUNNEL_TIMEOUT       0x120u
#define BL_D2D_CNT_TUNNEL_STALE         0x124u
#define BL_D2D_CNT_TIME_DROPPED         0x128u
#define BL_D2D_TIME_OFFSET_LO           0x140u
#define BL_D2D_TIME_OFFSET_HI           0x144u
#define BL_D2D_LINK_DELAY               0x148u

#define BL_D2D_NUM_CHANNELS_MAX         16u

/* reset values */
#define BL_D2D_ID_VALUE                 0x424C4432u
#define BL_D2D_LINK_CTRL_RESET          0x00000000u
#define BL_D2D_LINK_STATUS_RESET        0x00000000u
#define BL_D2D_IRQ_STATUS_RESET         0x00000000u
#define BL_D2D_IRQ_ENABLE_RESET         0x00000000u
#define BL_D2D_RATE_SUM_RESET           0x00000000u
#define BL_D2D_HOLD_CYCLES_RESET        0x00000020u
#define BL_D2D_REPLAY_TIMEOUT_RESET     0x00000200u
#define BL_D2D_REPLAY_LIMIT_RESET       0x00000004u
#define BL_D2D_ACK_REFRESH_RESET        0x00000100u
#define BL_D2D_POOL_CAP_RESET           0x00000020u
#define BL_D2D_LP_CTRL_RESET            0x01000000u
#define BL_D2D_TUNNEL_TIMEOUT_RESET     0x00001000u
#define BL_D2D_FRAME_PERIOD_RESET       0x003D0900u
#define BL_D2D_PULSE_OFFSET_RESET       0x00000000u
#define BL_D2D_ASYM_CORRECTION_RESET    0x00000000u
#define BL_D2D_RATE_RESET               0x00000000u
#define BL_D2D_RESERVE_RESET            0x00000004u
#define BL_D2D_CNT_RESET                0x00000000u
#define BL_D2D_TIME_OFFSET_LO_RESET     0x00000000u
#define BL_D2D_TIME_OFFSET_HI_RESET     0x00000000u
#define BL_D2D_LINK_DELAY_RESET         0x00000000u

/* BUILD */
#define BL_D2D_BUILD_NUM_CHANNELS_SHIFT 0u
#define BL_D2D_BUILD_NUM_CHANNELS_MASK  0x0000001Fu
#define BL_D2D_BUILD_TUNNEL_EN_SHIFT    8u
#define BL_D2D_BUILD_TUNNEL_EN_MASK     0x00000100u
#define BL_D2D_BUILD_TIME_EN_SHIFT      9u
#define BL_D2D_BUILD_TIME_EN_MASK       0x00000200u
#define BL_D2D_BUILD_LP_EN_SHIFT        10u
#define BL_D2D_BUILD_LP_EN_MASK         0x00000400u
#define BL_D2D_BUILD_SEQ_WIDTH_SHIFT    12u
#define BL_D2D_BUILD_SEQ_WIDTH_MASK     0x0000F000u

/* LINK_CTRL */
#define BL_D2D_LINK_CTRL_RETRAIN_SHIFT  0u
#define BL_D2D_LINK_CTRL_RETRAIN_MASK   0x00000001u
#define BL_D2D_LINK_CTRL_RESTART_SHIFT  1u
#define BL_D2D_LINK_CTRL_RESTART_MASK   0x00000002u

/* LINK_STATUS */
#define BL_D2D_LINK_STATUS_STATE_SHIFT        0u
#define BL_D2D_LINK_STATUS_STATE_MASK         0x00000007u
#define BL_D2D_LINK_STATUS_PEER_TUNNEL_SHIFT  4u
#define BL_D2D_LINK_STATUS_PEER_TUNNEL_MASK   0x00000010u
#define BL_D2D_LINK_STATUS_PEER_TIME_SHIFT    5u
#define BL_D2D_LINK_STATUS_PEER_TIME_MASK     0x00000020u
#define BL_D2D_LINK_STATUS_PEER_LP_SHIFT      6u
#define BL_D2D_LINK_STATUS_PEER_LP_MASK       0x00000040u

/* link states in LINK_STATUS.STATE */
#define BL_D2D_LINK_STATE_DOWN          0u
#define BL_D2D_LINK_STATE_TRAIN         1u
#define BL_D2D_LINK_STATE_INIT          2u
#define BL_D2D_LINK_STATE_ACTIVE        3u
#define BL_D2D_LINK_STATE_RETRAIN       4u
#define BL_D2D_LINK_STATE_LP            5u

/* IRQ_STATUS and IRQ_ENABLE */
#define BL_D2D_IRQ_CRC_ERROR_SHIFT      0u
#define BL_D2D_IRQ_CRC_ERROR_MASK       0x00000001u
#define BL_D2D_IRQ_SEQ_ERROR_SHIFT      1u
#define BL_D2D_IRQ_SEQ_ERROR_MASK       0x00000002u
#define BL_D2D_IRQ_PROTO_ERROR_SHIFT    2u
#define BL_D2D_IRQ_PROTO_ERROR_MASK     0x00000004u
#define BL_D2D_IRQ_SEG_DROP_SHIFT       3u
#define BL_D2D_IRQ_SEG_DROP_MASK        0x00000008u
#define BL_D2D_IRQ_REPLAY_SHIFT         4u
#define BL_D2D_IRQ_REPLAY_MASK          0x00000010u
#define BL_D2D_IRQ_RETRAIN_SHIFT        5u
#define BL_D2D_IRQ_RETRAIN_MASK         0x00000020u
#define BL_D2D_IRQ_PEER_RESET_SHIFT     6u
#define BL_D2D_IRQ_PEER_RESET_MASK      0x00000040u
#define BL_D2D_IRQ_TUNNEL_TIMEOUT_SHIFT 7u
#define BL_D2D_IRQ_TUNNEL_TIMEOUT_MASK  0x00000080u
#define BL_D2D_IRQ_ADMISSION_SHIFT      8u
#define BL_D2D_IRQ_ADMISSION_MASK       0x00000100u
#define BL_D2D_IRQ_ALL_MASK             0x000001FFu

/* RATE_SUM */
#define BL_D2D_RATE_SUM_SHIFT           0u
#define BL_D2D_RATE_SUM_MASK            0x0001FFFFu

/* HOLD_CYCLES, 1 to 255 */
#define BL_D2D_HOLD_CYCLES_SHIFT        0u
#define BL_D2D_HOLD_CYCLES_MASK         0x000000FFu

/* REPLAY_TIMEOUT */
#define BL_D2D_REPLAY_TIMEOUT_SHIFT     0u
#define BL_D2D_REPLAY_TIMEOUT_MASK      0x0000FFFFu

/* REPLAY_LIMIT */
#define BL_D2D_REPLAY_LIMIT_SHIFT       0u
#define BL_D2D_REPLAY_LIMIT_MASK        0x0000000Fu

/* ACK_REFRESH */
#define BL_D2D_ACK_REFRESH_SHIFT        0u
#define BL_D2D_ACK_REFRESH_MASK         0x0000FFFFu

/* POOL_CAP */
#define BL_D2D_POOL_CAP_SHIFT           0u
#define BL_D2D_POOL_CAP_MASK            0x000000FFu

/* LP_CTRL */
#define BL_D2D_LP_CTRL_ENABLE_SHIFT     0u
#define BL_D2D_LP_CTRL_ENABLE_MASK      0x00000001u
#define BL_D2D_LP_CTRL_DELAY_SHIFT      16u
#define BL_D2D_LP_CTRL_DELAY_MASK       0xFFFF0000u

/* TUNNEL_TIMEOUT */
#define BL_D2D_TUNNEL_TIMEOUT_SHIFT     0u
#define BL_D2D_TUNNEL_TIMEOUT_MASK      0x0000FFFFu

/* RATE[c], bytes per 256 cycles, the sum is capped */
#define BL_D2D_RATE_SHIFT               0u
#define BL_D2D_RATE_MASK                0x00001FFFu
#define BL_D2D_RATE_CAP                 5734u

/* RESERVE[c], 1 to 8 */
#define BL_D2D_RESERVE_SHIFT            0u
#define BL_D2D_RESERVE_MASK             0x0000000Fu
#define BL_D2D_RESERVE_MIN              1u
#define BL_D2D_RESERVE_MAX              8u

/* CNT_*, saturating, any write clears */
#define BL_D2D_CNT_SHIFT                0u
#define BL_D2D_CNT_MASK                 0x0000FFFFu

#endif

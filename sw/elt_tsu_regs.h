/* Eltanin-TSU register map: byte offsets from the APB base, field masks and shifts */
#ifndef ELT_TSU_REGS_H
#define ELT_TSU_REGS_H

#define ELT_ID_VALUE                    0x454C5401u

/* Global */
#define ELT_ID                          0x000u
#define ELT_BUILD                       0x004u
#define ELT_STATUS                      0x010u
#define ELT_INT_EN                      0x014u

#define ELT_BUILD_PORTS_SHIFT           0
#define ELT_BUILD_PORTS_MASK            0x0000000Fu
#define ELT_BUILD_SERVO                 (1u << 8)
#define ELT_BUILD_ONE_STEP              (1u << 9)
#define ELT_BUILD_RX                    (1u << 10)
#define ELT_BUILD_HIST                  (1u << 11)

/* STATUS and INT_EN bits */
#define ELT_STATUS_STEP_REFUSED         (1u << 0)
#define ELT_STATUS_STEP_DONE            (1u << 1)
#define ELT_STATUS_GAP                  (1u << 2)
#define ELT_STATUS_DMA_IRQ              (1u << 3)
#define ELT_STATUS_DMA_ERROR            (1u << 4)
#define ELT_STATUS_TS_OVERFLOW          (1u << 5)
#define ELT_STATUS_TS_READY             (1u << 6)
#define ELT_STATUS_PORT_TIMEOUT         (1u << 7)
#define ELT_STATUS_PORT_LOCKED          (1u << 8)
#define ELT_STATUS_PORT_UNLOCKED        (1u << 9)
#define ELT_STATUS_REF_GLITCH           (1u << 10)
#define ELT_STATUS_REF_MISSING          (1u << 11)
#define ELT_STATUS_SERVO_STATE          (1u << 12)
#define ELT_STATUS_ALL                  0x00001FFFu

/* PHC */
#define ELT_TIME_NS                     0x040u
#define ELT_TIME_SEC_LO                 0x044u
#define ELT_TIME_SEC_HI                 0x048u
#define ELT_TIME_FRAC                   0x04Cu
#define ELT_SET_NS                      0x050u
#define ELT_SET_SEC_LO                  0x054u
#define ELT_SET_SEC_HI                  0x058u
#define ELT_STEP_NS                     0x060u
#define ELT_STEP_SEC_LO                 0x064u
#define ELT_STEP_SEC_HI                 0x068u
#define ELT_ADDEND_FRAC                 0x070u
#define ELT_ADDEND_INT                  0x074u
#define ELT_FREQ_ADJ                    0x078u
#define ELT_ADDEND_CUR_FRAC             0x07Cu
#define ELT_ADDEND_CUR_INT              0x080u
#define ELT_SLEW_OFFSET                 0x084u
#define ELT_SLEW_RATE                   0x088u
#define ELT_PHC_STATUS                  0x08Cu

#define ELT_NS_MASK                     0x3FFFFFFFu
#define ELT_NS_MAX                      999999999u
#define ELT_SEC_HI_MASK                 0x0000FFFFu
#define ELT_TIME_SEC_HI_EPOCH_SHIFT     16
#define ELT_TIME_SEC_HI_EPOCH_MASK      0x000F0000u
#define ELT_ADDEND_INT_MASK             0x000000FFu
#define ELT_ADDEND_FRAC_RESET           0xC71C71C7u
#define ELT_ADDEND_INT_RESET            0x00000002u
#define ELT_ADDEND_BASE_MIN             0x02C71A9FBFull
#define ELT_ADDEND_BASE_MAX             0x02C71E43CFull
#define ELT_FREQ_ADJ_MAX                0x03840000
#define ELT_FREQ_ADJ_MIN                (-0x03840000)
#define ELT_SLEW_RATE_MASK              0x000003FFu
#define ELT_SLEW_RATE_MIN               1u
#define ELT_SLEW_RATE_MAX               500u
#define ELT_SLEW_RATE_RESET             100u

#define ELT_PHC_STATUS_EPOCH_SHIFT      0
#define ELT_PHC_STATUS_EPOCH_MASK       0x0000000Fu
#define ELT_PHC_STATUS_STEP_PENDING     (1u << 4)
#define ELT_PHC_STATUS_SLEW_ACTIVE      (1u << 5)
#define ELT_PHC_STATUS_RATE_BUSY        (1u << 6)

/* Ports: block of port p at 0x100 + 0x40 * p */
#define ELT_PORT_COUNT_MAX              4u
#define ELT_PORT_BASE(p)                (0x100u + 0x40u * (unsigned)(p))
#define ELT_PORT_CTRL(p)                (ELT_PORT_BASE(p) + 0x00u)
#define ELT_EGRESS_LAT(p)               (ELT_PORT_BASE(p) + 0x04u)
#define ELT_INGRESS_LAT(p)              (ELT_PORT_BASE(p) + 0x08u)
#define ELT_PORT_STATUS(p)              (ELT_PORT_BASE(p) + 0x0Cu)
#define ELT_PORT_PHASE_ERR(p)           (ELT_PORT_BASE(p) + 0x10u)
#define ELT_TS_STATUS(p)                (ELT_PORT_BASE(p) + 0x14u)
#define ELT_TS_FRAME_ID(p)              (ELT_PORT_BASE(p) + 0x18u)
#define ELT_TS_NS(p)                    (ELT_PORT_BASE(p) + 0x1Cu)
#define ELT_TS_SEC_LO(p)                (ELT_PORT_BASE(p) + 0x20u)
#define ELT_TS_SEC_HI(p)                (ELT_PORT_BASE(p) + 0x24u)

#define ELT_PORT_CTRL_ENABLE            (1u << 0)
#define ELT_LATENCY_MASK                0x00007FFFu

#define ELT_PORT_STATUS_ACQUIRED        (1u << 0)
#define ELT_PORT_STATUS_LOCKED          (1u << 1)
#define ELT_PORT_STATUS_TIMEOUT         (1u << 2)
#define ELT_PORT_STATUS_INCLUDED        (1u << 3)
#define ELT_PORT_STATUS_TX_INCLUDED     (1u << 4)
#define ELT_PORT_STATUS_RX_INCLUDED     (1u << 5)

#define ELT_TS_DEPTH                    4u
#define ELT_TS_STATUS_LEVEL_SHIFT       0
#define ELT_TS_STATUS_LEVEL_MASK        0x0000001Fu
#define ELT_TS_STATUS_OVERFLOW          (1u << 8)

#define ELT_TS_SEC_HI_SEC_MASK          0x0000FFFFu
#define ELT_TS_SEC_HI_EPOCH_SHIFT       16
#define ELT_TS_SEC_HI_EPOCH_MASK        0x000F0000u
#define ELT_TS_SEC_HI_SUBNS_SHIFT       20
#define ELT_TS_SEC_HI_SUBNS_MASK        0x00F00000u
#define ELT_TS_SEC_HI_VALID             (1u << 31)

/* Merger */
#define ELT_TIMEOUT_BOUND               0x200u
#define ELT_LOST_COUNT                  0x204u
#define ELT_STREAM_INCL                 0x208u

#define ELT_TIMEOUT_BOUND_RESET         24u
#define ELT_STREAM_INCL_TX(p)           (1u << (2u * (unsigned)(p)))
#define ELT_STREAM_INCL_RX(p)           (1u << (2u * (unsigned)(p) + 1u))

/* DMA */
#define ELT_DMA_CTRL                    0x300u
#define ELT_DMA_STATUS                  0x304u
#define ELT_RING_BASE_LO                0x308u
#define ELT_RING_BASE_HI                0x30Cu
#define ELT_RING_LOG2                   0x310u
#define ELT_RING_RDPTR                  0x314u
#define ELT_RING_WRPTR                  0x318u
#define ELT_WB_ADDR_LO                  0x31Cu
#define ELT_WB_ADDR_HI                  0x320u
#define ELT_MOD_COUNT                   0x324u
#define ELT_MOD_TIMER                   0x328u
#define ELT_FAIL_ADDR_LO                0x32Cu
#define ELT_FAIL_ADDR_HI                0x330u

#define ELT_DMA_CTRL_ENABLE             (1u << 0)
#define ELT_DMA_CTRL_RESTART            (1u << 1)
#define ELT_DMA_STATUS_RUNNING          (1u << 0)
#define ELT_DMA_STATUS_HALTED           (1u << 1)
#define ELT_DMA_STATUS_RESP_SHIFT       2
#define ELT_DMA_STATUS_RESP_MASK        0x0000000Cu
#define ELT_RING_BASE_LO_MASK           0xFFFFF000u
#define ELT_RING_LOG2_MASK              0x0000001Fu
#define ELT_RING_LOG2_MIN               12u
#define ELT_RING_LOG2_MAX               30u
#define ELT_RING_RDPTR_MASK             0xFFFFFFF8u
#define ELT_WB_ADDR_LO_MASK             0xFFFFFFFCu
#define ELT_MOD_COUNT_MASK              0x0000FFFFu

/* Servo (reads 0 in builds without it) */
#define ELT_SERVO_CTRL                  0x400u
#define ELT_SERVO_KP                    0x404u
#define ELT_SERVO_KI                    0x408u
#define ELT_SERVO_STEP_TH               0x40Cu
#define ELT_SERVO_CLAMP                 0x410u
#define ELT_SERVO_OFFSET                0x414u
#define ELT_SERVO_STATE                 0x418u
#define ELT_SERVO_FREQ                  0x41Cu
#define ELT_SERVO_LOCK_TH               0x420u
#define ELT_SERVO_LOCK_COUNT            0x424u
#define ELT_SERVO_LAST_OFFSET           0x428u

#define ELT_SERVO_CTRL_ENABLE           (1u << 0)
#define ELT_SERVO_CTRL_SOURCE_HOST      (1u << 1)
#define ELT_SERVO_STATE_MASK            0x00000003u
#define ELT_SERVO_STATE_FREE_RUN        0u
#define ELT_SERVO_STATE_ACQUIRE         1u
#define ELT_SERVO_STATE_LOCKED          2u
#define ELT_SERVO_STATE_HOLDOVER        3u
#define ELT_SERVO_GAIN_MASK             0x00FFFFFFu
#define ELT_SERVO_STEP_TH_MASK          0x3FFFFFFFu
#define ELT_SERVO_CLAMP_MASK            0x03FFFFFFu
#define ELT_SERVO_CLAMP_MAX             0x03840000u
#define ELT_SERVO_LOCK_TH_MASK          0x0000FFFFu
#define ELT_SERVO_LOCK_COUNT_MASK       0x000000FFu

/* Reference I/O */
#define ELT_REF_CTRL                    0x500u
#define ELT_REF_PERIOD                  0x504u
#define ELT_REF_WINDOW                  0x508u
#define ELT_REF_MIN_WIDTH               0x50Cu
#define ELT_REF_OFFSET                  0x510u
#define ELT_REF_DISCARD_LIMIT           0x514u
#define ELT_OUT_START_NS                0x520u
#define ELT_OUT_PERIOD                  0x524u
#define ELT_OUT_WIDTH                   0x528u

#define ELT_REF_CTRL_REF_ENABLE         (1u << 0)
#define ELT_REF_CTRL_OUT_ENABLE         (1u << 1)
#define ELT_REF_PERIOD_MASK             0x3FFFFFFFu
#define ELT_REF_WINDOW_MASK             0x00FFFFFFu
#define ELT_REF_MIN_WIDTH_MASK          0x00FFFFFFu
#define ELT_REF_DISCARD_LIMIT_MASK      0x0000000Fu
#define ELT_OUT_NS_MASK                 0x3FFFFFFFu

/* Latency histograms (extended build) */
#define ELT_HIST_CTRL                   0x600u
#define ELT_HIST_CMD                    0x604u
#define ELT_HIST_STATUS                 0x608u
#define ELT_HIST_INT_EN                 0x60Cu
#define ELT_HIST_ADDR                   0x610u
#define ELT_HIST_DATA                   0x614u
#define ELT_HIST_BASE(p)                (0x620u + 0x8u * (p))
#define ELT_HIST_SHIFT(p)               (0x624u + 0x8u * (p))

#define ELT_HIST_CTRL_ENABLE            (1u << 0)
#define ELT_HIST_CMD_SWAP               (1u << 0)
#define ELT_HIST_CMD_CLEAR              (1u << 1)
#define ELT_HIST_STATUS_SWAP_REFUSED    (1u << 0)
#define ELT_HIST_STATUS_SWAP_DONE       (1u << 1)
#define ELT_HIST_STATUS_CLEAR_DONE      (1u << 2)
#define ELT_HIST_STATUS_W1C_ALL         0x00000007u
#define ELT_HIST_STATUS_ACTIVE          (1u << 8)
#define ELT_HIST_STATUS_CLEARING        (1u << 9)
#define ELT_HIST_STATUS_READY           (1u << 10)
#define ELT_HIST_STATUS_INIT            (1u << 11)
#define ELT_HIST_STATUS_INIT_DROPPED_SHIFT 16
#define ELT_HIST_STATUS_INIT_DROPPED_MASK 0x00FF0000u
#define ELT_HIST_ADDR_INDEX_MASK        0x0000007Fu
#define ELT_HIST_ADDR_PORT_SHIFT        7
#define ELT_HIST_ADDR_PORT_MASK         0x00000180u
#define ELT_HIST_ADDR_BANK              (1u << 12)
#define ELT_HIST_ADDR_WORD(bank, port, index) \
  (((bank) ? ELT_HIST_ADDR_BANK : 0u) | ((port) << ELT_HIST_ADDR_PORT_SHIFT) | (index))
#define ELT_HIST_BASE_MASK              0x0FFFFFFFu
#define ELT_HIST_SHIFT_MASK             0x0000001Fu

/* Word indices behind HIST_DATA, per port */
#define ELT_HIST_BINS                   64u
#define ELT_HIST_BIN_OVERFLOW           63u
#define ELT_HIST_IDX_BINNED             64u
#define ELT_HIST_IDX_MIN                65u
#define ELT_HIST_IDX_MAX                66u
#define ELT_HIST_IDX_SUM_LO             67u
#define ELT_HIST_IDX_SUM_HI             68u
#define ELT_HIST_IDX_EPOCH_MISMATCH     69u
#define ELT_HIST_IDX_PORT_UNLOCKED      70u
#define ELT_HIST_IDX_TRIGGER_UNLOCKED   71u
#define ELT_HIST_IDX_TRIGGER_LATE       72u
#define ELT_HIST_IDX_LOST               73u
#define ELT_HIST_WORDS_PER_PORT         74u
#define ELT_HIST_LATENCY_MAX            0x0FFFFFFFu

#endif /* ELT_TSU_REGS_H */

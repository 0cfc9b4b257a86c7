/* Order-entry TCP engine register map, field masks, commands, counters and interrupt bits. */
#ifndef PRG_OE_REGS_H
#define PRG_OE_REGS_H

/* REGISTER OFFSETS */
#define PRG_OE_ID_OFFSET                   0x000u
#define PRG_OE_CONFIG_OFFSET               0x004u
#define PRG_OE_LOCAL_MAC_HI_OFFSET         0x010u
#define PRG_OE_LOCAL_MAC_LO_OFFSET         0x014u
#define PRG_OE_LOCAL_IP_OFFSET             0x018u
#define PRG_OE_IP_CONFIG_OFFSET            0x01Cu
#define PRG_OE_VERDICT_LATENCY_OFFSET      0x020u
#define PRG_OE_TIME_OFFSET                 0x024u
#define PRG_OE_RETRANSMIT_TIMEOUT_OFFSET   0x028u
#define PRG_OE_RETRANSMIT_LIMITS_OFFSET    0x02Cu
#define PRG_OE_IRQ_STATUS_OFFSET           0x030u
#define PRG_OE_IRQ_ENABLE_OFFSET           0x034u
#define PRG_OE_COMMAND_OFFSET              0x040u
#define PRG_OE_COUNTER_OFFSET              0x100u
#define PRG_OE_CONN_OFFSET                 0x800u

/* Counter k, and a register of connection c by its offset in the block */
#define PRG_OE_CONN_STRIDE                 64u
#define PRG_OE_COUNTER_K_OFFSET(k)         (PRG_OE_COUNTER_OFFSET + 4u * (unsigned)(k))
#define PRG_OE_CONN_BLOCK_OFFSET(c)        (PRG_OE_CONN_OFFSET + PRG_OE_CONN_STRIDE * (unsigned)(c))
#define PRG_OE_CONN_REG_OFFSET(c, reg)     (PRG_OE_CONN_BLOCK_OFFSET(c) + (unsigned)(reg))

/* Offsets inside a connection block */
#define PRG_OE_CONN_STATE_OFFSET           0x00u
#define PRG_OE_CONN_REMOTE_MAC_HI_OFFSET   0x04u
#define PRG_OE_CONN_REMOTE_MAC_LO_OFFSET   0x08u
#define PRG_OE_CONN_REMOTE_IP_OFFSET       0x0Cu
#define PRG_OE_CONN_PORTS_OFFSET           0x10u
#define PRG_OE_CONN_SND_START_OFFSET       0x14u
#define PRG_OE_CONN_RCV_START_OFFSET       0x18u
#define PRG_OE_CONN_SND_WINDOW_OFFSET      0x1Cu
#define PRG_OE_CONN_RCV_WINDOW_OFFSET      0x20u
#define PRG_OE_CONN_SND_UNA_OFFSET         0x24u
#define PRG_OE_CONN_SND_NXT_OFFSET         0x28u
#define PRG_OE_CONN_SND_GNT_OFFSET         0x2Cu
#define PRG_OE_CONN_RCV_NXT_OFFSET         0x30u
#define PRG_OE_CONN_SND_WND_OFFSET         0x34u
#define PRG_OE_CONN_TIMER_OFFSET           0x38u
#define PRG_OE_CONN_RECOVER_OFFSET         0x3Cu

#define PRG_OE_ID_VALUE                    0x50524F01u
#define PRG_OE_IP_CONFIG_RESET             0x00000040u
#define PRG_OE_VERDICT_LATENCY_RESET       12u
#define PRG_OE_RETRANSMIT_TIMEOUT_RESET    1406u
#define PRG_OE_RETRANSMIT_LIMITS_RESET     0x00000806u
#define PRG_OE_COUNTER_MAX                 0xFFFFFFFFu

/* ID */
#define PRG_OE_ID_MINOR_SHIFT              0u
#define PRG_OE_ID_MINOR_MASK               0x0000000Fu
#define PRG_OE_ID_MAJOR_SHIFT              4u
#define PRG_OE_ID_MAJOR_MASK               0x000000F0u
#define PRG_OE_ID_MAGIC_SHIFT              8u
#define PRG_OE_ID_MAGIC_MASK               0xFFFFFF00u
#define PRG_OE_ID_MAGIC                    0x50524Fu

/* CONFIG */
#define PRG_OE_CONFIG_CONNECTIONS_SHIFT    0u
#define PRG_OE_CONFIG_CONNECTIONS_MASK     0x000000FFu
#define PRG_OE_CONFIG_SEND_BUFFER_LOG2_SHIFT 8u
#define PRG_OE_CONFIG_SEND_BUFFER_LOG2_MASK  0x0000FF00u
#define PRG_OE_CONFIG_DESCRIPTORS_SHIFT    16u
#define PRG_OE_CONFIG_DESCRIPTORS_MASK     0x00FF0000u
#define PRG_OE_CONFIG_VERDICTS_SHIFT       24u
#define PRG_OE_CONFIG_VERDICTS_MASK        0xFF000000u

/* LOCAL_MAC_HI and REMOTE_MAC_HI hold MAC bits 47:32, bits 47:40 first on the wire */
#define PRG_OE_MAC_HI_SHIFT                0u
#define PRG_OE_MAC_HI_MASK                 0x0000FFFFu

/* IP_CONFIG */
#define PRG_OE_IP_CONFIG_TTL_SHIFT         0u
#define PRG_OE_IP_CONFIG_TTL_MASK          0x000000FFu
#define PRG_OE_IP_CONFIG_TOS_SHIFT         8u
#define PRG_OE_IP_CONFIG_TOS_MASK          0x0000FF00u

/* VERDICT_LATENCY and TIME */
#define PRG_OE_VERDICT_LATENCY_SHIFT       0u
#define PRG_OE_VERDICT_LATENCY_MASK        0x000000FFu
#define PRG_OE_TIME_SHIFT                  0u
#define PRG_OE_TIME_MASK                   0x0000FFFFu

/* RETRANSMIT_TIMEOUT in timer ticks of 256 cycles, 0 taken as 1, and RETRANSMIT_LIMITS */
#define PRG_OE_TICK_CYCLES                 256u
#define PRG_OE_RETRANSMIT_TIMEOUT_SHIFT    0u
#define PRG_OE_RETRANSMIT_TIMEOUT_MASK     0x0000FFFFu
#define PRG_OE_LIMITS_BACKOFF_SHIFT        0u
#define PRG_OE_LIMITS_BACKOFF_MASK         0x0000000Fu
#define PRG_OE_LIMITS_RETRY_SHIFT          8u
#define PRG_OE_LIMITS_RETRY_MASK           0x00000F00u

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define PRG_OE_IRQ_MSG_DROP_SHIFT          0u
#define PRG_OE_IRQ_MSG_DROP_MASK           0x00000001u
#define PRG_OE_IRQ_LATE_VERDICT_SHIFT      1u
#define PRG_OE_IRQ_LATE_VERDICT_MASK       0x00000002u
#define PRG_OE_IRQ_RX_DROP_SHIFT           2u
#define PRG_OE_IRQ_RX_DROP_MASK            0x00000004u
#define PRG_OE_IRQ_RX_ERROR_SHIFT          3u
#define PRG_OE_IRQ_RX_ERROR_MASK           0x00000008u
#define PRG_OE_IRQ_DRAINED_SHIFT           4u
#define PRG_OE_IRQ_DRAINED_MASK            0x00000010u
#define PRG_OE_IRQ_PEER_RESET_SHIFT        5u
#define PRG_OE_IRQ_PEER_RESET_MASK         0x00000020u
#define PRG_OE_IRQ_FAILED_SHIFT            6u
#define PRG_OE_IRQ_FAILED_MASK             0x00000040u
#define PRG_OE_IRQ_PEER_FIN_SHIFT          7u
#define PRG_OE_IRQ_PEER_FIN_MASK           0x00000080u
#define PRG_OE_IRQ_ALL_MASK                0x000000FFu

/* COMMAND takes 32-bit stores only; a narrower store answers SLVERR */
#define PRG_OE_COMMAND_WSTRB               0xFu
#define PRG_OE_COMMAND_OPCODE_SHIFT        0u
#define PRG_OE_COMMAND_OPCODE_MASK         0x0000000Fu
#define PRG_OE_COMMAND_CONN_SHIFT          8u
#define PRG_OE_COMMAND_CONN_MASK           0x00001F00u
#define PRG_OE_COMMAND_OPEN                1u
#define PRG_OE_COMMAND_COUNTER_CLEAR       2u
#define PRG_OE_COMMAND_DRAIN               3u
#define PRG_OE_COMMAND_ABORT               4u

/* Connection STATE */
#define PRG_OE_STATE_STATE_SHIFT           0u
#define PRG_OE_STATE_STATE_MASK            0x00000007u
#define PRG_OE_STATE_GENERATION_SHIFT      4u
#define PRG_OE_STATE_GENERATION_MASK       0x00000030u
#define PRG_OE_STATE_PENDING_ACK_SHIFT     8u
#define PRG_OE_STATE_PENDING_ACK_MASK      0x00000100u
#define PRG_OE_STATE_FIN_RECEIVED_SHIFT    9u
#define PRG_OE_STATE_FIN_RECEIVED_MASK     0x00000200u
#define PRG_OE_STATE_GO_BACK_SHIFT         10u
#define PRG_OE_STATE_GO_BACK_MASK          0x00000400u
#define PRG_OE_STATE_PROBE_SHIFT           11u
#define PRG_OE_STATE_PROBE_MASK            0x00000800u
#define PRG_OE_STATE_DUP_COUNT_SHIFT       12u
#define PRG_OE_STATE_DUP_COUNT_MASK        0x00003000u
#define PRG_OE_STATE_ACK_OWED_SHIFT        14u
#define PRG_OE_STATE_ACK_OWED_MASK         0x00004000u
#define PRG_OE_STATE_RETRIES_SHIFT         16u
#define PRG_OE_STATE_RETRIES_MASK          0x000F0000u
#define PRG_OE_STATE_BACKOFF_SHIFT         20u
#define PRG_OE_STATE_BACKOFF_MASK          0x00F00000u

#define PRG_OE_CONN_CLOSED                 0u
#define PRG_OE_CONN_ESTABLISHED            1u
#define PRG_OE_CONN_DRAINING               2u
#define PRG_OE_CONN_RESET                  3u
#define PRG_OE_CONN_FAILED                 4u

/* Connection TIMER */
#define PRG_OE_TIMER_TICKS_SHIFT           0u
#define PRG_OE_TIMER_TICKS_MASK            0x0000FFFFu
#define PRG_OE_TIMER_RUNNING_SHIFT         16u
#define PRG_OE_TIMER_RUNNING_MASK          0x00010000u

/* Connection PORTS */
#define PRG_OE_PORTS_REMOTE_SHIFT          0u
#define PRG_OE_PORTS_REMOTE_MASK           0x0000FFFFu
#define PRG_OE_PORTS_LOCAL_SHIFT           16u
#define PRG_OE_PORTS_LOCAL_MASK            0xFFFF0000u

/* Connection SND_WINDOW and RCV_WINDOW */
#define PRG_OE_SND_WINDOW_WINDOW_SHIFT     0u
#define PRG_OE_SND_WINDOW_WINDOW_MASK      0x0000FFFFu
#define PRG_OE_SND_WINDOW_SCALE_SHIFT      16u
#define PRG_OE_SND_WINDOW_SCALE_MASK       0x000F0000u
#define PRG_OE_SND_WINDOW_SCALE_MAX        14u
#define PRG_OE_RCV_WINDOW_SHIFT            0u
#define PRG_OE_RCV_WINDOW_MASK             0x0000FFFFu

/* COUNTER INDICES */
#define PRG_OE_COUNT_MSG_ACCEPTED          0u
#define PRG_OE_COUNT_MSG_DROP_LENGTH       1u
#define PRG_OE_COUNT_MSG_DROP_CONN         2u
#define PRG_OE_COUNT_MSG_DROP_ROOM         3u
#define PRG_OE_COUNT_MSG_DROP_GAP          4u
#define PRG_OE_COUNT_MSG_DROP_SHORT        5u
#define PRG_OE_COUNT_MSG_DROP_LONG         6u
#define PRG_OE_COUNT_VERDICT_PASS          7u
#define PRG_OE_COUNT_VERDICT_CANCEL        8u
#define PRG_OE_COUNT_MSG_CANCELLED         9u
#define PRG_OE_COUNT_MSG_DROPPED_HEAD      10u
#define PRG_OE_COUNT_LATE_VERDICT          11u
#define PRG_OE_COUNT_TX_MESSAGE_FRAMES     12u
#define PRG_OE_COUNT_TX_ACK_FRAMES         13u
#define PRG_OE_COUNT_TX_HOST_FRAMES        14u
#define PRG_OE_COUNT_TX_ABORTED_FRAMES     15u
#define PRG_OE_COUNT_RX_FRAMES             16u
#define PRG_OE_COUNT_RX_APP_SEGMENTS       17u
#define PRG_OE_COUNT_RX_HOST_FRAMES        18u
#define PRG_OE_COUNT_RX_DROP_APP_ROOM      19u
#define PRG_OE_COUNT_RX_DROP_HOST_ROOM     20u
#define PRG_OE_COUNT_RX_BAD_CHECKSUM       21u
#define PRG_OE_COUNT_RX_BAD_FCS            22u
#define PRG_OE_COUNT_RX_DELIVERED          23u
#define PRG_OE_COUNT_RX_TRIMMED            24u
#define PRG_OE_COUNT_RX_OUT_OF_ORDER       25u
#define PRG_OE_COUNT_RX_OLD                26u
#define PRG_OE_COUNT_ACKS                  27u
#define PRG_OE_COUNT_MSG_ACKED             28u
#define PRG_OE_COUNT_MSG_DISCARDED_ABORT   29u
#define PRG_OE_COUNT_MSG_DISCARDED_RESET   30u
#define PRG_OE_COUNT_MSG_DISCARDED_FAILED  31u
#define PRG_OE_COUNT_LATE_PASS             32u
#define PRG_OE_COUNT_LATE_CANCEL           33u
#define PRG_OE_COUNT_TX_RETRANSMIT_FRAMES  34u
#define PRG_OE_COUNT_TX_PROBE_FRAMES       35u
#define PRG_OE_COUNT_DUP_ACKS              36u
#define PRG_OE_COUNT_FAST_RETRANSMITS      37u
#define PRG_OE_COUNT_TIMEOUTS              38u
#define PRG_OE_COUNT_RX_RESETS             39u
#define PRG_OE_COUNT_RX_CHALLENGES         40u
#define PRG_OE_COUNT_RX_FINS               41u
#define PRG_OE_COUNT_RX_TRUNCATED          42u
#define PRG_OE_COUNT_RX_OVERSIZE           43u
#define PRG_OE_COUNT_TX_HOST_DISCARDS      44u
#define PRG_OE_COUNTERS                    45u

#endif /* PRG_OE_REGS_H */

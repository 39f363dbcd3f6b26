/* Guadalupe-FH registers */

#ifndef GFH_REGS_H
#define GFH_REGS_H

/* Identification and commands */
#define GFH_ID                          0x000u
#define GFH_ID_BUILD_U                  0x47464855u
#define GFH_ID_BUILD_T                  0x47464854u

#define GFH_VERSION                     0x004u
#define GFH_VERSION_MINOR_SHIFT         0u
#define GFH_VERSION_MINOR_MASK          0x0000FFFFu
#define GFH_VERSION_MAJOR_SHIFT         16u
#define GFH_VERSION_MAJOR_MASK          0xFFFF0000u

/* A refused command is answered with OKAY and sets GFH_IRQ_CMD_ERROR */
#define GFH_CMD                         0x010u
#define GFH_CMD_JOIN                    0x00000001u
#define GFH_CMD_LEAVE                   0x00000002u

#define GFH_JOIN_CTRL                   0x014u
#define GFH_JOIN_CTRL_SESSION_ANY       0x00000001u
#define GFH_JOIN_CTRL_SERVERS_SHIFT     8u
#define GFH_JOIN_CTRL_SERVERS_MASK      0x00000F00u

#define GFH_JOIN_SESSION_0              0x018u
#define GFH_JOIN_SESSION_1              0x01Cu
#define GFH_JOIN_SESSION_2              0x020u
#define GFH_JOIN_SESSION_2_MASK         0x0000FFFFu
#define GFH_JOIN_FIRST_LO               0x028u
#define GFH_JOIN_FIRST_HI               0x02Cu

/* Status */
#define GFH_STATUS                      0x040u
#define GFH_STATUS_STATE_SHIFT          0u
#define GFH_STATUS_STATE_MASK           0x00000003u
#define GFH_STATUS_MODE_SHIFT           2u
#define GFH_STATUS_MODE_MASK            0x0000000Cu
#define GFH_STATUS_LINE_A_UP            0x00000010u
#define GFH_STATUS_LINE_B_UP            0x00000020u
#define GFH_STATUS_EPOCH_SHIFT          6u
#define GFH_STATUS_EPOCH_MASK           0x000000C0u
#define GFH_STATUS_LEAVING              0x00000100u
#define GFH_STATUS_DRAINING             0x00000200u
#define GFH_STATUS_SERVER_SHIFT         12u
#define GFH_STATUS_SERVER_MASK          0x00003000u
#define GFH_STATUS_TCP_STATE_SHIFT      16u
#define GFH_STATUS_TCP_STATE_MASK       0x00030000u

#define GFH_STATE_IDLE                  0u
#define GFH_STATE_WAIT_LIVE             1u
#define GFH_STATE_CATCHUP               2u
#define GFH_STATE_LIVE                  3u

#define GFH_MODE_CUT_THROUGH            0u
#define GFH_MODE_HOLDING                1u
#define GFH_MODE_SPILLING               2u

#define GFH_TCP_CLOSED                  0u
#define GFH_TCP_CONNECTING              1u
#define GFH_TCP_ESTABLISHED             2u
#define GFH_TCP_FAILED                  3u

/* Read the low half of a 64-bit value first, which latches the high half */
#define GFH_NEXT_LO                     0x048u
#define GFH_NEXT_HI                     0x04Cu
#define GFH_HEAD_LO                     0x050u
#define GFH_HEAD_HI                     0x054u
#define GFH_SPILLED                     0x058u
#define GFH_REQUESTS                    0x05Cu
#define GFH_RETRIES                     0x060u

/* A request is in flight from its decision until it retires or times out */
#define GFH_RECOVERY                    0x064u
#define GFH_RECOVERY_GAPS_SHIFT         0u
#define GFH_RECOVERY_GAPS_MASK          0x0000003Fu
#define GFH_RECOVERY_IN_FLIGHT_SHIFT    8u
#define GFH_RECOVERY_IN_FLIGHT_MASK     0x00000F00u
#define GFH_RECOVERY_TOKENS_SHIFT       16u
#define GFH_RECOVERY_TOKENS_MASK        0xFFFF0000u

/* Read SESSION_0 first, which latches SESSION_1 and SESSION_2 */
#define GFH_SESSION_0                   0x068u
#define GFH_SESSION_1                   0x06Cu
#define GFH_SESSION_2                   0x070u
#define GFH_SESSION_2_MASK              0x0000FFFFu

#define GFH_LIVE_SINCE_LO               0x078u
#define GFH_LIVE_SINCE_HI               0x07Cu
#define GFH_JOIN_TIME_LO                0x080u
#define GFH_JOIN_TIME_HI                0x084u
#define GFH_SPILL_LOSS_SEQ_LO           0x088u
#define GFH_SPILL_LOSS_SEQ_HI           0x08Cu
#define GFH_LOSS_SEQ_LO                 0x090u
#define GFH_LOSS_SEQ_HI                 0x094u

/* Line B counts as the later line on equal arrival */
#define GFH_LINE_SKEW                   0x098u
#define GFH_LINE_SKEW_CYCLES_SHIFT      0u
#define GFH_LINE_SKEW_CYCLES_MASK       0x0000FFFFu
#define GFH_LINE_SKEW_LATE_B            0x00010000u
#define GFH_LINE_SKEW_VALID             0x80000000u

/* Interrupts */
#define GFH_IRQ_STATUS                  0x0A0u
#define GFH_IRQ_ENABLE                  0x0A4u
#define GFH_IRQ_LINE_A_DOWN             0x00000001u
#define GFH_IRQ_LINE_B_DOWN             0x00000002u
#define GFH_IRQ_LIVE                    0x00000004u
#define GFH_IRQ_SESSION                 0x00000008u
#define GFH_IRQ_END_OF_SESSION          0x00000010u
#define GFH_IRQ_LOSS                    0x00000020u
#define GFH_IRQ_SPILL_LOSS              0x00000040u
#define GFH_IRQ_DRAM_ERROR              0x00000080u
#define GFH_IRQ_FAILOVER                0x00000100u
#define GFH_IRQ_CMD_ERROR               0x00000200u
#define GFH_IRQ_IDLE                    0x00000400u
#define GFH_IRQ_REPLAY_DOWN             0x00000800u
#define GFH_IRQ_LINE_A_UP               0x00001000u
#define GFH_IRQ_LINE_B_UP               0x00002000u
#define GFH_IRQ_ALL                     0x00003FFFu

/* Line filters and replay addresses, written only while idle */
#define GFH_LINE_A_GROUP                0x100u
#define GFH_LINE_A_PORT                 0x104u
#define GFH_LINE_B_GROUP                0x108u
#define GFH_LINE_B_PORT                 0x10Cu
#define GFH_PORT_MASK                   0x0000FFFFu

#define GFH_VLAN                        0x110u
#define GFH_VLAN_ID_SHIFT               0u
#define GFH_VLAN_ID_MASK                0x00000FFFu
#define GFH_VLAN_CHECK                  0x00010000u

#define GFH_LOCAL_MAC_LO                0x120u
#define GFH_LOCAL_MAC_HI                0x124u
#define GFH_MAC_HI_MASK                 0x0000FFFFu
#define GFH_LOCAL_IP                    0x128u
#define GFH_LOCAL_PORT                  0x12Cu

/* Pacing and timers, in clock cycles */
#define GFH_TICK_CYCLES                 0x140u
#define GFH_TICK_CYCLES_MASK            0x0000FFFFu
#define GFH_PACE_RATE                   0x144u
#define GFH_PACE_RATE_MASK              0x0000FFFFu
#define GFH_PACE_BURST                  0x148u
#define GFH_PACE_BURST_MASK             0x0000FFFFu
#define GFH_PACE_OUTSTANDING            0x14Cu
#define GFH_PACE_OUTSTANDING_MASK       0x0000000Fu
#define GFH_GAP_WAIT                    0x160u
#define GFH_SKEW_WINDOW                 0x164u
#define GFH_SKEW_WINDOW_MASK            0x0000FFFFu
#define GFH_LINE_DOWN_TIMEOUT           0x168u
#define GFH_REQUEST_TIMEOUT             0x16Cu
#define GFH_BACKOFF                     0x170u
#define GFH_ATTEMPTS                    0x174u
#define GFH_ATTEMPTS_MASK               0x0000000Fu

/* Spill rings, 4 KiB aligned, written only while idle */
#define GFH_DATA_RING_BASE_LO           0x180u
#define GFH_DATA_RING_BASE_HI           0x184u
#define GFH_DATA_RING_SIZE_LO           0x188u
#define GFH_DATA_RING_SIZE_HI           0x18Cu
#define GFH_INDEX_RING_BASE_LO          0x190u
#define GFH_INDEX_RING_BASE_HI          0x194u
#define GFH_INDEX_RING_SIZE_LO          0x198u
#define GFH_INDEX_RING_SIZE_HI          0x19Cu
#define GFH_RING_LO_MASK                0xFFFFF000u
#define GFH_RING_HI_MASK                0x000000FFu
#define GFH_SPILL_LOW_WATER             0x1A0u
#define GFH_SPILL_LOW_WATER_MASK        0x0000FFFFu

/* Servers, written only while idle */
#define GFH_SERVERS                     4u
#define GFH_SERVER_BASE(n)              (0x200u + 0x20u * (n))
#define GFH_SERVER_CTRL(n)              (GFH_SERVER_BASE(n) + 0x00u)
#define GFH_SERVER_MAC_LO(n)            (GFH_SERVER_BASE(n) + 0x04u)
#define GFH_SERVER_MAC_HI(n)            (GFH_SERVER_BASE(n) + 0x08u)
#define GFH_SERVER_IP(n)                (GFH_SERVER_BASE(n) + 0x0Cu)
#define GFH_SERVER_PORT(n)              (GFH_SERVER_BASE(n) + 0x10u)
#define GFH_SERVER_CTRL_ENABLE          0x00000001u

/* Receiver counters, wrapping at 2^32 */
#define GFH_RX_LINE_A                   0u
#define GFH_RX_LINE_B                   1u
#define GFH_RX_REPLAY                   2u
#define GFH_RX_BASE(r)                  (0x400u + 0x40u * (r))
#define GFH_RX_FRAMES                   0x00u
#define GFH_RX_DROP_RUNT                0x04u
#define GFH_RX_DROP_PROTOCOL            0x08u
#define GFH_RX_DROP_VLAN                0x0Cu
#define GFH_RX_DROP_HEADER_CHECKSUM     0x10u
#define GFH_RX_DROP_FRAGMENT            0x14u
#define GFH_RX_DROP_LENGTH              0x18u
#define GFH_RX_DROP_ADDRESS             0x1Cu
#define GFH_RX_FAIL_FCS                 0x20u
#define GFH_RX_FAIL_CHECKSUM            0x24u
#define GFH_RX_FAIL_FRAMING             0x28u
#define GFH_RX_DATAGRAMS                0x2Cu
#define GFH_RX_HEARTBEATS               0x30u
#define GFH_RX_DUPLICATES               0x34u
#define GFH_RX_OTHER_SESSION            0x38u
#define GFH_RX_DROP_BUFFER_FULL         0x3Cu
#define GFH_RX_COUNTER(r, c)            (GFH_RX_BASE(r) + (c))

/* Recovery counters, wrapping at 2^32 */
#define GFH_GAPS_OPENED                 0x500u
#define GFH_GAP_MERGES                  0x504u
#define GFH_GAP_SPLITS_REFUSED          0x508u
#define GFH_COUNT_REQUESTS              0x50Cu
#define GFH_COUNT_RETRIES               0x510u
#define GFH_TIMEOUTS                    0x514u
#define GFH_FAILOVERS                   0x518u
#define GFH_LOSSES                      0x51Cu
#define GFH_LOST_MESSAGES               0x520u
#define GFH_SPILL_DROPS                 0x524u
#define GFH_RETRACTS                    0x528u
#define GFH_FRAMES_FAILED               0x52Cu
#define GFH_REPLAY_DROPS                0x530u
#define GFH_REPLAY_REFUSALS             0x534u
#define GFH_DRAM_ERRORS                 0x538u
#define GFH_SESSION_CHANGES             0x53Cu

#endif

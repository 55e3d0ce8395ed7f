/* =============================================================================
 * tbr_hsr_regs.h : register map, written by dv/scripts/gen_regs.py
 * ============================================================================= */

#ifndef TBR_HSR_REGS_H
#define TBR_HSR_REGS_H

#define TBR_HSR_WINDOW_REGS                            0x00000u /* tbr_hsr_regs */
#define TBR_HSR_WINDOW_CLK                             0x10000u /* tbr_clk */
#define TBR_HSR_WINDOW_DD                              0x20000u /* tbr_hsr_dd */

/* block identification */
#define TBR_HSR_ID                                     0x00000u
#define TBR_HSR_ID_RESET                               0x54424853u

/* version of the register map */
#define TBR_HSR_VERSION                                0x00004u
#define TBR_HSR_VERSION_RESET                          0x00010000u
#define TBR_HSR_VERSION_MAJOR_SHIFT                    16u
#define TBR_HSR_VERSION_MAJOR_MASK                     0xFFFF0000u
#define TBR_HSR_VERSION_MINOR_SHIFT                    0u
#define TBR_HSR_VERSION_MINOR_MASK                     0x0000FFFFu

/* scratch word for software */
#define TBR_HSR_SCRATCH                                0x00008u
#define TBR_HSR_SCRATCH_RESET                          0x00000000u

/* interrupt status */
#define TBR_HSR_IRQ_STATUS                             0x00010u
#define TBR_HSR_IRQ_STATUS_RESET                       0x00000000u
#define TBR_HSR_IRQ_STATUS_TS_A_SHIFT                  0u
#define TBR_HSR_IRQ_STATUS_TS_A_MASK                   0x00000001u
#define TBR_HSR_IRQ_STATUS_TS_B_SHIFT                  1u
#define TBR_HSR_IRQ_STATUS_TS_B_MASK                   0x00000002u
#define TBR_HSR_IRQ_STATUS_RX_AVAIL_SHIFT              2u
#define TBR_HSR_IRQ_STATUS_RX_AVAIL_MASK               0x00000004u
#define TBR_HSR_IRQ_STATUS_RX_DROP_SHIFT               3u
#define TBR_HSR_IRQ_STATUS_RX_DROP_MASK                0x00000008u
#define TBR_HSR_IRQ_STATUS_NOT_ADMITTED_SHIFT          4u
#define TBR_HSR_IRQ_STATUS_NOT_ADMITTED_MASK           0x00000010u
#define TBR_HSR_IRQ_STATUS_TX_DROP_SHIFT               5u
#define TBR_HSR_IRQ_STATUS_TX_DROP_MASK                0x00000020u

/* interrupt enables */
#define TBR_HSR_IRQ_ENABLE                             0x00014u
#define TBR_HSR_IRQ_ENABLE_RESET                       0x00000000u
#define TBR_HSR_IRQ_ENABLE_TS_A_SHIFT                  0u
#define TBR_HSR_IRQ_ENABLE_TS_A_MASK                   0x00000001u
#define TBR_HSR_IRQ_ENABLE_TS_B_SHIFT                  1u
#define TBR_HSR_IRQ_ENABLE_TS_B_MASK                   0x00000002u
#define TBR_HSR_IRQ_ENABLE_RX_AVAIL_SHIFT              2u
#define TBR_HSR_IRQ_ENABLE_RX_AVAIL_MASK               0x00000004u
#define TBR_HSR_IRQ_ENABLE_RX_DROP_SHIFT               3u
#define TBR_HSR_IRQ_ENABLE_RX_DROP_MASK                0x00000008u
#define TBR_HSR_IRQ_ENABLE_NOT_ADMITTED_SHIFT          4u
#define TBR_HSR_IRQ_ENABLE_NOT_ADMITTED_MASK           0x00000010u
#define TBR_HSR_IRQ_ENABLE_TX_DROP_SHIFT               5u
#define TBR_HSR_IRQ_ENABLE_TX_DROP_MASK                0x00000020u

/* ring fill limit for normal frames */
#define TBR_HSR_RX_HEADROOM                            0x00018u
#define TBR_HSR_RX_HEADROOM_RESET                      0x00000C80u
#define TBR_HSR_RX_HEADROOM_WORDS_SHIFT                0u
#define TBR_HSR_RX_HEADROOM_WORDS_MASK                 0x00001FFFu

/* port enables and forwarding enable */
#define TBR_HSR_NODE_CTRL                              0x00020u
#define TBR_HSR_NODE_CTRL_RESET                        0x00000103u
#define TBR_HSR_NODE_CTRL_EN_A_SHIFT                   0u
#define TBR_HSR_NODE_CTRL_EN_A_MASK                    0x00000001u
#define TBR_HSR_NODE_CTRL_EN_B_SHIFT                   1u
#define TBR_HSR_NODE_CTRL_EN_B_MASK                    0x00000002u
#define TBR_HSR_NODE_CTRL_FWD_SHIFT                    8u
#define TBR_HSR_NODE_CTRL_FWD_MASK                     0x00000100u

/* NetId of the path field */
#define TBR_HSR_NET_ID                                 0x00024u
#define TBR_HSR_NET_ID_RESET                           0x00000000u
#define TBR_HSR_NET_ID_NET_ID_SHIFT                    0u
#define TBR_HSR_NET_ID_NET_ID_MASK                     0x00000007u

/* own MAC bytes 2 to 5; staged until MAC_HI is written */
#define TBR_HSR_MAC_LO                                 0x00028u
#define TBR_HSR_MAC_LO_RESET                           0x00000000u

/* own MAC bytes 0 and 1; puts the MAC in force */
#define TBR_HSR_MAC_HI                                 0x0002Cu
#define TBR_HSR_MAC_HI_RESET                           0x00000000u
#define TBR_HSR_MAC_HI_MAC_SHIFT                       0u
#define TBR_HSR_MAC_HI_MAC_MASK                        0x0000FFFFu

/* multicast filter bits 31 to 0; staged until MCAST_HI is written */
#define TBR_HSR_MCAST_LO                               0x00030u
#define TBR_HSR_MCAST_LO_RESET                         0x00000000u

/* multicast filter bits 63 to 32; puts the filter in force */
#define TBR_HSR_MCAST_HI                               0x00034u
#define TBR_HSR_MCAST_HI_RESET                         0x00000000u

/* receive PHY delay of port A */
#define TBR_HSR_RX_PHY_DELAY_A                         0x00040u
#define TBR_HSR_RX_PHY_DELAY_A_RESET                   0x00000000u
#define TBR_HSR_RX_PHY_DELAY_A_NS_SHIFT                0u
#define TBR_HSR_RX_PHY_DELAY_A_NS_MASK                 0x0000FFFFu

/* receive PHY delay of port B */
#define TBR_HSR_RX_PHY_DELAY_B                         0x00044u
#define TBR_HSR_RX_PHY_DELAY_B_RESET                   0x00000000u
#define TBR_HSR_RX_PHY_DELAY_B_NS_SHIFT                0u
#define TBR_HSR_RX_PHY_DELAY_B_NS_MASK                 0x0000FFFFu

/* transmit PHY delay of port A */
#define TBR_HSR_TX_PHY_DELAY_A                         0x00048u
#define TBR_HSR_TX_PHY_DELAY_A_RESET                   0x00000000u
#define TBR_HSR_TX_PHY_DELAY_A_NS_SHIFT                0u
#define TBR_HSR_TX_PHY_DELAY_A_NS_MASK                 0x0000FFFFu

/* transmit PHY delay of port B */
#define TBR_HSR_TX_PHY_DELAY_B                         0x0004Cu
#define TBR_HSR_TX_PHY_DELAY_B_RESET                   0x00000000u
#define TBR_HSR_TX_PHY_DELAY_B_NS_SHIFT                0u
#define TBR_HSR_TX_PHY_DELAY_B_NS_MASK                 0x0000FFFFu

/* transmit port up */
#define TBR_HSR_PORT_STATUS                            0x00050u
#define TBR_HSR_PORT_STATUS_UP_A_SHIFT                 0u
#define TBR_HSR_PORT_STATUS_UP_A_MASK                  0x00000001u
#define TBR_HSR_PORT_STATUS_UP_B_SHIFT                 1u
#define TBR_HSR_PORT_STATUS_UP_B_MASK                  0x00000002u

/* words held in the forward buffers of ingress A and B */
#define TBR_HSR_FWD_FILL                               0x00054u
#define TBR_HSR_FWD_FILL_RESET                         0x00000000u
#define TBR_HSR_FWD_FILL_FILL_A_SHIFT                  0u
#define TBR_HSR_FWD_FILL_FILL_A_MASK                   0x00000FFFu
#define TBR_HSR_FWD_FILL_FILL_B_SHIFT                  16u
#define TBR_HSR_FWD_FILL_FILL_B_MASK                   0x0FFF0000u

/* host ring of port A */
#define TBR_HSR_RING_STATUS_A                          0x00060u
#define TBR_HSR_RING_STATUS_A_RESET                    0x00000000u
#define TBR_HSR_RING_STATUS_A_FILL_SHIFT               0u
#define TBR_HSR_RING_STATUS_A_FILL_MASK                0x00001FFFu
#define TBR_HSR_RING_STATUS_A_FRAMES_SHIFT             16u
#define TBR_HSR_RING_STATUS_A_FRAMES_MASK              0x01FF0000u

/* host ring of port B */
#define TBR_HSR_RING_STATUS_B                          0x00064u
#define TBR_HSR_RING_STATUS_B_RESET                    0x00000000u
#define TBR_HSR_RING_STATUS_B_FILL_SHIFT               0u
#define TBR_HSR_RING_STATUS_B_FILL_MASK                0x00001FFFu
#define TBR_HSR_RING_STATUS_B_FRAMES_SHIFT             16u
#define TBR_HSR_RING_STATUS_B_FRAMES_MASK              0x01FF0000u

/* words held in the host transmit buffers */
#define TBR_HSR_HOST_TX_FILL                           0x00068u
#define TBR_HSR_HOST_TX_FILL_RESET                     0x00000000u
#define TBR_HSR_HOST_TX_FILL_EXPRESS_SHIFT             0u
#define TBR_HSR_HOST_TX_FILL_EXPRESS_MASK              0x000007FFu
#define TBR_HSR_HOST_TX_FILL_NORMAL_SHIFT              16u
#define TBR_HSR_HOST_TX_FILL_NORMAL_MASK               0x1FFF0000u

/* host frames stored and not yet sent on every up port */
#define TBR_HSR_HOST_TX_UNSENT                         0x0006Cu
#define TBR_HSR_HOST_TX_UNSENT_RESET                   0x00000000u
#define TBR_HSR_HOST_TX_UNSENT_FRAMES_SHIFT            0u
#define TBR_HSR_HOST_TX_UNSENT_FRAMES_MASK             0x0000007Fu

/* oldest egress stamp of port A; takes it out of the FIFO */
#define TBR_HSR_TS_A_TAG                               0x00080u
#define TBR_HSR_TS_A_TAG_RESET                         0x00000000u
#define TBR_HSR_TS_A_TAG_TAG_SHIFT                     0u
#define TBR_HSR_TS_A_TAG_TAG_MASK                      0x000000FFu
#define TBR_HSR_TS_A_TAG_LOST_SHIFT                    30u
#define TBR_HSR_TS_A_TAG_LOST_MASK                     0x40000000u
#define TBR_HSR_TS_A_TAG_VALID_SHIFT                   31u
#define TBR_HSR_TS_A_TAG_VALID_MASK                    0x80000000u

/* nanoseconds of that stamp */
#define TBR_HSR_TS_A_NS                                0x00084u
#define TBR_HSR_TS_A_NS_RESET                          0x00000000u
#define TBR_HSR_TS_A_NS_NS_SHIFT                       0u
#define TBR_HSR_TS_A_NS_NS_MASK                        0x3FFFFFFFu

/* seconds [31:0] of that stamp */
#define TBR_HSR_TS_A_SEC_LO                            0x00088u
#define TBR_HSR_TS_A_SEC_LO_RESET                      0x00000000u

/* seconds [47:32] of that stamp */
#define TBR_HSR_TS_A_SEC_HI                            0x0008Cu
#define TBR_HSR_TS_A_SEC_HI_RESET                      0x00000000u
#define TBR_HSR_TS_A_SEC_HI_SEC_SHIFT                  0u
#define TBR_HSR_TS_A_SEC_HI_SEC_MASK                   0x0000FFFFu

/* oldest egress stamp of port B; takes it out of the FIFO */
#define TBR_HSR_TS_B_TAG                               0x00090u
#define TBR_HSR_TS_B_TAG_RESET                         0x00000000u
#define TBR_HSR_TS_B_TAG_TAG_SHIFT                     0u
#define TBR_HSR_TS_B_TAG_TAG_MASK                      0x000000FFu
#define TBR_HSR_TS_B_TAG_LOST_SHIFT                    30u
#define TBR_HSR_TS_B_TAG_LOST_MASK                     0x40000000u
#define TBR_HSR_TS_B_TAG_VALID_SHIFT                   31u
#define TBR_HSR_TS_B_TAG_VALID_MASK                    0x80000000u

/* nanoseconds of that stamp */
#define TBR_HSR_TS_B_NS                                0x00094u
#define TBR_HSR_TS_B_NS_RESET                          0x00000000u
#define TBR_HSR_TS_B_NS_NS_SHIFT                       0u
#define TBR_HSR_TS_B_NS_NS_MASK                        0x3FFFFFFFu

/* seconds [31:0] of that stamp */
#define TBR_HSR_TS_B_SEC_LO                            0x00098u
#define TBR_HSR_TS_B_SEC_LO_RESET                      0x00000000u

/* seconds [47:32] of that stamp */
#define TBR_HSR_TS_B_SEC_HI                            0x0009Cu
#define TBR_HSR_TS_B_SEC_HI_RESET                      0x00000000u
#define TBR_HSR_TS_B_SEC_HI_SEC_SHIFT                  0u
#define TBR_HSR_TS_B_SEC_HI_SEC_MASK                   0x0000FFFFu

/* frames received on port A */
#define TBR_HSR_RECEIVED_A                             0x00100u
#define TBR_HSR_RECEIVED_A_RESET                       0x00000000u

/* frames of port A sent on port B */
#define TBR_HSR_FORWARDED_A                            0x00104u
#define TBR_HSR_FORWARDED_A_RESET                      0x00000000u

/* own frames removed on port A */
#define TBR_HSR_OWN_REMOVED_A                          0x00108u
#define TBR_HSR_OWN_REMOVED_A_RESET                    0x00000000u

/* frames of port A already sent on port B */
#define TBR_HSR_FWD_DUP_A                              0x0010Cu
#define TBR_HSR_FWD_DUP_A_RESET                        0x00000000u

/* frames of port A already delivered to the host */
#define TBR_HSR_HOST_DUP_A                             0x00110u
#define TBR_HSR_HOST_DUP_A_RESET                       0x00000000u

/* frames of port A refused by the forward buffer */
#define TBR_HSR_NOT_ADMITTED_A                         0x00114u
#define TBR_HSR_NOT_ADMITTED_A_RESET                   0x00000000u

/* frames sent on port A ended with TX_ER */
#define TBR_HSR_STOMPED_A                              0x00118u
#define TBR_HSR_STOMPED_A_RESET                        0x00000000u

/* good frames of port A without HSR tag */
#define TBR_HSR_UNTAGGED_A                             0x0011Cu
#define TBR_HSR_UNTAGGED_A_RESET                       0x00000000u

/* good frames of port A with an LSDU size mismatch */
#define TBR_HSR_LSDU_ERR_A                             0x00120u
#define TBR_HSR_LSDU_ERR_A_RESET                       0x00000000u

/* frames of port A with a bad status */
#define TBR_HSR_CRC_ERR_A                              0x00124u
#define TBR_HSR_CRC_ERR_A_RESET                        0x00000000u

/* host frames of port A the ring could not store */
#define TBR_HSR_RING_DROP_A                            0x00128u
#define TBR_HSR_RING_DROP_A_RESET                      0x00000000u

/* frames of port A delivered to the host */
#define TBR_HSR_DELIVERED_A                            0x0012Cu
#define TBR_HSR_DELIVERED_A_RESET                      0x00000000u

/* frames of port A dropped or cut by the forward buffer */
#define TBR_HSR_FWD_DROPPED_A                          0x00130u
#define TBR_HSR_FWD_DROPPED_A_RESET                    0x00000000u

/* frames of port A cut as oversize by the forward buffer */
#define TBR_HSR_OVERSIZE_CUT_A                         0x00134u
#define TBR_HSR_OVERSIZE_CUT_A_RESET                   0x00000000u

/* forwarded frames sent on port A */
#define TBR_HSR_SENT_FWD_A                             0x00138u
#define TBR_HSR_SENT_FWD_A_RESET                       0x00000000u

/* local frames sent on port A */
#define TBR_HSR_SENT_LOCAL_A                           0x0013Cu
#define TBR_HSR_SENT_LOCAL_A_RESET                     0x00000000u

/* frames received on port B */
#define TBR_HSR_RECEIVED_B                             0x00180u
#define TBR_HSR_RECEIVED_B_RESET                       0x00000000u

/* frames of port B sent on port A */
#define TBR_HSR_FORWARDED_B                            0x00184u
#define TBR_HSR_FORWARDED_B_RESET                      0x00000000u

/* own frames removed on port B */
#define TBR_HSR_OWN_REMOVED_B                          0x00188u
#define TBR_HSR_OWN_REMOVED_B_RESET                    0x00000000u

/* frames of port B already sent on port A */
#define TBR_HSR_FWD_DUP_B                              0x0018Cu
#define TBR_HSR_FWD_DUP_B_RESET                        0x00000000u

/* frames of port B already delivered to the host */
#define TBR_HSR_HOST_DUP_B                             0x00190u
#define TBR_HSR_HOST_DUP_B_RESET                       0x00000000u

/* frames of port B refused by the forward buffer */
#define TBR_HSR_NOT_ADMITTED_B                         0x00194u
#define TBR_HSR_NOT_ADMITTED_B_RESET                   0x00000000u

/* frames sent on port B ended with TX_ER */
#define TBR_HSR_STOMPED_B                              0x00198u
#define TBR_HSR_STOMPED_B_RESET                        0x00000000u

/* good frames of port B without HSR tag */
#define TBR_HSR_UNTAGGED_B                             0x0019Cu
#define TBR_HSR_UNTAGGED_B_RESET                       0x00000000u

/* good frames of port B with an LSDU size mismatch */
#define TBR_HSR_LSDU_ERR_B                             0x001A0u
#define TBR_HSR_LSDU_ERR_B_RESET                       0x00000000u

/* frames of port B with a bad status */
#define TBR_HSR_CRC_ERR_B                              0x001A4u
#define TBR_HSR_CRC_ERR_B_RESET                        0x00000000u

/* host frames of port B the ring could not store */
#define TBR_HSR_RING_DROP_B                            0x001A8u
#define TBR_HSR_RING_DROP_B_RESET                      0x00000000u

/* frames of port B delivered to the host */
#define TBR_HSR_DELIVERED_B                            0x001ACu
#define TBR_HSR_DELIVERED_B_RESET                      0x00000000u

/* frames of port B dropped or cut by the forward buffer */
#define TBR_HSR_FWD_DROPPED_B                          0x001B0u
#define TBR_HSR_FWD_DROPPED_B_RESET                    0x00000000u

/* frames of port B cut as oversize by the forward buffer */
#define TBR_HSR_OVERSIZE_CUT_B                         0x001B4u
#define TBR_HSR_OVERSIZE_CUT_B_RESET                   0x00000000u

/* forwarded frames sent on port B */
#define TBR_HSR_SENT_FWD_B                             0x001B8u
#define TBR_HSR_SENT_FWD_B_RESET                       0x00000000u

/* local frames sent on port B */
#define TBR_HSR_SENT_LOCAL_B                           0x001BCu
#define TBR_HSR_SENT_LOCAL_B_RESET                     0x00000000u

/* host transmit frames dropped for their length */
#define TBR_HSR_HOST_TX_DROP_SIZE                      0x00200u
#define TBR_HSR_HOST_TX_DROP_SIZE_RESET                0x00000000u

/* host transmit frames stored */
#define TBR_HSR_HOST_TX_STORED                         0x00204u
#define TBR_HSR_HOST_TX_STORED_RESET                   0x00000000u

/* rate fraction; staged until RATE_NS is written */
#define TBR_HSR_CLK_RATE_FRAC                          0x10000u
#define TBR_HSR_CLK_RATE_FRAC_RESET                    0xBD37A6F5u

/* rate nanoseconds; puts the rate in force */
#define TBR_HSR_CLK_RATE_NS                            0x10004u
#define TBR_HSR_CLK_RATE_NS_RESET                      0x00000001u
#define TBR_HSR_CLK_RATE_NS_NS_SHIFT                   0u
#define TBR_HSR_CLK_RATE_NS_NS_MASK                    0x000000FFu

/* signed step of PTP time in ns */
#define TBR_HSR_CLK_STEP_NS                            0x10008u

/* staged seconds [31:0] */
#define TBR_HSR_CLK_SET_SEC_LO                         0x10010u
#define TBR_HSR_CLK_SET_SEC_LO_RESET                   0x00000000u

/* staged seconds [47:32] */
#define TBR_HSR_CLK_SET_SEC_HI                         0x10014u
#define TBR_HSR_CLK_SET_SEC_HI_RESET                   0x00000000u
#define TBR_HSR_CLK_SET_SEC_HI_SEC_SHIFT               0u
#define TBR_HSR_CLK_SET_SEC_HI_SEC_MASK                0x0000FFFFu

/* sets PTP time to the staged seconds and these ns */
#define TBR_HSR_CLK_SET_NS                             0x10018u
#define TBR_HSR_CLK_SET_NS_NS_SHIFT                    0u
#define TBR_HSR_CLK_SET_NS_NS_MASK                     0x3FFFFFFFu

/* PTP fraction; takes the snapshot of both clocks */
#define TBR_HSR_CLK_PTP_FRAC                           0x10020u

/* snapshot nanoseconds of PTP time */
#define TBR_HSR_CLK_PTP_NS                             0x10024u
#define TBR_HSR_CLK_PTP_NS_RESET                       0x00000000u
#define TBR_HSR_CLK_PTP_NS_NS_SHIFT                    0u
#define TBR_HSR_CLK_PTP_NS_NS_MASK                     0x3FFFFFFFu

/* snapshot seconds [31:0] of PTP time */
#define TBR_HSR_CLK_PTP_SEC_LO                         0x10028u
#define TBR_HSR_CLK_PTP_SEC_LO_RESET                   0x00000000u

/* snapshot seconds [47:32] of PTP time */
#define TBR_HSR_CLK_PTP_SEC_HI                         0x1002Cu
#define TBR_HSR_CLK_PTP_SEC_HI_RESET                   0x00000000u
#define TBR_HSR_CLK_PTP_SEC_HI_SEC_SHIFT               0u
#define TBR_HSR_CLK_PTP_SEC_HI_SEC_MASK                0x0000FFFFu

/* monotonic fraction; takes the snapshot of both clocks */
#define TBR_HSR_CLK_MONO_FRAC                          0x10030u

/* snapshot monotonic ns [31:0] */
#define TBR_HSR_CLK_MONO_NS_LO                         0x10034u
#define TBR_HSR_CLK_MONO_NS_LO_RESET                   0x00000000u

/* snapshot monotonic ns [47:32] */
#define TBR_HSR_CLK_MONO_NS_HI                         0x10038u
#define TBR_HSR_CLK_MONO_NS_HI_RESET                   0x00000000u
#define TBR_HSR_CLK_MONO_NS_HI_NS_SHIFT                0u
#define TBR_HSR_CLK_MONO_NS_HI_NS_MASK                 0x0000FFFFu

/* forget time in ms; 1 to 60000 */
#define TBR_HSR_DD_FORGET                              0x20004u
#define TBR_HSR_DD_FORGET_RESET                        0x00000190u
#define TBR_HSR_DD_FORGET_MS_SHIFT                     0u
#define TBR_HSR_DD_FORGET_MS_MASK                      0x0000FFFFu

/* valid stash entries */
#define TBR_HSR_DD_STASH_USED                          0x20008u
#define TBR_HSR_DD_STASH_USED_RESET                    0x00000000u
#define TBR_HSR_DD_STASH_USED_COUNT_SHIFT              0u
#define TBR_HSR_DD_STASH_USED_COUNT_MASK               0x0000001Fu

/* frame-end decisions out of the window */
#define TBR_HSR_DD_OUT_OF_WINDOW                       0x20014u
#define TBR_HSR_DD_OUT_OF_WINDOW_RESET                 0x00000000u

/* new nodes with no room in the table */
#define TBR_HSR_DD_TABLE_FULL                          0x2001Cu
#define TBR_HSR_DD_TABLE_FULL_RESET                    0x00000000u

/* new nodes entered */
#define TBR_HSR_DD_NODE_NEW                            0x20020u
#define TBR_HSR_DD_NODE_NEW_RESET                      0x00000000u

/* entries removed by aging */
#define TBR_HSR_DD_AGED_OUT                            0x20024u
#define TBR_HSR_DD_AGED_OUT_RESET                      0x00000000u

#endif

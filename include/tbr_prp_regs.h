/* =============================================================================
 * tbr_prp_regs.h : register map, written by dv/scripts/gen_regs.py
 * ============================================================================= */

#ifndef TBR_PRP_REGS_H
#define TBR_PRP_REGS_H

#define TBR_WINDOW_REGS                                0x00000u /* tbr_regs */
#define TBR_WINDOW_CLK                                 0x10000u /* tbr_clk */
#define TBR_WINDOW_CLS                                 0x20000u /* tbr_classify */
#define TBR_WINDOW_DD                                  0x30000u /* tbr_dd */
#define TBR_WINDOW_SUB                                 0x40000u /* tbr_gsub */
#define TBR_WINDOW_PUB                                 0x50000u /* tbr_gpub */
#define TBR_WINDOW_TX                                  0x60000u /* tbr_tx */

/* block identification */
#define TBR_ID                                         0x00000u
#define TBR_ID_RESET                                   0x54425250u

/* version of the register map */
#define TBR_VERSION                                    0x00004u
#define TBR_VERSION_RESET                              0x00010000u
#define TBR_VERSION_MAJOR_SHIFT                        16u
#define TBR_VERSION_MAJOR_MASK                         0xFFFF0000u
#define TBR_VERSION_MINOR_SHIFT                        0u
#define TBR_VERSION_MINOR_MASK                         0x0000FFFFu

/* scratch word for software */
#define TBR_SCRATCH                                    0x00008u
#define TBR_SCRATCH_RESET                              0x00000000u

/* interrupt status */
#define TBR_IRQ_STATUS                                 0x00010u
#define TBR_IRQ_STATUS_RESET                           0x00000000u
#define TBR_IRQ_STATUS_RX_AVAIL_SHIFT                  0u
#define TBR_IRQ_STATUS_RX_AVAIL_MASK                   0x00000001u
#define TBR_IRQ_STATUS_RX_DROP_SHIFT                   1u
#define TBR_IRQ_STATUS_RX_DROP_MASK                    0x00000002u
#define TBR_IRQ_STATUS_SUB_SHIFT                       2u
#define TBR_IRQ_STATUS_SUB_MASK                        0x00000004u
#define TBR_IRQ_STATUS_TX_SHIFT                        3u
#define TBR_IRQ_STATUS_TX_MASK                         0x00000008u

/* interrupt enables */
#define TBR_IRQ_ENABLE                                 0x00014u
#define TBR_IRQ_ENABLE_RESET                           0x00000000u
#define TBR_IRQ_ENABLE_RX_AVAIL_SHIFT                  0u
#define TBR_IRQ_ENABLE_RX_AVAIL_MASK                   0x00000001u
#define TBR_IRQ_ENABLE_RX_DROP_SHIFT                   1u
#define TBR_IRQ_ENABLE_RX_DROP_MASK                    0x00000002u
#define TBR_IRQ_ENABLE_SUB_SHIFT                       2u
#define TBR_IRQ_ENABLE_SUB_MASK                        0x00000004u
#define TBR_IRQ_ENABLE_TX_SHIFT                        3u
#define TBR_IRQ_ENABLE_TX_MASK                         0x00000008u

/* ring fill limit for normal frames */
#define TBR_RX_HEADROOM                                0x00018u
#define TBR_RX_HEADROOM_RESET                          0x00000C80u
#define TBR_RX_HEADROOM_WORDS_SHIFT                    0u
#define TBR_RX_HEADROOM_WORDS_MASK                     0x00001FFFu

/* host ring of LAN A */
#define TBR_RING_STATUS_A                              0x00020u
#define TBR_RING_STATUS_A_RESET                        0x00000000u
#define TBR_RING_STATUS_A_FILL_SHIFT                   0u
#define TBR_RING_STATUS_A_FILL_MASK                    0x00001FFFu
#define TBR_RING_STATUS_A_FRAMES_SHIFT                 16u
#define TBR_RING_STATUS_A_FRAMES_MASK                  0x01FF0000u

/* host ring of LAN B */
#define TBR_RING_STATUS_B                              0x00024u
#define TBR_RING_STATUS_B_RESET                        0x00000000u
#define TBR_RING_STATUS_B_FILL_SHIFT                   0u
#define TBR_RING_STATUS_B_FILL_MASK                    0x00001FFFu
#define TBR_RING_STATUS_B_FRAMES_SHIFT                 16u
#define TBR_RING_STATUS_B_FRAMES_MASK                  0x01FF0000u

/* receive PHY delay of LAN A */
#define TBR_PHY_DELAY_A                                0x00030u
#define TBR_PHY_DELAY_A_RESET                          0x00000000u
#define TBR_PHY_DELAY_A_NS_SHIFT                       0u
#define TBR_PHY_DELAY_A_NS_MASK                        0x0000FFFFu

/* receive PHY delay of LAN B */
#define TBR_PHY_DELAY_B                                0x00034u
#define TBR_PHY_DELAY_B_RESET                          0x00000000u
#define TBR_PHY_DELAY_B_NS_SHIFT                       0u
#define TBR_PHY_DELAY_B_NS_MASK                        0x0000FFFFu

/* ingress stamp of LAN A; takes the snapshot */
#define TBR_TS_A_NS                                    0x00040u
#define TBR_TS_A_NS_RESET                              0x00000000u
#define TBR_TS_A_NS_VALID_SHIFT                        31u
#define TBR_TS_A_NS_VALID_MASK                         0x80000000u
#define TBR_TS_A_NS_NS_SHIFT                           0u
#define TBR_TS_A_NS_NS_MASK                            0x3FFFFFFFu

/* ingress stamp of LAN A; seconds [31:0] */
#define TBR_TS_A_SEC_LO                                0x00044u
#define TBR_TS_A_SEC_LO_RESET                          0x00000000u

/* ingress stamp of LAN A; seconds [47:32] */
#define TBR_TS_A_SEC_HI                                0x00048u
#define TBR_TS_A_SEC_HI_RESET                          0x00000000u
#define TBR_TS_A_SEC_HI_SEC_SHIFT                      0u
#define TBR_TS_A_SEC_HI_SEC_MASK                       0x0000FFFFu

/* ingress stamp of LAN B; takes the snapshot */
#define TBR_TS_B_NS                                    0x00050u
#define TBR_TS_B_NS_RESET                              0x00000000u
#define TBR_TS_B_NS_VALID_SHIFT                        31u
#define TBR_TS_B_NS_VALID_MASK                         0x80000000u
#define TBR_TS_B_NS_NS_SHIFT                           0u
#define TBR_TS_B_NS_NS_MASK                            0x3FFFFFFFu

/* ingress stamp of LAN B; seconds [31:0] */
#define TBR_TS_B_SEC_LO                                0x00054u
#define TBR_TS_B_SEC_LO_RESET                          0x00000000u

/* ingress stamp of LAN B; seconds [47:32] */
#define TBR_TS_B_SEC_HI                                0x00058u
#define TBR_TS_B_SEC_HI_RESET                          0x00000000u
#define TBR_TS_B_SEC_HI_SEC_SHIFT                      0u
#define TBR_TS_B_SEC_HI_SEC_MASK                       0x0000FFFFu

/* good frames of LAN A */
#define TBR_RX_GOOD_A                                  0x00100u
#define TBR_RX_GOOD_A_RESET                            0x00000000u

/* frames of LAN A with a CRC error */
#define TBR_RX_CRC_ERR_A                               0x00104u
#define TBR_RX_CRC_ERR_A_RESET                         0x00000000u

/* frames of LAN A with rx_er */
#define TBR_RX_RX_ER_A                                 0x00108u
#define TBR_RX_RX_ER_A_RESET                           0x00000000u

/* runt frames of LAN A */
#define TBR_RX_RUNT_A                                  0x0010Cu
#define TBR_RX_RUNT_A_RESET                            0x00000000u

/* oversize frames of LAN A */
#define TBR_RX_OVERSIZE_A                              0x00110u
#define TBR_RX_OVERSIZE_A_RESET                        0x00000000u

/* frames of LAN A cut by a full port FIFO */
#define TBR_RX_OVERFLOW_A                              0x00114u
#define TBR_RX_OVERFLOW_A_RESET                        0x00000000u

/* frames of LAN A ended by a reset or flush */
#define TBR_RX_ABORT_A                                 0x00118u
#define TBR_RX_ABORT_A_RESET                           0x00000000u

/* host frames of LAN A dropped for room */
#define TBR_HOST_DROP_ROOM_A                           0x0011Cu
#define TBR_HOST_DROP_ROOM_A_RESET                     0x00000000u

/* host frames of LAN A dropped above the headroom */
#define TBR_HOST_DROP_HEADROOM_A                       0x00120u
#define TBR_HOST_DROP_HEADROOM_A_RESET                 0x00000000u

/* PRP frames of LAN A accepted for the host */
#define TBR_HOST_PRP_A                                 0x00124u
#define TBR_HOST_PRP_A_RESET                           0x00000000u

/* other frames of LAN A accepted for the host */
#define TBR_HOST_NON_PRP_A                             0x00128u
#define TBR_HOST_NON_PRP_A_RESET                       0x00000000u

/* frames of LAN A refused by their verdict */
#define TBR_DD_DISCARD_A                               0x0012Cu
#define TBR_DD_DISCARD_A_RESET                         0x00000000u

/* good frames of LAN B */
#define TBR_RX_GOOD_B                                  0x00180u
#define TBR_RX_GOOD_B_RESET                            0x00000000u

/* frames of LAN B with a CRC error */
#define TBR_RX_CRC_ERR_B                               0x00184u
#define TBR_RX_CRC_ERR_B_RESET                         0x00000000u

/* frames of LAN B with rx_er */
#define TBR_RX_RX_ER_B                                 0x00188u
#define TBR_RX_RX_ER_B_RESET                           0x00000000u

/* runt frames of LAN B */
#define TBR_RX_RUNT_B                                  0x0018Cu
#define TBR_RX_RUNT_B_RESET                            0x00000000u

/* oversize frames of LAN B */
#define TBR_RX_OVERSIZE_B                              0x00190u
#define TBR_RX_OVERSIZE_B_RESET                        0x00000000u

/* frames of LAN B cut by a full port FIFO */
#define TBR_RX_OVERFLOW_B                              0x00194u
#define TBR_RX_OVERFLOW_B_RESET                        0x00000000u

/* frames of LAN B ended by a reset or flush */
#define TBR_RX_ABORT_B                                 0x00198u
#define TBR_RX_ABORT_B_RESET                           0x00000000u

/* host frames of LAN B dropped for room */
#define TBR_HOST_DROP_ROOM_B                           0x0019Cu
#define TBR_HOST_DROP_ROOM_B_RESET                     0x00000000u

/* host frames of LAN B dropped above the headroom */
#define TBR_HOST_DROP_HEADROOM_B                       0x001A0u
#define TBR_HOST_DROP_HEADROOM_B_RESET                 0x00000000u

/* PRP frames of LAN B accepted for the host */
#define TBR_HOST_PRP_B                                 0x001A4u
#define TBR_HOST_PRP_B_RESET                           0x00000000u

/* other frames of LAN B accepted for the host */
#define TBR_HOST_NON_PRP_B                             0x001A8u
#define TBR_HOST_NON_PRP_B_RESET                       0x00000000u

/* frames of LAN B refused by their verdict */
#define TBR_DD_DISCARD_B                               0x001ACu
#define TBR_DD_DISCARD_B_RESET                         0x00000000u

/* rate fraction; staged until RATE_NS is written */
#define TBR_CLK_RATE_FRAC                              0x10000u
#define TBR_CLK_RATE_FRAC_RESET                        0xBD37A6F5u

/* rate nanoseconds; puts the rate in force */
#define TBR_CLK_RATE_NS                                0x10004u
#define TBR_CLK_RATE_NS_RESET                          0x00000001u
#define TBR_CLK_RATE_NS_NS_SHIFT                       0u
#define TBR_CLK_RATE_NS_NS_MASK                        0x000000FFu

/* signed step of PTP time in ns */
#define TBR_CLK_STEP_NS                                0x10008u

/* staged seconds [31:0] */
#define TBR_CLK_SET_SEC_LO                             0x10010u
#define TBR_CLK_SET_SEC_LO_RESET                       0x00000000u

/* staged seconds [47:32] */
#define TBR_CLK_SET_SEC_HI                             0x10014u
#define TBR_CLK_SET_SEC_HI_RESET                       0x00000000u
#define TBR_CLK_SET_SEC_HI_SEC_SHIFT                   0u
#define TBR_CLK_SET_SEC_HI_SEC_MASK                    0x0000FFFFu

/* sets PTP time to the staged seconds and these ns */
#define TBR_CLK_SET_NS                                 0x10018u
#define TBR_CLK_SET_NS_NS_SHIFT                        0u
#define TBR_CLK_SET_NS_NS_MASK                         0x3FFFFFFFu

/* PTP fraction; takes the snapshot of both clocks */
#define TBR_CLK_PTP_FRAC                               0x10020u

/* snapshot nanoseconds of PTP time */
#define TBR_CLK_PTP_NS                                 0x10024u
#define TBR_CLK_PTP_NS_RESET                           0x00000000u
#define TBR_CLK_PTP_NS_NS_SHIFT                        0u
#define TBR_CLK_PTP_NS_NS_MASK                         0x3FFFFFFFu

/* snapshot seconds [31:0] of PTP time */
#define TBR_CLK_PTP_SEC_LO                             0x10028u
#define TBR_CLK_PTP_SEC_LO_RESET                       0x00000000u

/* snapshot seconds [47:32] of PTP time */
#define TBR_CLK_PTP_SEC_HI                             0x1002Cu
#define TBR_CLK_PTP_SEC_HI_RESET                       0x00000000u
#define TBR_CLK_PTP_SEC_HI_SEC_SHIFT                   0u
#define TBR_CLK_PTP_SEC_HI_SEC_MASK                    0x0000FFFFu

/* monotonic fraction; takes the snapshot of both clocks */
#define TBR_CLK_MONO_FRAC                              0x10030u

/* snapshot monotonic ns [31:0] */
#define TBR_CLK_MONO_NS_LO                             0x10034u
#define TBR_CLK_MONO_NS_LO_RESET                       0x00000000u

/* snapshot monotonic ns [47:32] */
#define TBR_CLK_MONO_NS_HI                             0x10038u
#define TBR_CLK_MONO_NS_HI_RESET                       0x00000000u
#define TBR_CLK_MONO_NS_HI_NS_SHIFT                    0u
#define TBR_CLK_MONO_NS_HI_NS_MASK                     0x0000FFFFu

/* staged key [31:0] */
#define TBR_CLS_KEY0                                   0x20000u
#define TBR_CLS_KEY0_RESET                             0x00000000u

/* staged key [63:32] */
#define TBR_CLS_KEY1                                   0x20004u
#define TBR_CLS_KEY1_RESET                             0x00000000u

/* staged key [95:64] */
#define TBR_CLS_KEY2                                   0x20008u
#define TBR_CLS_KEY2_RESET                             0x00000000u

/* staged key [111:96] */
#define TBR_CLS_KEY3                                   0x2000Cu
#define TBR_CLS_KEY3_RESET                             0x00000000u
#define TBR_CLS_KEY3_KEY_SHIFT                         0u
#define TBR_CLS_KEY3_KEY_MASK                          0x0000FFFFu

/* staged mask [31:0] */
#define TBR_CLS_MASK0                                  0x20010u
#define TBR_CLS_MASK0_RESET                            0x00000000u

/* staged mask [63:32] */
#define TBR_CLS_MASK1                                  0x20014u
#define TBR_CLS_MASK1_RESET                            0x00000000u

/* staged mask [95:64] */
#define TBR_CLS_MASK2                                  0x20018u
#define TBR_CLS_MASK2_RESET                            0x00000000u

/* staged mask [111:96] */
#define TBR_CLS_MASK3                                  0x2001Cu
#define TBR_CLS_MASK3_RESET                            0x00000000u
#define TBR_CLS_MASK3_MASK_SHIFT                       0u
#define TBR_CLS_MASK3_MASK_MASK                        0x0000FFFFu

/* staged enable and class result */
#define TBR_CLS_RESULT                                 0x20020u
#define TBR_CLS_RESULT_RESET                           0x00000000u
#define TBR_CLS_RESULT_ENABLE_SHIFT                    0u
#define TBR_CLS_RESULT_ENABLE_MASK                     0x00000001u
#define TBR_CLS_RESULT_TO_HOST_SHIFT                   1u
#define TBR_CLS_RESULT_TO_HOST_MASK                    0x00000002u
#define TBR_CLS_RESULT_EXPRESS_SHIFT                   2u
#define TBR_CLS_RESULT_EXPRESS_MASK                    0x00000004u
#define TBR_CLS_RESULT_TCLASS_SHIFT                    3u
#define TBR_CLS_RESULT_TCLASS_MASK                     0x00000038u

/* commit or load of one entry */
#define TBR_CLS_COMMAND                                0x20030u
#define TBR_CLS_COMMAND_INDEX_SHIFT                    0u
#define TBR_CLS_COMMAND_INDEX_MASK                     0x0000007Fu
#define TBR_CLS_COMMAND_TABLE_SHIFT                    8u
#define TBR_CLS_COMMAND_TABLE_MASK                     0x00000100u
#define TBR_CLS_COMMAND_LOAD_SHIFT                     9u
#define TBR_CLS_COMMAND_LOAD_MASK                      0x00000200u

/* results with a class hit */
#define TBR_CLS_HIT_COUNT                              0x20040u
#define TBR_CLS_HIT_COUNT_RESET                        0x00000000u

/* results with a class miss */
#define TBR_CLS_MISS_COUNT                             0x20044u
#define TBR_CLS_MISS_COUNT_RESET                       0x00000000u

/* results with a subscription match */
#define TBR_CLS_SUB_COUNT                              0x20048u
#define TBR_CLS_SUB_COUNT_RESET                        0x00000000u

/* headers dropped */
#define TBR_CLS_DROP_COUNT                             0x2004Cu
#define TBR_CLS_DROP_COUNT_RESET                       0x00000000u

/* duplicate discard enable */
#define TBR_DD_CTRL                                    0x30000u
#define TBR_DD_CTRL_RESET                              0x00000001u
#define TBR_DD_CTRL_ENABLE_SHIFT                       0u
#define TBR_DD_CTRL_ENABLE_MASK                        0x00000001u

/* forget time in ms */
#define TBR_DD_FORGET                                  0x30004u
#define TBR_DD_FORGET_RESET                            0x00000190u
#define TBR_DD_FORGET_MS_SHIFT                         0u
#define TBR_DD_FORGET_MS_MASK                          0x0000FFFFu

/* valid stash entries */
#define TBR_DD_STASH_USED                              0x30008u
#define TBR_DD_STASH_USED_RESET                        0x00000000u
#define TBR_DD_STASH_USED_COUNT_SHIFT                  0u
#define TBR_DD_STASH_USED_COUNT_MASK                   0x0000001Fu

/* duplicates discarded */
#define TBR_DD_DUPLICATE                               0x30010u
#define TBR_DD_DUPLICATE_RESET                         0x00000000u

/* decisions out of the window */
#define TBR_DD_OUT_OF_WINDOW                           0x30014u
#define TBR_DD_OUT_OF_WINDOW_RESET                     0x00000000u

/* PRP frames on the wrong LAN */
#define TBR_DD_WRONG_LAN                               0x30018u
#define TBR_DD_WRONG_LAN_RESET                         0x00000000u

/* new nodes with no room in the table */
#define TBR_DD_TABLE_FULL                              0x3001Cu
#define TBR_DD_TABLE_FULL_RESET                        0x00000000u

/* new nodes entered */
#define TBR_DD_NODE_NEW                                0x30020u
#define TBR_DD_NODE_NEW_RESET                          0x00000000u

/* entries removed by aging */
#define TBR_DD_AGED_OUT                                0x30024u
#define TBR_DD_AGED_OUT_RESET                          0x00000000u

/* sizes of supervision */
#define TBR_SUB_GSUB_INFO                              0x40000u
#define TBR_SUB_GSUB_INFO_RESET                        0x00202080u
#define TBR_SUB_GSUB_INFO_SUBS_SHIFT                   0u
#define TBR_SUB_GSUB_INFO_SUBS_MASK                    0x000000FFu
#define TBR_SUB_GSUB_INFO_MEMBERS_SHIFT                8u
#define TBR_SUB_GSUB_INFO_MEMBERS_MASK                 0x0000FF00u
#define TBR_SUB_GSUB_INFO_EVQ_DEPTH_SHIFT              16u
#define TBR_SUB_GSUB_INFO_EVQ_DEPTH_MASK               0x00FF0000u

/* microsecond counter of the deadlines */
#define TBR_SUB_GSUB_NOW_US                            0x40004u

/* event queue fill and overflow */
#define TBR_SUB_EVQ_STATUS                             0x40010u
#define TBR_SUB_EVQ_STATUS_RESET                       0x00000000u
#define TBR_SUB_EVQ_STATUS_ENTRIES_SHIFT               0u
#define TBR_SUB_EVQ_STATUS_ENTRIES_MASK                0x0000003Fu
#define TBR_SUB_EVQ_STATUS_OVERFLOW_SHIFT              8u
#define TBR_SUB_EVQ_STATUS_OVERFLOW_MASK               0x00000100u

/* head event; the read removes it */
#define TBR_SUB_EVQ_ENTRY0                             0x40014u
#define TBR_SUB_EVQ_ENTRY0_RESET                       0x00000000u
#define TBR_SUB_EVQ_ENTRY0_SUB_SHIFT                   0u
#define TBR_SUB_EVQ_ENTRY0_SUB_MASK                    0x0000007Fu
#define TBR_SUB_EVQ_ENTRY0_CAUSE_SHIFT                 16u
#define TBR_SUB_EVQ_ENTRY0_CAUSE_MASK                  0x00030000u
#define TBR_SUB_EVQ_ENTRY0_QUALITY_SHIFT               24u
#define TBR_SUB_EVQ_ENTRY0_QUALITY_MASK                0x07000000u
#define TBR_SUB_EVQ_ENTRY0_VALID_SHIFT                 31u
#define TBR_SUB_EVQ_ENTRY0_VALID_MASK                  0x80000000u

/* dataset bits of the event */
#define TBR_SUB_EVQ_ENTRY1                             0x40018u
#define TBR_SUB_EVQ_ENTRY1_RESET                       0x00000000u

/* event time nanoseconds */
#define TBR_SUB_EVQ_ENTRY2                             0x4001Cu
#define TBR_SUB_EVQ_ENTRY2_RESET                       0x00000000u
#define TBR_SUB_EVQ_ENTRY2_NS_SHIFT                    0u
#define TBR_SUB_EVQ_ENTRY2_NS_MASK                     0x3FFFFFFFu

/* event time seconds [31:0] */
#define TBR_SUB_EVQ_ENTRY3                             0x40020u
#define TBR_SUB_EVQ_ENTRY3_RESET                       0x00000000u

/* malformed frames */
#define TBR_SUB_CNT_MALFORMED                          0x40040u
#define TBR_SUB_CNT_MALFORMED_RESET                    0x00000000u

/* frames cut off */
#define TBR_SUB_CNT_CUTOFF                             0x40044u
#define TBR_SUB_CNT_CUTOFF_RESET                       0x00000000u

/* frames out of sequence */
#define TBR_SUB_CNT_OUT_OF_SEQ                         0x40048u
#define TBR_SUB_CNT_OUT_OF_SEQ_RESET                   0x00000000u

/* expiries */
#define TBR_SUB_CNT_EXPIRED                            0x4004Cu
#define TBR_SUB_CNT_EXPIRED_RESET                      0x00000000u

/* frames lost to an input overrun */
#define TBR_SUB_CNT_OVERRUN                            0x40050u
#define TBR_SUB_CNT_OVERRUN_RESET                      0x00000000u

/* frames whose start found a walker input buffer full */
#define TBR_SUB_CNT_START_LOST                         0x40054u
#define TBR_SUB_CNT_START_LOST_RESET                   0x00000000u

/* staged enable and member count */
#define TBR_SUB_STG_CONFIG                             0x40100u
#define TBR_SUB_STG_CONFIG_RESET                       0x00000000u
#define TBR_SUB_STG_CONFIG_ENABLE_SHIFT                0u
#define TBR_SUB_STG_CONFIG_ENABLE_MASK                 0x00000001u
#define TBR_SUB_STG_CONFIG_MEMBERS_SHIFT               8u
#define TBR_SUB_STG_CONFIG_MEMBERS_MASK                0x00003F00u

/* staged tags */
#define TBR_SUB_STG_TAGS                               0x40104u
#define TBR_SUB_STG_TAGS_RESET                         0x0000AB61u
#define TBR_SUB_STG_TAGS_PDU_TAG_SHIFT                 0u
#define TBR_SUB_STG_TAGS_PDU_TAG_MASK                  0x000000FFu
#define TBR_SUB_STG_TAGS_DATASET_TAG_SHIFT             8u
#define TBR_SUB_STG_TAGS_DATASET_TAG_MASK              0x0000FF00u

/* staged positions of members 2k and 2k+1 */
#define TBR_SUB_STG_MEMBER(i)                          (0x40140u + 0x4u * (i))
#define TBR_SUB_STG_MEMBER_COUNT                       16u
#define TBR_SUB_STG_MEMBER_RESET                       0x00000000u
#define TBR_SUB_STG_MEMBER_EVEN_SHIFT                  0u
#define TBR_SUB_STG_MEMBER_EVEN_MASK                   0x0000FFFFu
#define TBR_SUB_STG_MEMBER_ODD_SHIFT                   16u
#define TBR_SUB_STG_MEMBER_ODD_MASK                    0xFFFF0000u

/* commit or load of one subscription */
#define TBR_SUB_SUB_COMMAND                            0x40180u
#define TBR_SUB_SUB_COMMAND_SUB_SHIFT                  0u
#define TBR_SUB_SUB_COMMAND_SUB_MASK                   0x0000007Fu
#define TBR_SUB_SUB_COMMAND_COMMAND_SHIFT              8u
#define TBR_SUB_SUB_COMMAND_COMMAND_MASK               0x00000300u

/* status of a subscription; takes the snapshot */
#define TBR_SUB_SUB_STATUS(i)                          (0x41000u + 0x10u * (i))
#define TBR_SUB_SUB_STATUS_COUNT                       128u
#define TBR_SUB_SUB_STATUS_RESET                       0x00000000u
#define TBR_SUB_SUB_STATUS_VALID_SHIFT                 0u
#define TBR_SUB_SUB_STATUS_VALID_MASK                  0x00000001u
#define TBR_SUB_SUB_STATUS_EXPIRED_SHIFT               1u
#define TBR_SUB_SUB_STATUS_EXPIRED_MASK                0x00000002u
#define TBR_SUB_SUB_STATUS_OUT_OF_SEQ_SHIFT            2u
#define TBR_SUB_SUB_STATUS_OUT_OF_SEQ_MASK             0x00000004u
#define TBR_SUB_SUB_STATUS_KNOWN_SHIFT                 4u
#define TBR_SUB_SUB_STATUS_KNOWN_MASK                  0x00000010u
#define TBR_SUB_SUB_STATUS_RUNNING_SHIFT               5u
#define TBR_SUB_SUB_STATUS_RUNNING_MASK                0x00000020u
#define TBR_SUB_SUB_STATUS_ENABLED_SHIFT               8u
#define TBR_SUB_SUB_STATUS_ENABLED_MASK                0x00000100u

/* dataset bits of a subscription */
#define TBR_SUB_SUB_DATASET(i)                         (0x41004u + 0x10u * (i))
#define TBR_SUB_SUB_DATASET_COUNT                      128u
#define TBR_SUB_SUB_DATASET_RESET                      0x00000000u

/* last stNum of a subscription */
#define TBR_SUB_SUB_STNUM(i)                           (0x41008u + 0x10u * (i))
#define TBR_SUB_SUB_STNUM_COUNT                        128u
#define TBR_SUB_SUB_STNUM_RESET                        0x00000000u

/* last sqNum of a subscription */
#define TBR_SUB_SUB_SQNUM(i)                           (0x4100Cu + 0x10u * (i))
#define TBR_SUB_SUB_SQNUM_COUNT                        128u
#define TBR_SUB_SUB_SQNUM_RESET                        0x00000000u

/* lead time in ns */
#define TBR_PUB_LEAD                                   0x50000u
#define TBR_PUB_LEAD_RESET                             0x0000003Au

/* signed seconds added for the T field */
#define TBR_PUB_UTC_OFFSET                             0x50008u
#define TBR_PUB_UTC_OFFSET_RESET                       0x00000000u

/* quality byte of the T field */
#define TBR_PUB_QUALITY                                0x5000Cu
#define TBR_PUB_QUALITY_RESET                          0x00000000u
#define TBR_PUB_QUALITY_QUALITY_SHIFT                  0u
#define TBR_PUB_QUALITY_QUALITY_MASK                   0x000000FFu

/* events issued */
#define TBR_PUB_EVENTS                                 0x50010u
#define TBR_PUB_EVENTS_RESET                           0x00000000u

/* dispatches accepted */
#define TBR_PUB_DISPATCHES                             0x50014u
#define TBR_PUB_DISPATCHES_RESET                       0x00000000u

/* dispatches withdrawn */
#define TBR_PUB_WITHDRAWALS                            0x50018u
#define TBR_PUB_WITHDRAWALS_RESET                      0x00000000u

/* enable bits 31 to 0; takes the snapshot */
#define TBR_PUB_ENABLED_LO                             0x50020u
#define TBR_PUB_ENABLED_LO_RESET                       0x00000000u

/* enable bits 63 to 32 of the snapshot */
#define TBR_PUB_ENABLED_HI                             0x50024u
#define TBR_PUB_ENABLED_HI_RESET                       0x00000000u

/* active bits 31 to 0; takes the snapshot */
#define TBR_PUB_ACTIVE_LO                              0x50028u
#define TBR_PUB_ACTIVE_LO_RESET                        0x00000000u

/* active bits 63 to 32 of the snapshot */
#define TBR_PUB_ACTIVE_HI                              0x5002Cu
#define TBR_PUB_ACTIVE_HI_RESET                        0x00000000u

/* staged LAN mask */
#define TBR_PUB_STG_LANS                               0x50100u
#define TBR_PUB_STG_LANS_RESET                         0x00000000u
#define TBR_PUB_STG_LANS_LANS_SHIFT                    0u
#define TBR_PUB_STG_LANS_LANS_MASK                     0x00000003u

/* staged t_min [31:0] in ns */
#define TBR_PUB_STG_T_MIN_LO                           0x50104u
#define TBR_PUB_STG_T_MIN_LO_RESET                     0x00000000u

/* staged t_min [35:32] */
#define TBR_PUB_STG_T_MIN_HI                           0x50108u
#define TBR_PUB_STG_T_MIN_HI_RESET                     0x00000000u
#define TBR_PUB_STG_T_MIN_HI_T_MIN_SHIFT               0u
#define TBR_PUB_STG_T_MIN_HI_T_MIN_MASK                0x0000000Fu

/* staged t_max [31:0] in ns */
#define TBR_PUB_STG_T_MAX_LO                           0x5010Cu
#define TBR_PUB_STG_T_MAX_LO_RESET                     0x00000000u

/* staged t_max [35:32] */
#define TBR_PUB_STG_T_MAX_HI                           0x50110u
#define TBR_PUB_STG_T_MAX_HI_RESET                     0x00000000u
#define TBR_PUB_STG_T_MAX_HI_T_MAX_SHIFT               0u
#define TBR_PUB_STG_T_MAX_HI_T_MAX_MASK                0x0000000Fu

/* staged TAL multiplier */
#define TBR_PUB_STG_TAL_MULT                           0x50114u
#define TBR_PUB_STG_TAL_MULT_RESET                     0x00000000u
#define TBR_PUB_STG_TAL_MULT_MULT_SHIFT                0u
#define TBR_PUB_STG_TAL_MULT_MULT_MASK                 0x000000FFu

/* staged stNum and sqNum offsets */
#define TBR_PUB_STG_OFF_A                              0x50118u
#define TBR_PUB_STG_OFF_A_RESET                        0x00000000u
#define TBR_PUB_STG_OFF_A_OFF_STNUM_SHIFT              0u
#define TBR_PUB_STG_OFF_A_OFF_STNUM_MASK               0x000001FFu
#define TBR_PUB_STG_OFF_A_OFF_SQNUM_SHIFT              16u
#define TBR_PUB_STG_OFF_A_OFF_SQNUM_MASK               0x01FF0000u

/* staged TAL and T offsets */
#define TBR_PUB_STG_OFF_B                              0x5011Cu
#define TBR_PUB_STG_OFF_B_RESET                        0x00000000u
#define TBR_PUB_STG_OFF_B_OFF_TAL_SHIFT                0u
#define TBR_PUB_STG_OFF_B_OFF_TAL_MASK                 0x000001FFu
#define TBR_PUB_STG_OFF_B_OFF_T_SHIFT                  16u
#define TBR_PUB_STG_OFF_B_OFF_T_MASK                   0x01FF0000u

/* staged template length */
#define TBR_PUB_STG_LENGTH                             0x50120u
#define TBR_PUB_STG_LENGTH_RESET                       0x00000000u
#define TBR_PUB_STG_LENGTH_LENGTH_SHIFT                0u
#define TBR_PUB_STG_LENGTH_LENGTH_MASK                 0x000003FFu

/* staged trip binding */
#define TBR_PUB_STG_TRIP                               0x50124u
#define TBR_PUB_STG_TRIP_RESET                         0x00000000u
#define TBR_PUB_STG_TRIP_INPUT_SHIFT                   0u
#define TBR_PUB_STG_TRIP_INPUT_MASK                    0x00000007u
#define TBR_PUB_STG_TRIP_BOUND_SHIFT                   8u
#define TBR_PUB_STG_TRIP_BOUND_MASK                    0x00000100u

/* stNum for PRESET */
#define TBR_PUB_STG_ST_NUM                             0x50128u
#define TBR_PUB_STG_ST_NUM_RESET                       0x00000000u

/* sqNum for PRESET */
#define TBR_PUB_STG_SQ_NUM                             0x5012Cu
#define TBR_PUB_STG_SQ_NUM_RESET                       0x00000000u

/* commits the staged configuration */
#define TBR_PUB_COMMIT                                 0x50200u
#define TBR_PUB_COMMIT_PUB_SHIFT                       0u
#define TBR_PUB_COMMIT_PUB_MASK                        0x0000003Fu

/* enables a publication */
#define TBR_PUB_ENABLE                                 0x50204u
#define TBR_PUB_ENABLE_PUB_SHIFT                       0u
#define TBR_PUB_ENABLE_PUB_MASK                        0x0000003Fu

/* disables a publication */
#define TBR_PUB_DISABLE                                0x50208u
#define TBR_PUB_DISABLE_PUB_SHIFT                      0u
#define TBR_PUB_DISABLE_PUB_MASK                       0x0000003Fu

/* raises an event */
#define TBR_PUB_EVENT                                  0x5020Cu
#define TBR_PUB_EVENT_PUB_SHIFT                        0u
#define TBR_PUB_EVENT_PUB_MASK                         0x0000003Fu

/* restarts the schedule of the current state */
#define TBR_PUB_RESUME                                 0x50210u
#define TBR_PUB_RESUME_PUB_SHIFT                       0u
#define TBR_PUB_RESUME_PUB_MASK                        0x0000003Fu

/* writes the staged stNum and sqNum */
#define TBR_PUB_PRESET                                 0x50214u
#define TBR_PUB_PRESET_PUB_SHIFT                       0u
#define TBR_PUB_PRESET_PUB_MASK                        0x0000003Fu

/* stNum; takes the snapshot of the block */
#define TBR_PUB_ST_NUM(i)                              (0x51000u + 0x80u * (i))
#define TBR_PUB_ST_NUM_COUNT                           64u
#define TBR_PUB_ST_NUM_RESET                           0x00000000u

/* sqNum of the next copy */
#define TBR_PUB_SQ_NUM(i)                              (0x51004u + 0x80u * (i))
#define TBR_PUB_SQ_NUM_COUNT                           64u
#define TBR_PUB_SQ_NUM_RESET                           0x00000000u

/* schedule state */
#define TBR_PUB_SCHED(i)                               (0x51008u + 0x80u * (i))
#define TBR_PUB_SCHED_COUNT                            64u
#define TBR_PUB_SCHED_RESET                            0x00000000u
#define TBR_PUB_SCHED_K_SHIFT                          0u
#define TBR_PUB_SCHED_K_MASK                           0x0000003Fu
#define TBR_PUB_SCHED_CAP_SHIFT                        8u
#define TBR_PUB_SCHED_CAP_MASK                         0x00000100u
#define TBR_PUB_SCHED_ACTIVE_SHIFT                     16u
#define TBR_PUB_SCHED_ACTIVE_MASK                      0x00010000u
#define TBR_PUB_SCHED_ENABLED_SHIFT                    17u
#define TBR_PUB_SCHED_ENABLED_MASK                     0x00020000u
#define TBR_PUB_SCHED_PENDING_SHIFT                    18u
#define TBR_PUB_SCHED_PENDING_MASK                     0x00040000u

/* due time of the next copy [31:0] */
#define TBR_PUB_DUE_LO(i)                              (0x5100Cu + 0x80u * (i))
#define TBR_PUB_DUE_LO_COUNT                           64u
#define TBR_PUB_DUE_LO_RESET                           0x00000000u

/* due time of the next copy [47:32] */
#define TBR_PUB_DUE_HI(i)                              (0x51010u + 0x80u * (i))
#define TBR_PUB_DUE_HI_COUNT                           64u
#define TBR_PUB_DUE_HI_RESET                           0x00000000u
#define TBR_PUB_DUE_HI_DUE_SHIFT                       0u
#define TBR_PUB_DUE_HI_DUE_MASK                        0x0000FFFFu

/* TAL of the next copy in ms */
#define TBR_PUB_TAL(i)                                 (0x51014u + 0x80u * (i))
#define TBR_PUB_TAL_COUNT                              64u
#define TBR_PUB_TAL_RESET                              0x00000000u

/* interval after the next copy [31:0] */
#define TBR_PUB_STEP_LO(i)                             (0x51018u + 0x80u * (i))
#define TBR_PUB_STEP_LO_COUNT                          64u
#define TBR_PUB_STEP_LO_RESET                          0x00000000u

/* interval after the next copy [35:32] */
#define TBR_PUB_STEP_HI(i)                             (0x5101Cu + 0x80u * (i))
#define TBR_PUB_STEP_HI_COUNT                          64u
#define TBR_PUB_STEP_HI_RESET                          0x00000000u
#define TBR_PUB_STEP_HI_STEP_SHIFT                     0u
#define TBR_PUB_STEP_HI_STEP_MASK                      0x0000000Fu

/* T field UTC seconds */
#define TBR_PUB_T_SEC(i)                               (0x51020u + 0x80u * (i))
#define TBR_PUB_T_SEC_COUNT                            64u
#define TBR_PUB_T_SEC_RESET                            0x00000000u

/* T field fraction and quality */
#define TBR_PUB_T_FRAC(i)                              (0x51024u + 0x80u * (i))
#define TBR_PUB_T_FRAC_COUNT                           64u
#define TBR_PUB_T_FRAC_RESET                           0x00000000u
#define TBR_PUB_T_FRAC_QUALITY_SHIFT                   0u
#define TBR_PUB_T_FRAC_QUALITY_MASK                    0x000000FFu
#define TBR_PUB_T_FRAC_FRACTION_SHIFT                  8u
#define TBR_PUB_T_FRAC_FRACTION_MASK                   0xFFFFFF00u

/* event time [31:0] */
#define TBR_PUB_EVENT_TIME_LO(i)                       (0x51028u + 0x80u * (i))
#define TBR_PUB_EVENT_TIME_LO_COUNT                    64u
#define TBR_PUB_EVENT_TIME_LO_RESET                    0x00000000u

/* event time [47:32] */
#define TBR_PUB_EVENT_TIME_HI(i)                       (0x5102Cu + 0x80u * (i))
#define TBR_PUB_EVENT_TIME_HI_COUNT                    64u
#define TBR_PUB_EVENT_TIME_HI_RESET                    0x00000000u
#define TBR_PUB_EVENT_TIME_HI_TIME_SHIFT               0u
#define TBR_PUB_EVENT_TIME_HI_TIME_MASK                0x0000FFFFu

/* configuration as STG_LANS */
#define TBR_PUB_CFG_LANS(i)                            (0x51040u + 0x80u * (i))
#define TBR_PUB_CFG_LANS_COUNT                         64u
#define TBR_PUB_CFG_LANS_RESET                         0x00000000u

/* configuration as STG_T_MIN_LO */
#define TBR_PUB_CFG_T_MIN_LO(i)                        (0x51044u + 0x80u * (i))
#define TBR_PUB_CFG_T_MIN_LO_COUNT                     64u
#define TBR_PUB_CFG_T_MIN_LO_RESET                     0x00000000u

/* configuration as STG_T_MIN_HI */
#define TBR_PUB_CFG_T_MIN_HI(i)                        (0x51048u + 0x80u * (i))
#define TBR_PUB_CFG_T_MIN_HI_COUNT                     64u
#define TBR_PUB_CFG_T_MIN_HI_RESET                     0x00000000u

/* configuration as STG_T_MAX_LO */
#define TBR_PUB_CFG_T_MAX_LO(i)                        (0x5104Cu + 0x80u * (i))
#define TBR_PUB_CFG_T_MAX_LO_COUNT                     64u
#define TBR_PUB_CFG_T_MAX_LO_RESET                     0x00000000u

/* configuration as STG_T_MAX_HI */
#define TBR_PUB_CFG_T_MAX_HI(i)                        (0x51050u + 0x80u * (i))
#define TBR_PUB_CFG_T_MAX_HI_COUNT                     64u
#define TBR_PUB_CFG_T_MAX_HI_RESET                     0x00000000u

/* configuration as STG_TAL_MULT */
#define TBR_PUB_CFG_TAL_MULT(i)                        (0x51054u + 0x80u * (i))
#define TBR_PUB_CFG_TAL_MULT_COUNT                     64u
#define TBR_PUB_CFG_TAL_MULT_RESET                     0x00000000u

/* configuration as STG_OFF_A */
#define TBR_PUB_CFG_OFF_A(i)                           (0x51058u + 0x80u * (i))
#define TBR_PUB_CFG_OFF_A_COUNT                        64u
#define TBR_PUB_CFG_OFF_A_RESET                        0x00000000u

/* configuration as STG_OFF_B */
#define TBR_PUB_CFG_OFF_B(i)                           (0x5105Cu + 0x80u * (i))
#define TBR_PUB_CFG_OFF_B_COUNT                        64u
#define TBR_PUB_CFG_OFF_B_RESET                        0x00000000u

/* configuration as STG_LENGTH */
#define TBR_PUB_CFG_LENGTH(i)                          (0x51060u + 0x80u * (i))
#define TBR_PUB_CFG_LENGTH_COUNT                       64u
#define TBR_PUB_CFG_LENGTH_RESET                       0x00000000u

/* configuration as STG_TRIP */
#define TBR_PUB_CFG_TRIP(i)                            (0x51064u + 0x80u * (i))
#define TBR_PUB_CFG_TRIP_COUNT                         64u
#define TBR_PUB_CFG_TRIP_RESET                         0x00000000u

/* LAN and link enables */
#define TBR_TX_LAN_CTRL                                0x60000u
#define TBR_TX_LAN_CTRL_RESET                          0x00000000u
#define TBR_TX_LAN_CTRL_EN_A_SHIFT                     0u
#define TBR_TX_LAN_CTRL_EN_A_MASK                      0x00000001u
#define TBR_TX_LAN_CTRL_EN_B_SHIFT                     1u
#define TBR_TX_LAN_CTRL_EN_B_MASK                      0x00000002u
#define TBR_TX_LAN_CTRL_LINK_A_SHIFT                   8u
#define TBR_TX_LAN_CTRL_LINK_A_MASK                    0x00000100u
#define TBR_TX_LAN_CTRL_LINK_B_SHIFT                   9u
#define TBR_TX_LAN_CTRL_LINK_B_MASK                    0x00000200u

/* LAN up and transmit clock alive */
#define TBR_TX_LAN_STATUS                              0x60004u
#define TBR_TX_LAN_STATUS_UP_A_SHIFT                   0u
#define TBR_TX_LAN_STATUS_UP_A_MASK                    0x00000001u
#define TBR_TX_LAN_STATUS_UP_B_SHIFT                   1u
#define TBR_TX_LAN_STATUS_UP_B_MASK                    0x00000002u
#define TBR_TX_LAN_STATUS_CLK_A_SHIFT                  8u
#define TBR_TX_LAN_STATUS_CLK_A_MASK                   0x00000100u
#define TBR_TX_LAN_STATUS_CLK_B_SHIFT                  9u
#define TBR_TX_LAN_STATUS_CLK_B_MASK                   0x00000200u

/* transmit PHY delay of LAN A */
#define TBR_TX_PHY_DELAY_A                             0x60008u
#define TBR_TX_PHY_DELAY_A_RESET                       0x00000000u
#define TBR_TX_PHY_DELAY_A_NS_SHIFT                    0u
#define TBR_TX_PHY_DELAY_A_NS_MASK                     0x0000FFFFu

/* transmit PHY delay of LAN B */
#define TBR_TX_PHY_DELAY_B                             0x6000Cu
#define TBR_TX_PHY_DELAY_B_RESET                       0x00000000u
#define TBR_TX_PHY_DELAY_B_NS_SHIFT                    0u
#define TBR_TX_PHY_DELAY_B_NS_MASK                     0x0000FFFFu

/* transmit interrupt status */
#define TBR_TX_IRQ_STATUS                              0x60010u
#define TBR_TX_IRQ_STATUS_TS_A_SHIFT                   0u
#define TBR_TX_IRQ_STATUS_TS_A_MASK                    0x00000001u
#define TBR_TX_IRQ_STATUS_TS_B_SHIFT                   1u
#define TBR_TX_IRQ_STATUS_TS_B_MASK                    0x00000002u
#define TBR_TX_IRQ_STATUS_UNDERRUN_A_SHIFT             2u
#define TBR_TX_IRQ_STATUS_UNDERRUN_A_MASK              0x00000004u
#define TBR_TX_IRQ_STATUS_UNDERRUN_B_SHIFT             3u
#define TBR_TX_IRQ_STATUS_UNDERRUN_B_MASK              0x00000008u
#define TBR_TX_IRQ_STATUS_DOWN_A_SHIFT                 4u
#define TBR_TX_IRQ_STATUS_DOWN_A_MASK                  0x00000010u
#define TBR_TX_IRQ_STATUS_DOWN_B_SHIFT                 5u
#define TBR_TX_IRQ_STATUS_DOWN_B_MASK                  0x00000020u
#define TBR_TX_IRQ_STATUS_HOST_DROP_SHIFT              6u
#define TBR_TX_IRQ_STATUS_HOST_DROP_MASK               0x00000040u
#define TBR_TX_IRQ_STATUS_COMMIT_DONE_SHIFT            7u
#define TBR_TX_IRQ_STATUS_COMMIT_DONE_MASK             0x00000080u
#define TBR_TX_IRQ_STATUS_TS_LOST_A_SHIFT              8u
#define TBR_TX_IRQ_STATUS_TS_LOST_A_MASK               0x00000100u
#define TBR_TX_IRQ_STATUS_TS_LOST_B_SHIFT              9u
#define TBR_TX_IRQ_STATUS_TS_LOST_B_MASK               0x00000200u

/* transmit interrupt enables */
#define TBR_TX_IRQ_ENABLE                              0x60014u
#define TBR_TX_IRQ_ENABLE_RESET                        0x00000000u
#define TBR_TX_IRQ_ENABLE_TS_A_SHIFT                   0u
#define TBR_TX_IRQ_ENABLE_TS_A_MASK                    0x00000001u
#define TBR_TX_IRQ_ENABLE_TS_B_SHIFT                   1u
#define TBR_TX_IRQ_ENABLE_TS_B_MASK                    0x00000002u
#define TBR_TX_IRQ_ENABLE_UNDERRUN_A_SHIFT             2u
#define TBR_TX_IRQ_ENABLE_UNDERRUN_A_MASK              0x00000004u
#define TBR_TX_IRQ_ENABLE_UNDERRUN_B_SHIFT             3u
#define TBR_TX_IRQ_ENABLE_UNDERRUN_B_MASK              0x00000008u
#define TBR_TX_IRQ_ENABLE_DOWN_A_SHIFT                 4u
#define TBR_TX_IRQ_ENABLE_DOWN_A_MASK                  0x00000010u
#define TBR_TX_IRQ_ENABLE_DOWN_B_SHIFT                 5u
#define TBR_TX_IRQ_ENABLE_DOWN_B_MASK                  0x00000020u
#define TBR_TX_IRQ_ENABLE_HOST_DROP_SHIFT              6u
#define TBR_TX_IRQ_ENABLE_HOST_DROP_MASK               0x00000040u
#define TBR_TX_IRQ_ENABLE_COMMIT_DONE_SHIFT            7u
#define TBR_TX_IRQ_ENABLE_COMMIT_DONE_MASK             0x00000080u
#define TBR_TX_IRQ_ENABLE_TS_LOST_A_SHIFT              8u
#define TBR_TX_IRQ_ENABLE_TS_LOST_A_MASK               0x00000100u
#define TBR_TX_IRQ_ENABLE_TS_LOST_B_SHIFT              9u
#define TBR_TX_IRQ_ENABLE_TS_LOST_B_MASK               0x00000200u

/* copies the staging buffer into a template slot */
#define TBR_TX_TPL_COMMIT                              0x60020u
#define TBR_TX_TPL_COMMIT_SLOT_SHIFT                   0u
#define TBR_TX_TPL_COMMIT_SLOT_MASK                    0x0000003Fu

/* template copy status */
#define TBR_TX_TPL_STATUS                              0x60024u
#define TBR_TX_TPL_STATUS_RESET                        0x00000000u
#define TBR_TX_TPL_STATUS_BUSY_SHIFT                   0u
#define TBR_TX_TPL_STATUS_BUSY_MASK                    0x00000001u
#define TBR_TX_TPL_STATUS_COPYING_SHIFT                1u
#define TBR_TX_TPL_STATUS_COPYING_MASK                 0x00000002u
#define TBR_TX_TPL_STATUS_SLOT_SHIFT                   8u
#define TBR_TX_TPL_STATUS_SLOT_MASK                    0x00003F00u

/* frames whose SFD was sent on LAN A */
#define TBR_TX_TX_FRAMES_A                             0x60040u
#define TBR_TX_TX_FRAMES_A_RESET                       0x00000000u

/* frames whose SFD was sent on LAN B */
#define TBR_TX_TX_FRAMES_B                             0x60044u
#define TBR_TX_TX_FRAMES_B_RESET                       0x00000000u

/* preambles on LAN A without a frame */
#define TBR_TX_FRAGMENTS_A                             0x60048u
#define TBR_TX_FRAGMENTS_A_RESET                       0x00000000u

/* preambles on LAN B without a frame */
#define TBR_TX_FRAGMENTS_B                             0x6004Cu
#define TBR_TX_FRAGMENTS_B_RESET                       0x00000000u

/* frames on LAN A ended by an underrun */
#define TBR_TX_UNDERRUNS_A                             0x60050u
#define TBR_TX_UNDERRUNS_A_RESET                       0x00000000u

/* frames on LAN B ended by an underrun */
#define TBR_TX_UNDERRUNS_B                             0x60054u
#define TBR_TX_UNDERRUNS_B_RESET                       0x00000000u

/* host frames dropped for length or tkeep */
#define TBR_TX_HOST_ERRORS                             0x60058u
#define TBR_TX_HOST_ERRORS_RESET                       0x00000000u

/* host frames dropped with no LAN up */
#define TBR_TX_HOST_DISCARDS                           0x6005Cu
#define TBR_TX_HOST_DISCARDS_RESET                     0x00000000u

/* cancels that took effect */
#define TBR_TX_CANCELS                                 0x60060u
#define TBR_TX_CANCELS_RESET                           0x00000000u

/* dispatches accepted without a frame */
#define TBR_TX_DISPATCH_DROPS                          0x60064u
#define TBR_TX_DISPATCH_DROPS_RESET                    0x00000000u

/* host frames queued */
#define TBR_TX_HOST_FRAMES                             0x60068u
#define TBR_TX_HOST_FRAMES_RESET                       0x00000000u

/* dispatches that started a build */
#define TBR_TX_DISPATCHES                              0x6006Cu
#define TBR_TX_DISPATCHES_RESET                        0x00000000u

/* oldest egress stamp of LAN A; takes it out of the FIFO */
#define TBR_TX_TS_A_TAG                                0x60080u
#define TBR_TX_TS_A_TAG_RESET                          0x00000000u
#define TBR_TX_TS_A_TAG_TAG_SHIFT                      0u
#define TBR_TX_TS_A_TAG_TAG_MASK                       0x000000FFu
#define TBR_TX_TS_A_TAG_LOST_SHIFT                     30u
#define TBR_TX_TS_A_TAG_LOST_MASK                      0x40000000u
#define TBR_TX_TS_A_TAG_VALID_SHIFT                    31u
#define TBR_TX_TS_A_TAG_VALID_MASK                     0x80000000u

/* nanoseconds of that stamp */
#define TBR_TX_TS_A_NS                                 0x60084u
#define TBR_TX_TS_A_NS_RESET                           0x00000000u
#define TBR_TX_TS_A_NS_NS_SHIFT                        0u
#define TBR_TX_TS_A_NS_NS_MASK                         0x3FFFFFFFu

/* seconds [31:0] of that stamp */
#define TBR_TX_TS_A_SEC_LO                             0x60088u
#define TBR_TX_TS_A_SEC_LO_RESET                       0x00000000u

/* seconds [47:32] of that stamp */
#define TBR_TX_TS_A_SEC_HI                             0x6008Cu
#define TBR_TX_TS_A_SEC_HI_RESET                       0x00000000u
#define TBR_TX_TS_A_SEC_HI_SEC_SHIFT                   0u
#define TBR_TX_TS_A_SEC_HI_SEC_MASK                    0x0000FFFFu

/* oldest egress stamp of LAN B; takes it out of the FIFO */
#define TBR_TX_TS_B_TAG                                0x60090u
#define TBR_TX_TS_B_TAG_RESET                          0x00000000u
#define TBR_TX_TS_B_TAG_TAG_SHIFT                      0u
#define TBR_TX_TS_B_TAG_TAG_MASK                       0x000000FFu
#define TBR_TX_TS_B_TAG_LOST_SHIFT                     30u
#define TBR_TX_TS_B_TAG_LOST_MASK                      0x40000000u
#define TBR_TX_TS_B_TAG_VALID_SHIFT                    31u
#define TBR_TX_TS_B_TAG_VALID_MASK                     0x80000000u

/* nanoseconds of that stamp */
#define TBR_TX_TS_B_NS                                 0x60094u
#define TBR_TX_TS_B_NS_RESET                           0x00000000u
#define TBR_TX_TS_B_NS_NS_SHIFT                        0u
#define TBR_TX_TS_B_NS_NS_MASK                         0x3FFFFFFFu

/* seconds [31:0] of that stamp */
#define TBR_TX_TS_B_SEC_LO                             0x60098u
#define TBR_TX_TS_B_SEC_LO_RESET                       0x00000000u

/* seconds [47:32] of that stamp */
#define TBR_TX_TS_B_SEC_HI                             0x6009Cu
#define TBR_TX_TS_B_SEC_HI_RESET                       0x00000000u
#define TBR_TX_TS_B_SEC_HI_SEC_SHIFT                   0u
#define TBR_TX_TS_B_SEC_HI_SEC_MASK                    0x0000FFFFu

/* last egress stamp of LAN A; takes the snapshot */
#define TBR_TX_LAST_A_NS                               0x600A0u
#define TBR_TX_LAST_A_NS_RESET                         0x00000000u
#define TBR_TX_LAST_A_NS_VALID_SHIFT                   31u
#define TBR_TX_LAST_A_NS_VALID_MASK                    0x80000000u
#define TBR_TX_LAST_A_NS_NS_SHIFT                      0u
#define TBR_TX_LAST_A_NS_NS_MASK                       0x3FFFFFFFu

/* seconds [31:0] of the snapshot */
#define TBR_TX_LAST_A_SEC_LO                           0x600A4u
#define TBR_TX_LAST_A_SEC_LO_RESET                     0x00000000u

/* seconds [47:32] of the snapshot */
#define TBR_TX_LAST_A_SEC_HI                           0x600A8u
#define TBR_TX_LAST_A_SEC_HI_RESET                     0x00000000u
#define TBR_TX_LAST_A_SEC_HI_SEC_SHIFT                 0u
#define TBR_TX_LAST_A_SEC_HI_SEC_MASK                  0x0000FFFFu

/* last egress stamp of LAN B; takes the snapshot */
#define TBR_TX_LAST_B_NS                               0x600B0u
#define TBR_TX_LAST_B_NS_RESET                         0x00000000u
#define TBR_TX_LAST_B_NS_VALID_SHIFT                   31u
#define TBR_TX_LAST_B_NS_VALID_MASK                    0x80000000u
#define TBR_TX_LAST_B_NS_NS_SHIFT                      0u
#define TBR_TX_LAST_B_NS_NS_MASK                       0x3FFFFFFFu

/* seconds [31:0] of the snapshot */
#define TBR_TX_LAST_B_SEC_LO                           0x600B4u
#define TBR_TX_LAST_B_SEC_LO_RESET                     0x00000000u

/* seconds [47:32] of the snapshot */
#define TBR_TX_LAST_B_SEC_HI                           0x600B8u
#define TBR_TX_LAST_B_SEC_HI_RESET                     0x00000000u
#define TBR_TX_LAST_B_SEC_HI_SEC_SHIFT                 0u
#define TBR_TX_LAST_B_SEC_HI_SEC_MASK                  0x0000FFFFu

/* template staging buffer; word i holds bytes 4i to 4i+3 */
#define TBR_TX_TPL_STAGE(i)                            (0x61000u + 0x4u * (i))
#define TBR_TX_TPL_STAGE_COUNT                         128u

#endif

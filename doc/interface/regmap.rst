.. This file is written by dv/scripts/gen_regs.py from the register list


Window 0 (``tbr_regs``)
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 0 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x00000
     - ID
     - RO
     - 0x54425250
     - block identification
   * - 0x00004
     - VERSION
     - RO
     - 0x00010000
     - version of the register map
   * - 0x00008
     - SCRATCH
     - RW
     - 0x00000000
     - scratch word for software
   * - 0x00010
     - IRQ_STATUS
     - RW1C
     - 0x00000000
     - interrupt status
   * - 0x00014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - interrupt enables
   * - 0x00018
     - RX_HEADROOM
     - RW
     - 0x00000C80
     - ring fill limit for normal frames
   * - 0x00020
     - RING_STATUS_A
     - RO
     - 0x00000000
     - host ring of LAN A
   * - 0x00024
     - RING_STATUS_B
     - RO
     - 0x00000000
     - host ring of LAN B
   * - 0x00030
     - PHY_DELAY_A
     - RW
     - 0x00000000
     - receive PHY delay of LAN A
   * - 0x00034
     - PHY_DELAY_B
     - RW
     - 0x00000000
     - receive PHY delay of LAN B
   * - 0x00040
     - TS_A_NS
     - RO
     - 0x00000000
     - ingress stamp of LAN A; takes the snapshot
   * - 0x00044
     - TS_A_SEC_LO
     - RO
     - 0x00000000
     - ingress stamp of LAN A; seconds [31:0]
   * - 0x00048
     - TS_A_SEC_HI
     - RO
     - 0x00000000
     - ingress stamp of LAN A; seconds [47:32]
   * - 0x00050
     - TS_B_NS
     - RO
     - 0x00000000
     - ingress stamp of LAN B; takes the snapshot
   * - 0x00054
     - TS_B_SEC_LO
     - RO
     - 0x00000000
     - ingress stamp of LAN B; seconds [31:0]
   * - 0x00058
     - TS_B_SEC_HI
     - RO
     - 0x00000000
     - ingress stamp of LAN B; seconds [47:32]
   * - 0x00100
     - RX_GOOD_A
     - RO, WC
     - 0x00000000
     - good frames of LAN A
   * - 0x00104
     - RX_CRC_ERR_A
     - RO, WC
     - 0x00000000
     - frames of LAN A with a CRC error
   * - 0x00108
     - RX_RX_ER_A
     - RO, WC
     - 0x00000000
     - frames of LAN A with rx_er
   * - 0x0010C
     - RX_RUNT_A
     - RO, WC
     - 0x00000000
     - runt frames of LAN A
   * - 0x00110
     - RX_OVERSIZE_A
     - RO, WC
     - 0x00000000
     - oversize frames of LAN A
   * - 0x00114
     - RX_OVERFLOW_A
     - RO, WC
     - 0x00000000
     - frames of LAN A cut by a full port FIFO
   * - 0x00118
     - RX_ABORT_A
     - RO, WC
     - 0x00000000
     - frames of LAN A ended by a reset or flush
   * - 0x0011C
     - HOST_DROP_ROOM_A
     - RO, WC
     - 0x00000000
     - host frames of LAN A dropped for room
   * - 0x00120
     - HOST_DROP_HEADROOM_A
     - RO, WC
     - 0x00000000
     - host frames of LAN A dropped above the headroom
   * - 0x00124
     - HOST_PRP_A
     - RO, WC
     - 0x00000000
     - PRP frames of LAN A accepted for the host
   * - 0x00128
     - HOST_NON_PRP_A
     - RO, WC
     - 0x00000000
     - other frames of LAN A accepted for the host
   * - 0x0012C
     - DD_DISCARD_A
     - RO, WC
     - 0x00000000
     - frames of LAN A refused by their verdict
   * - 0x00180
     - RX_GOOD_B
     - RO, WC
     - 0x00000000
     - good frames of LAN B
   * - 0x00184
     - RX_CRC_ERR_B
     - RO, WC
     - 0x00000000
     - frames of LAN B with a CRC error
   * - 0x00188
     - RX_RX_ER_B
     - RO, WC
     - 0x00000000
     - frames of LAN B with rx_er
   * - 0x0018C
     - RX_RUNT_B
     - RO, WC
     - 0x00000000
     - runt frames of LAN B
   * - 0x00190
     - RX_OVERSIZE_B
     - RO, WC
     - 0x00000000
     - oversize frames of LAN B
   * - 0x00194
     - RX_OVERFLOW_B
     - RO, WC
     - 0x00000000
     - frames of LAN B cut by a full port FIFO
   * - 0x00198
     - RX_ABORT_B
     - RO, WC
     - 0x00000000
     - frames of LAN B ended by a reset or flush
   * - 0x0019C
     - HOST_DROP_ROOM_B
     - RO, WC
     - 0x00000000
     - host frames of LAN B dropped for room
   * - 0x001A0
     - HOST_DROP_HEADROOM_B
     - RO, WC
     - 0x00000000
     - host frames of LAN B dropped above the headroom
   * - 0x001A4
     - HOST_PRP_B
     - RO, WC
     - 0x00000000
     - PRP frames of LAN B accepted for the host
   * - 0x001A8
     - HOST_NON_PRP_B
     - RO, WC
     - 0x00000000
     - other frames of LAN B accepted for the host
   * - 0x001AC
     - DD_DISCARD_B
     - RO, WC
     - 0x00000000
     - frames of LAN B refused by their verdict

Window 1 (``tbr_clk``)
~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 1 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x10000
     - RATE_FRAC
     - RW
     - 0xBD37A6F5
     - rate fraction; staged until RATE_NS is written
   * - 0x10004
     - RATE_NS
     - RW
     - 0x00000001
     - rate nanoseconds; puts the rate in force
   * - 0x10008
     - STEP_NS
     - WO
     - undefined or changing
     - signed step of PTP time in ns
   * - 0x10010
     - SET_SEC_LO
     - RW
     - 0x00000000
     - staged seconds [31:0]
   * - 0x10014
     - SET_SEC_HI
     - RW
     - 0x00000000
     - staged seconds [47:32]
   * - 0x10018
     - SET_NS
     - WO
     - undefined or changing
     - sets PTP time to the staged seconds and these ns
   * - 0x10020
     - PTP_FRAC
     - RO
     - undefined or changing
     - PTP fraction; takes the snapshot of both clocks
   * - 0x10024
     - PTP_NS
     - RO
     - 0x00000000
     - snapshot nanoseconds of PTP time
   * - 0x10028
     - PTP_SEC_LO
     - RO
     - 0x00000000
     - snapshot seconds [31:0] of PTP time
   * - 0x1002C
     - PTP_SEC_HI
     - RO
     - 0x00000000
     - snapshot seconds [47:32] of PTP time
   * - 0x10030
     - MONO_FRAC
     - RO
     - undefined or changing
     - monotonic fraction; takes the snapshot of both clocks
   * - 0x10034
     - MONO_NS_LO
     - RO
     - 0x00000000
     - snapshot monotonic ns [31:0]
   * - 0x10038
     - MONO_NS_HI
     - RO
     - 0x00000000
     - snapshot monotonic ns [47:32]

Window 2 (``tbr_classify``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 2 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x20000
     - KEY0
     - RW
     - 0x00000000
     - staged key [31:0]
   * - 0x20004
     - KEY1
     - RW
     - 0x00000000
     - staged key [63:32]
   * - 0x20008
     - KEY2
     - RW
     - 0x00000000
     - staged key [95:64]
   * - 0x2000C
     - KEY3
     - RW
     - 0x00000000
     - staged key [111:96]
   * - 0x20010
     - MASK0
     - RW
     - 0x00000000
     - staged mask [31:0]
   * - 0x20014
     - MASK1
     - RW
     - 0x00000000
     - staged mask [63:32]
   * - 0x20018
     - MASK2
     - RW
     - 0x00000000
     - staged mask [95:64]
   * - 0x2001C
     - MASK3
     - RW
     - 0x00000000
     - staged mask [111:96]
   * - 0x20020
     - RESULT
     - RW
     - 0x00000000
     - staged enable and class result
   * - 0x20030
     - COMMAND
     - WO
     - undefined or changing
     - commit or load of one entry
   * - 0x20040
     - HIT_COUNT
     - RO
     - 0x00000000
     - results with a class hit
   * - 0x20044
     - MISS_COUNT
     - RO
     - 0x00000000
     - results with a class miss
   * - 0x20048
     - SUB_COUNT
     - RO
     - 0x00000000
     - results with a subscription match
   * - 0x2004C
     - DROP_COUNT
     - RO
     - 0x00000000
     - headers dropped

Window 3 (``tbr_dd``)
~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 3 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x30000
     - CTRL
     - RW
     - 0x00000001
     - duplicate discard enable
   * - 0x30004
     - FORGET
     - RW
     - 0x00000190
     - forget time in ms
   * - 0x30008
     - STASH_USED
     - RO
     - 0x00000000
     - valid stash entries
   * - 0x30010
     - DUPLICATE
     - RO, WC
     - 0x00000000
     - duplicates discarded
   * - 0x30014
     - OUT_OF_WINDOW
     - RO, WC
     - 0x00000000
     - decisions out of the window
   * - 0x30018
     - WRONG_LAN
     - RO, WC
     - 0x00000000
     - PRP frames on the wrong LAN
   * - 0x3001C
     - TABLE_FULL
     - RO, WC
     - 0x00000000
     - new nodes with no room in the table
   * - 0x30020
     - NODE_NEW
     - RO, WC
     - 0x00000000
     - new nodes entered
   * - 0x30024
     - AGED_OUT
     - RO, WC
     - 0x00000000
     - entries removed by aging

Window 4 (``tbr_gsub``)
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 4 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x40000
     - GSUB_INFO
     - RO
     - 0x00202080
     - sizes of supervision
   * - 0x40004
     - GSUB_NOW_US
     - RO
     - undefined or changing
     - microsecond counter of the deadlines
   * - 0x40010
     - EVQ_STATUS
     - RW1C
     - 0x00000000
     - event queue fill and overflow
   * - 0x40014
     - EVQ_ENTRY0
     - RO
     - 0x00000000
     - head event; the read removes it
   * - 0x40018
     - EVQ_ENTRY1
     - RO
     - 0x00000000
     - dataset bits of the event
   * - 0x4001C
     - EVQ_ENTRY2
     - RO
     - 0x00000000
     - event time nanoseconds
   * - 0x40020
     - EVQ_ENTRY3
     - RO
     - 0x00000000
     - event time seconds [31:0]
   * - 0x40040
     - CNT_MALFORMED
     - RO, WC
     - 0x00000000
     - malformed frames
   * - 0x40044
     - CNT_CUTOFF
     - RO, WC
     - 0x00000000
     - frames cut off
   * - 0x40048
     - CNT_OUT_OF_SEQ
     - RO, WC
     - 0x00000000
     - frames out of sequence
   * - 0x4004C
     - CNT_EXPIRED
     - RO, WC
     - 0x00000000
     - expiries
   * - 0x40050
     - CNT_OVERRUN
     - RO, WC
     - 0x00000000
     - frames lost to an input overrun
   * - 0x40054
     - CNT_START_LOST
     - RO, WC
     - 0x00000000
     - frames whose start found a walker input buffer full
   * - 0x40100
     - STG_CONFIG
     - RW
     - 0x00000000
     - staged enable and member count
   * - 0x40104
     - STG_TAGS
     - RW
     - 0x0000AB61
     - staged tags
   * - 0x40140 + 0x4·i
     - STG_MEMBER (i = 0 to 15)
     - RW
     - 0x00000000
     - staged positions of members 2k and 2k+1
   * - 0x40180
     - SUB_COMMAND
     - WO
     - undefined or changing
     - commit or load of one subscription
   * - 0x41000 + 0x10·i
     - SUB_STATUS (i = 0 to 127)
     - RO
     - 0x00000000
     - status of a subscription; takes the snapshot
   * - 0x41004 + 0x10·i
     - SUB_DATASET (i = 0 to 127)
     - RO
     - 0x00000000
     - dataset bits of a subscription
   * - 0x41008 + 0x10·i
     - SUB_STNUM (i = 0 to 127)
     - RO
     - 0x00000000
     - last stNum of a subscription
   * - 0x4100C + 0x10·i
     - SUB_SQNUM (i = 0 to 127)
     - RO
     - 0x00000000
     - last sqNum of a subscription

Window 5 (``tbr_gpub``)
~~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 5 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x50000
     - LEAD
     - RO
     - 0x0000003A
     - lead time in ns
   * - 0x50008
     - UTC_OFFSET
     - RW
     - 0x00000000
     - signed seconds added for the T field
   * - 0x5000C
     - QUALITY
     - RW
     - 0x00000000
     - quality byte of the T field
   * - 0x50010
     - EVENTS
     - RO
     - 0x00000000
     - events issued
   * - 0x50014
     - DISPATCHES
     - RO
     - 0x00000000
     - dispatches accepted
   * - 0x50018
     - WITHDRAWALS
     - RO
     - 0x00000000
     - dispatches withdrawn
   * - 0x50020
     - ENABLED_LO
     - RO
     - 0x00000000
     - enable bits 31 to 0; takes the snapshot
   * - 0x50024
     - ENABLED_HI
     - RO
     - 0x00000000
     - enable bits 63 to 32 of the snapshot
   * - 0x50028
     - ACTIVE_LO
     - RO
     - 0x00000000
     - active bits 31 to 0; takes the snapshot
   * - 0x5002C
     - ACTIVE_HI
     - RO
     - 0x00000000
     - active bits 63 to 32 of the snapshot
   * - 0x50100
     - STG_LANS
     - RW
     - 0x00000000
     - staged LAN mask
   * - 0x50104
     - STG_T_MIN_LO
     - RW
     - 0x00000000
     - staged t_min [31:0] in ns
   * - 0x50108
     - STG_T_MIN_HI
     - RW
     - 0x00000000
     - staged t_min [35:32]
   * - 0x5010C
     - STG_T_MAX_LO
     - RW
     - 0x00000000
     - staged t_max [31:0] in ns
   * - 0x50110
     - STG_T_MAX_HI
     - RW
     - 0x00000000
     - staged t_max [35:32]
   * - 0x50114
     - STG_TAL_MULT
     - RW
     - 0x00000000
     - staged TAL multiplier
   * - 0x50118
     - STG_OFF_A
     - RW
     - 0x00000000
     - staged stNum and sqNum offsets
   * - 0x5011C
     - STG_OFF_B
     - RW
     - 0x00000000
     - staged TAL and T offsets
   * - 0x50120
     - STG_LENGTH
     - RW
     - 0x00000000
     - staged template length
   * - 0x50124
     - STG_TRIP
     - RW
     - 0x00000000
     - staged trip binding
   * - 0x50128
     - STG_ST_NUM
     - RW
     - 0x00000000
     - stNum for PRESET
   * - 0x5012C
     - STG_SQ_NUM
     - RW
     - 0x00000000
     - sqNum for PRESET
   * - 0x50200
     - COMMIT
     - WO
     - undefined or changing
     - commits the staged configuration
   * - 0x50204
     - ENABLE
     - WO
     - undefined or changing
     - enables a publication
   * - 0x50208
     - DISABLE
     - WO
     - undefined or changing
     - disables a publication
   * - 0x5020C
     - EVENT
     - WO
     - undefined or changing
     - raises an event
   * - 0x50210
     - RESUME
     - WO
     - undefined or changing
     - restarts the schedule of the current state
   * - 0x50214
     - PRESET
     - WO
     - undefined or changing
     - writes the staged stNum and sqNum
   * - 0x51000 + 0x80·i
     - ST_NUM (i = 0 to 63)
     - RO
     - 0x00000000
     - stNum; takes the snapshot of the block
   * - 0x51004 + 0x80·i
     - SQ_NUM (i = 0 to 63)
     - RO
     - 0x00000000
     - sqNum of the next copy
   * - 0x51008 + 0x80·i
     - SCHED (i = 0 to 63)
     - RO
     - 0x00000000
     - schedule state
   * - 0x5100C + 0x80·i
     - DUE_LO (i = 0 to 63)
     - RO
     - 0x00000000
     - due time of the next copy [31:0]
   * - 0x51010 + 0x80·i
     - DUE_HI (i = 0 to 63)
     - RO
     - 0x00000000
     - due time of the next copy [47:32]
   * - 0x51014 + 0x80·i
     - TAL (i = 0 to 63)
     - RO
     - 0x00000000
     - TAL of the next copy in ms
   * - 0x51018 + 0x80·i
     - STEP_LO (i = 0 to 63)
     - RO
     - 0x00000000
     - interval after the next copy [31:0]
   * - 0x5101C + 0x80·i
     - STEP_HI (i = 0 to 63)
     - RO
     - 0x00000000
     - interval after the next copy [35:32]
   * - 0x51020 + 0x80·i
     - T_SEC (i = 0 to 63)
     - RO
     - 0x00000000
     - T field UTC seconds
   * - 0x51024 + 0x80·i
     - T_FRAC (i = 0 to 63)
     - RO
     - 0x00000000
     - T field fraction and quality
   * - 0x51028 + 0x80·i
     - EVENT_TIME_LO (i = 0 to 63)
     - RO
     - 0x00000000
     - event time [31:0]
   * - 0x5102C + 0x80·i
     - EVENT_TIME_HI (i = 0 to 63)
     - RO
     - 0x00000000
     - event time [47:32]
   * - 0x51040 + 0x80·i
     - CFG_LANS (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_LANS
   * - 0x51044 + 0x80·i
     - CFG_T_MIN_LO (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_T_MIN_LO
   * - 0x51048 + 0x80·i
     - CFG_T_MIN_HI (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_T_MIN_HI
   * - 0x5104C + 0x80·i
     - CFG_T_MAX_LO (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_T_MAX_LO
   * - 0x51050 + 0x80·i
     - CFG_T_MAX_HI (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_T_MAX_HI
   * - 0x51054 + 0x80·i
     - CFG_TAL_MULT (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_TAL_MULT
   * - 0x51058 + 0x80·i
     - CFG_OFF_A (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_OFF_A
   * - 0x5105C + 0x80·i
     - CFG_OFF_B (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_OFF_B
   * - 0x51060 + 0x80·i
     - CFG_LENGTH (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_LENGTH
   * - 0x51064 + 0x80·i
     - CFG_TRIP (i = 0 to 63)
     - RO
     - 0x00000000
     - configuration as STG_TRIP

Window 6 (``tbr_tx``)
~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 6 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x60000
     - LAN_CTRL
     - RW
     - 0x00000000
     - LAN and link enables
   * - 0x60004
     - LAN_STATUS
     - RO
     - undefined or changing
     - LAN up and transmit clock alive
   * - 0x60008
     - PHY_DELAY_A
     - RW
     - 0x00000000
     - transmit PHY delay of LAN A
   * - 0x6000C
     - PHY_DELAY_B
     - RW
     - 0x00000000
     - transmit PHY delay of LAN B
   * - 0x60010
     - IRQ_STATUS
     - RW1C
     - undefined or changing
     - transmit interrupt status
   * - 0x60014
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - transmit interrupt enables
   * - 0x60020
     - TPL_COMMIT
     - WO
     - undefined or changing
     - copies the staging buffer into a template slot
   * - 0x60024
     - TPL_STATUS
     - RO
     - 0x00000000
     - template copy status
   * - 0x60040
     - TX_FRAMES_A
     - RO, WC
     - 0x00000000
     - frames whose SFD was sent on LAN A
   * - 0x60044
     - TX_FRAMES_B
     - RO, WC
     - 0x00000000
     - frames whose SFD was sent on LAN B
   * - 0x60048
     - FRAGMENTS_A
     - RO, WC
     - 0x00000000
     - preambles on LAN A without a frame
   * - 0x6004C
     - FRAGMENTS_B
     - RO, WC
     - 0x00000000
     - preambles on LAN B without a frame
   * - 0x60050
     - UNDERRUNS_A
     - RO, WC
     - 0x00000000
     - frames on LAN A ended by an underrun
   * - 0x60054
     - UNDERRUNS_B
     - RO, WC
     - 0x00000000
     - frames on LAN B ended by an underrun
   * - 0x60058
     - HOST_ERRORS
     - RO, WC
     - 0x00000000
     - host frames dropped for length or tkeep
   * - 0x6005C
     - HOST_DISCARDS
     - RO, WC
     - 0x00000000
     - host frames dropped with no LAN up
   * - 0x60060
     - CANCELS
     - RO, WC
     - 0x00000000
     - cancels that took effect
   * - 0x60064
     - DISPATCH_DROPS
     - RO, WC
     - 0x00000000
     - dispatches accepted without a frame
   * - 0x60068
     - HOST_FRAMES
     - RO, WC
     - 0x00000000
     - host frames queued
   * - 0x6006C
     - DISPATCHES
     - RO, WC
     - 0x00000000
     - dispatches that started a build
   * - 0x60080
     - TS_A_TAG
     - RO
     - 0x00000000
     - oldest egress stamp of LAN A; takes it out of the FIFO
   * - 0x60084
     - TS_A_NS
     - RO
     - 0x00000000
     - nanoseconds of that stamp
   * - 0x60088
     - TS_A_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of that stamp
   * - 0x6008C
     - TS_A_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of that stamp
   * - 0x60090
     - TS_B_TAG
     - RO
     - 0x00000000
     - oldest egress stamp of LAN B; takes it out of the FIFO
   * - 0x60094
     - TS_B_NS
     - RO
     - 0x00000000
     - nanoseconds of that stamp
   * - 0x60098
     - TS_B_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of that stamp
   * - 0x6009C
     - TS_B_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of that stamp
   * - 0x600A0
     - LAST_A_NS
     - RO
     - 0x00000000
     - last egress stamp of LAN A; takes the snapshot
   * - 0x600A4
     - LAST_A_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of the snapshot
   * - 0x600A8
     - LAST_A_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of the snapshot
   * - 0x600B0
     - LAST_B_NS
     - RO
     - 0x00000000
     - last egress stamp of LAN B; takes the snapshot
   * - 0x600B4
     - LAST_B_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of the snapshot
   * - 0x600B8
     - LAST_B_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of the snapshot
   * - 0x61000 + 0x4·i
     - TPL_STAGE (i = 0 to 127)
     - RW
     - undefined or changing
     - template staging buffer; word i holds bytes 4i to 4i+3

.. This file is written by dv/scripts/gen_regs.py from the register list


Window 0 (``tbr_hsr_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
     - 0x54424853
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
     - NODE_CTRL
     - RW
     - 0x00000103
     - port enables and forwarding enable
   * - 0x00024
     - NET_ID
     - RW
     - 0x00000000
     - NetId of the path field
   * - 0x00028
     - MAC_LO
     - RW
     - 0x00000000
     - own MAC bytes 2 to 5; staged until MAC_HI is written
   * - 0x0002C
     - MAC_HI
     - RW
     - 0x00000000
     - own MAC bytes 0 and 1; puts the MAC in force
   * - 0x00030
     - MCAST_LO
     - RW
     - 0x00000000
     - multicast filter bits 31 to 0; staged until MCAST_HI is written
   * - 0x00034
     - MCAST_HI
     - RW
     - 0x00000000
     - multicast filter bits 63 to 32; puts the filter in force
   * - 0x00040
     - RX_PHY_DELAY_A
     - RW
     - 0x00000000
     - receive PHY delay of port A
   * - 0x00044
     - RX_PHY_DELAY_B
     - RW
     - 0x00000000
     - receive PHY delay of port B
   * - 0x00048
     - TX_PHY_DELAY_A
     - RW
     - 0x00000000
     - transmit PHY delay of port A
   * - 0x0004C
     - TX_PHY_DELAY_B
     - RW
     - 0x00000000
     - transmit PHY delay of port B
   * - 0x00050
     - PORT_STATUS
     - RO
     - undefined or changing
     - transmit port up
   * - 0x00054
     - FWD_FILL
     - RO
     - 0x00000000
     - words held in the forward buffers of ingress A and B
   * - 0x00060
     - RING_STATUS_A
     - RO
     - 0x00000000
     - host ring of port A
   * - 0x00064
     - RING_STATUS_B
     - RO
     - 0x00000000
     - host ring of port B
   * - 0x00068
     - HOST_TX_FILL
     - RO
     - 0x00000000
     - words held in the host transmit buffers
   * - 0x0006C
     - HOST_TX_UNSENT
     - RO
     - 0x00000000
     - host frames stored and not yet sent on every up port
   * - 0x00080
     - TS_A_TAG
     - RO
     - 0x00000000
     - oldest egress stamp of port A; takes it out of the FIFO
   * - 0x00084
     - TS_A_NS
     - RO
     - 0x00000000
     - nanoseconds of that stamp
   * - 0x00088
     - TS_A_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of that stamp
   * - 0x0008C
     - TS_A_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of that stamp
   * - 0x00090
     - TS_B_TAG
     - RO
     - 0x00000000
     - oldest egress stamp of port B; takes it out of the FIFO
   * - 0x00094
     - TS_B_NS
     - RO
     - 0x00000000
     - nanoseconds of that stamp
   * - 0x00098
     - TS_B_SEC_LO
     - RO
     - 0x00000000
     - seconds [31:0] of that stamp
   * - 0x0009C
     - TS_B_SEC_HI
     - RO
     - 0x00000000
     - seconds [47:32] of that stamp
   * - 0x00100
     - RECEIVED_A
     - RO, WC
     - 0x00000000
     - frames received on port A
   * - 0x00104
     - FORWARDED_A
     - RO, WC
     - 0x00000000
     - frames of port A sent on port B
   * - 0x00108
     - OWN_REMOVED_A
     - RO, WC
     - 0x00000000
     - own frames removed on port A
   * - 0x0010C
     - FWD_DUP_A
     - RO, WC
     - 0x00000000
     - frames of port A already sent on port B
   * - 0x00110
     - HOST_DUP_A
     - RO, WC
     - 0x00000000
     - frames of port A already delivered to the host
   * - 0x00114
     - NOT_ADMITTED_A
     - RO, WC
     - 0x00000000
     - frames of port A refused by the forward buffer
   * - 0x00118
     - STOMPED_A
     - RO, WC
     - 0x00000000
     - frames sent on port A ended with TX_ER
   * - 0x0011C
     - UNTAGGED_A
     - RO, WC
     - 0x00000000
     - good frames of port A without HSR tag
   * - 0x00120
     - LSDU_ERR_A
     - RO, WC
     - 0x00000000
     - good frames of port A with an LSDU size mismatch
   * - 0x00124
     - CRC_ERR_A
     - RO, WC
     - 0x00000000
     - frames of port A with a bad status
   * - 0x00128
     - RING_DROP_A
     - RO, WC
     - 0x00000000
     - host frames of port A the ring could not store
   * - 0x0012C
     - DELIVERED_A
     - RO, WC
     - 0x00000000
     - frames of port A delivered to the host
   * - 0x00130
     - FWD_DROPPED_A
     - RO, WC
     - 0x00000000
     - frames of port A dropped or cut by the forward buffer
   * - 0x00134
     - OVERSIZE_CUT_A
     - RO, WC
     - 0x00000000
     - frames of port A cut as oversize by the forward buffer
   * - 0x00138
     - SENT_FWD_A
     - RO, WC
     - 0x00000000
     - forwarded frames sent on port A
   * - 0x0013C
     - SENT_LOCAL_A
     - RO, WC
     - 0x00000000
     - local frames sent on port A
   * - 0x00180
     - RECEIVED_B
     - RO, WC
     - 0x00000000
     - frames received on port B
   * - 0x00184
     - FORWARDED_B
     - RO, WC
     - 0x00000000
     - frames of port B sent on port A
   * - 0x00188
     - OWN_REMOVED_B
     - RO, WC
     - 0x00000000
     - own frames removed on port B
   * - 0x0018C
     - FWD_DUP_B
     - RO, WC
     - 0x00000000
     - frames of port B already sent on port A
   * - 0x00190
     - HOST_DUP_B
     - RO, WC
     - 0x00000000
     - frames of port B already delivered to the host
   * - 0x00194
     - NOT_ADMITTED_B
     - RO, WC
     - 0x00000000
     - frames of port B refused by the forward buffer
   * - 0x00198
     - STOMPED_B
     - RO, WC
     - 0x00000000
     - frames sent on port B ended with TX_ER
   * - 0x0019C
     - UNTAGGED_B
     - RO, WC
     - 0x00000000
     - good frames of port B without HSR tag
   * - 0x001A0
     - LSDU_ERR_B
     - RO, WC
     - 0x00000000
     - good frames of port B with an LSDU size mismatch
   * - 0x001A4
     - CRC_ERR_B
     - RO, WC
     - 0x00000000
     - frames of port B with a bad status
   * - 0x001A8
     - RING_DROP_B
     - RO, WC
     - 0x00000000
     - host frames of port B the ring could not store
   * - 0x001AC
     - DELIVERED_B
     - RO, WC
     - 0x00000000
     - frames of port B delivered to the host
   * - 0x001B0
     - FWD_DROPPED_B
     - RO, WC
     - 0x00000000
     - frames of port B dropped or cut by the forward buffer
   * - 0x001B4
     - OVERSIZE_CUT_B
     - RO, WC
     - 0x00000000
     - frames of port B cut as oversize by the forward buffer
   * - 0x001B8
     - SENT_FWD_B
     - RO, WC
     - 0x00000000
     - forwarded frames sent on port B
   * - 0x001BC
     - SENT_LOCAL_B
     - RO, WC
     - 0x00000000
     - local frames sent on port B
   * - 0x00200
     - HOST_TX_DROP_SIZE
     - RO, WC
     - 0x00000000
     - host transmit frames dropped for their length
   * - 0x00204
     - HOST_TX_STORED
     - RO, WC
     - 0x00000000
     - host transmit frames stored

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

Window 2 (``tbr_hsr_dd``)
~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists the registers of window 2 at their AXI4-Lite addresses.

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 14 32

   * - Address
     - Name
     - Access
     - Reset
     - Content
   * - 0x20004
     - FORGET
     - RW
     - 0x00000190
     - forget time in ms; 1 to 60000
   * - 0x20008
     - STASH_USED
     - RO
     - 0x00000000
     - valid stash entries
   * - 0x20014
     - OUT_OF_WINDOW
     - RO, WC
     - 0x00000000
     - frame-end decisions out of the window
   * - 0x2001C
     - TABLE_FULL
     - RO, WC
     - 0x00000000
     - new nodes with no room in the table
   * - 0x20020
     - NODE_NEW
     - RO, WC
     - 0x00000000
     - new nodes entered
   * - 0x20024
     - AGED_OUT
     - RO, WC
     - 0x00000000
     - entries removed by aging

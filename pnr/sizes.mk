# =============================================================================
# sizes.mk : unit sizes of the layout runs
# =============================================================================

# Units past 40,000 cells are laid out at reduced sizes where the RTL has a
# size switch: the proof size of the duplicate discard and transmit units, and
# the publication count of the publisher. The others run at full size.
#
# The HSR duplicate discard takes its table sizes from tbr_dd_pkg, so it is
# laid out at the proof size of the PRP duplicate discard.

PNR_DEFINES_dd      := TBR_DD_PROOF_SIZE
PNR_DEFINES_tx      := TBR_TX_PROOF_SIZE
PNR_PARAMETERS_gpub := PUB_COUNT=16
PNR_DEFINES_hsr_dd  := $(PNR_DEFINES_dd)

PNR_SIZE_clk        := full
PNR_SIZE_gmii_rx    := full
PNR_SIZE_regs       := full
PNR_SIZE_dd         := 4 nodes in 2 sets and 2 stash entries, 8-frame window
PNR_SIZE_gpub       := 16 publications
PNR_SIZE_tx         := 4 descriptors in each queue
PNR_SIZE_gsub       := full
PNR_SIZE_classify   := full
PNR_SIZE_hsr_parse  := full
PNR_SIZE_hsr_dd     := $(PNR_SIZE_dd)
PNR_SIZE_hsr_fwd    := full
PNR_SIZE_hsr_tx     := full
PNR_SIZE_hsr_host   := full
PNR_SIZE_hsr_regs   := full

# =============================================================================
# tbr_unit.sdc : clocks and port budgets of one unit alone
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries. A unit's ports face other
# units, so each core port gets the same budget as the block's core ports.

set core_period 1739
set gmii_period 8000
set port_share  0.30

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

create_clock -name clk_core -period $core_period [get_ports i_clk]

set all_clocks {clk_core}
set gmii_data_ports {}
set clock_ports {i_clk}
set reset_ports [get_ports -quiet {i_rst_n i_rx_rst_n i_tx_rst_n i_gmii_tx_rst_n_*}]

# receive port: one GMII receive clock
if {[llength [get_ports -quiet i_rx_clk]] > 0} {
  create_clock -name clk_rx -period $gmii_period [get_ports i_rx_clk]
  lappend all_clocks clk_rx
  lappend clock_ports i_rx_clk
  set rx_in [get_ports {i_rxd* i_rx_dv i_rx_er}]
  lappend gmii_data_ports {*}$rx_in
  # PHY data valid 2.0 ns before and 0.0 ns after the edge (IEEE 802.3, 35.5.2.3)
  set_input_delay -clock clk_rx -max [expr {$gmii_period - 2000}] $rx_in
  set_input_delay -clock clk_rx -min 0 $rx_in
}

# transmit: the two GMII transmit clocks
foreach lan {a b} {
  if {[llength [get_ports -quiet i_gmii_tx_clk_$lan]] > 0} {
    create_clock -name clk_tx_$lan -period $gmii_period [get_ports i_gmii_tx_clk_$lan]
    lappend all_clocks clk_tx_$lan
    lappend clock_ports i_gmii_tx_clk_$lan
    set tx_out [get_ports "o_gmii_txd_$lan* o_gmii_tx_en_$lan o_gmii_tx_er_$lan"]
    lappend gmii_data_ports {*}$tx_out
    # transmitter setup 2.5 ns and hold 0.5 ns at the pins (IEEE 802.3, 35.5.2.3)
    set_output_delay -clock clk_tx_$lan -max 2500 $tx_out
    set_output_delay -clock clk_tx_$lan -min -500 $tx_out
  }
}

# transmit port: one GMII transmit clock
if {[llength [get_ports -quiet i_tx_clk]] > 0} {
  create_clock -name clk_tx -period $gmii_period [get_ports i_tx_clk]
  lappend all_clocks clk_tx
  lappend clock_ports i_tx_clk
  set tx_out [get_ports {o_txd* o_tx_en o_tx_er}]
  lappend gmii_data_ports {*}$tx_out
  # transmitter setup 2.5 ns and hold 0.5 ns at the pins (IEEE 802.3, 35.5.2.3)
  set_output_delay -clock clk_tx -max 2500 $tx_out
  set_output_delay -clock clk_tx -min -500 $tx_out
}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------

# The clocks are asynchronous. Every path from one clock to another must pass
# a synchronizer or the async FIFO, so each is bounded by the faster clock's
# period rather than cut: a Gray pointer or FIFO word then settles within one
# step of its source, and a crossing outside the wrappers still shows here.
foreach from $all_clocks {
  foreach to $all_clocks {
    if {$from ne $to} {
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] \
        $core_period
    }
  }
}

# Hold has no meaning between unrelated edges; the synchronizers take care of
# it, so hold is not checked on crossings (setup stays bounded above).
foreach from $all_clocks {
  foreach to $all_clocks {
    if {$from ne $to} {
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# Trip inputs are asynchronous and feed only the trip synchronizers. The
# input delay of 0 on the core clock gives their paths a start, and the first
# synchronizer stage must be reached within one core period; hold has no
# meaning there.
set trip_ports [get_ports -quiet i_trip*]
if {[llength $trip_ports] > 0} {
  set_input_delay -clock clk_core 0 $trip_ports
  set_max_delay -ignore_clock_latency -from $trip_ports $core_period
  set_false_path -hold -from $trip_ports
}

# -----------------------------------------------------------------------------
# Port delays, data pins only
# -----------------------------------------------------------------------------

# Resets are not buffered before placement, so they get no delay here and are
# timed after the reset tree is built.
set core_inputs [all_inputs]
foreach port $clock_ports {
  set core_inputs [delete_from_list $core_inputs [get_ports $port]]
}
set core_inputs [delete_from_list $core_inputs $reset_ports]
set core_inputs [delete_from_list $core_inputs $gmii_data_ports]
set core_inputs [delete_from_list $core_inputs $trip_ports]
set core_outputs [delete_from_list [all_outputs] $gmii_data_ports]

set_input_delay  -clock clk_core -max [expr {$port_share * $core_period}] $core_inputs
set_input_delay  -clock clk_core -min 0 $core_inputs
set_output_delay -clock clk_core -max [expr {$port_share * $core_period}] $core_outputs
set_output_delay -clock clk_core -min 0 $core_outputs

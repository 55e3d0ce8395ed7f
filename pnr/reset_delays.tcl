# =============================================================================
# reset_delays.tcl : reset port delays once reset trees are built
# =============================================================================

# Runs before the clock tree is built, after placement has buffered the reset
# nets. Each reset is released in its own clock domain, so it gets the same
# share of that clock's period as the unit's data ports, and a minimum delay
# of zero for hold.

set port_share 0.30

# reset port   clock       period (ps)
set reset_budgets {
  i_rst_n           clk_core  1739
  i_rx_rst_n        clk_rx    8000
  i_gmii_tx_rst_n_a clk_tx_a  8000
  i_gmii_tx_rst_n_b clk_tx_b  8000
}

foreach {port_name clock_name period} $reset_budgets {
  set port [get_ports -quiet $port_name]
  if {[llength $port] == 0} {
    continue
  }
  set max_delay [expr {round($port_share * $period)}]
  set_input_delay -clock [get_clocks $clock_name] -max $max_delay $port
  set_input_delay -clock [get_clocks $clock_name] -min 0 $port
  puts "reset delay: $port_name on $clock_name, max $max_delay ps, min 0"
}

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
  i_tx_rst_n        clk_tx    8000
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

# Two resets also enter the core through a synchronizer of their own, and
# each gets a bound in place of the crossing bound of one core period.
#
# A transmit reset enters through the synchronizer of its port state (each
# LAN of the PRP transmitter, or the one port of an HSR transmitter), which
# must take the port down before the flags that the reset returns to zero one
# transmit cycle later. With one cycle of synchronizer uncertainty that
# holds while the reset reaches the synchronizer within a transmit period less
# three core periods of its transmit edge.
#
# A receive reset enters through the receive FIFO's synchronizer of the far
# side's reset. While that synchronizer shows the far side in reset the core
# side only waits, and the far side's own handshake bits say the same once its
# reset has acted, so no order between them matters: one receive period.

# reset port        bound into clk_core (ps)
set reset_crossings [list \
  i_gmii_tx_rst_n_a [expr {8000 - 3 * 1739}] \
  i_gmii_tx_rst_n_b [expr {8000 - 3 * 1739}] \
  i_tx_rst_n        [expr {8000 - 3 * 1739}] \
  i_rx_rst_n        8000 \
]

foreach {port_name max_delay} $reset_crossings {
  set port [get_ports -quiet $port_name]
  if {[llength $port] == 0} {
    continue
  }
  set_max_delay -ignore_clock_latency -from $port -to [get_clocks clk_core] $max_delay
  puts "reset crossing: $port_name to clk_core, max $max_delay ps"
}

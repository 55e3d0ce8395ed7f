# =============================================================================
# tbr_hsr.sdc : clocks, port delays and crossings of the HSR node
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

set core_period 1739
set gmii_period 8000
set port_share  0.30

create_clock -name clk_core -period $core_period [get_ports i_clk]
create_clock -name clk_rx_a -period $gmii_period [get_ports i_gmii_rx_clk_a]
create_clock -name clk_rx_b -period $gmii_period [get_ports i_gmii_rx_clk_b]
create_clock -name clk_tx_a -period $gmii_period [get_ports i_gmii_tx_clk_a]
create_clock -name clk_tx_b -period $gmii_period [get_ports i_gmii_tx_clk_b]

set all_clocks {clk_core clk_rx_a clk_rx_b clk_tx_a clk_tx_b}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------

# The five clocks are asynchronous, and every crossing passes tbr_sync or
# tbr_async_fifo. Each path from one clock to another is bounded by one core
# period instead of being cut, so a Gray pointer or FIFO word settles before
# it can be seen, and a crossing outside the wrappers still shows.
foreach from $all_clocks {
  foreach to $all_clocks {
    if {$from ne $to} {
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] \
        $core_period
    }
  }
}

# Hold has no meaning between unrelated edges, and the synchronizers take
# care of it, so hold is not checked on crossings.
foreach from $all_clocks {
  foreach to $all_clocks {
    if {$from ne $to} {
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# -----------------------------------------------------------------------------
# Port delays, data pins only
# -----------------------------------------------------------------------------

# Resets are not buffered before placement, so they get no delay here and are
# timed once the reset trees are built.

# core ports: the SoC side takes 30% of the period either way
set core_inputs  [get_ports {i_axil_* i_axis_*}]
set core_outputs [get_ports {o_axil_* o_axis_* o_irq}]

set_input_delay  -clock clk_core -max [expr {$port_share * $core_period}] $core_inputs
set_input_delay  -clock clk_core -min 0 $core_inputs
set_output_delay -clock clk_core -max [expr {$port_share * $core_period}] $core_outputs
set_output_delay -clock clk_core -min 0 $core_outputs

foreach port {a b} {
  set rx_in  [get_ports "i_gmii_rxd_$port* i_gmii_rx_dv_$port i_gmii_rx_er_$port"]
  set tx_out [get_ports "o_gmii_txd_$port* o_gmii_tx_en_$port o_gmii_tx_er_$port"]

  # receive: PHY data valid 2.0 ns before and 0.0 ns after the edge
  # (IEEE 802.3, clause 35, GMII receive timing)
  set_input_delay -clock clk_rx_$port -max [expr {$gmii_period - 2000}] $rx_in
  set_input_delay -clock clk_rx_$port -min 0 $rx_in

  # transmit: setup 2.5 ns and hold 0.5 ns at the node's pins
  # (IEEE 802.3, clause 35, GMII transmit timing)
  set_output_delay -clock clk_tx_$port -max 2500 $tx_out
  set_output_delay -clock clk_tx_$port -min -500 $tx_out
}

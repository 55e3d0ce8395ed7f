// =============================================================================
// tbr_cov_dd.sv : cover points of duplicate discard
// =============================================================================

module tbr_cov_dd (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_port_hit,
    input logic       i_confirm,
    input logic       i_in_window,
    input logic       i_ahead,
    input logic       i_duplicate,
    input logic [5:0] i_behind,
    input logic       i_sweep_due,
    input logic       i_port_take,
    input logic       i_both_pending
);

  // ===========================================================================
  // Restart and backlog
  // ===========================================================================

  // the other LAN confirms a trial window after the node restarted
  c_dd_restart_confirm :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_port_hit && i_confirm);

  // a returning LAN's old frames lie behind the window and are delivered
  c_dd_backlog_behind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_port_hit && !i_in_window && !i_ahead && !i_confirm);

  // its recent frames lie deep in the window and are discarded
  c_dd_backlog_discard :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_port_hit && i_in_window && i_duplicate && (i_behind >= 6'd32));

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  c_dd_sweep_meets_access :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_due && i_port_take);

  c_dd_both_ports :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_both_pending);

endmodule

bind tbr_dd tbr_cov_dd u_cov_dd (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_port_hit    (u_update.is_port && u_update.hit),
    .i_confirm     (judge_r.rule.row == tbr_dd_pkg::ROW_C2),
    .i_in_window   (judge_r.rule.row == tbr_dd_pkg::ROW_C1),
    .i_ahead       (judge_r.rule.row == tbr_dd_pkg::ROW_C4),
    .i_duplicate   (!u_update.win_sub),
    .i_behind      (6'(judge_r.entry.base - judge_r.acc.seq)),
    .i_sweep_due   (u_front.due_r),
    .i_port_take   (|u_front.take),
    .i_both_pending(u_front.pend_r[0].valid && u_front.pend_r[1].valid)
);

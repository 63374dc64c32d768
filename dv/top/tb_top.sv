// Cell switch harness that runs the one top-level test named by +TEST=<name>.

// To add a test, write its body in dv/top/tests/<name>.svh as a block
// "if (1) begin : <name>" whose processes start with if (test_is("<name>")),
// include the file below, and add the name to TOP_HARNESS_TESTS in
// dv/top/tests.mk.

bind mtn_psfp tb_psfp_probe u_psfp_probe (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .time_bcast_i(time_bcast_i),
    .req_valid_i (req_valid_i),
    .req_i       (req_i),
    .res_valid_o (res_valid_o),
    .res_o       (res_o)
);

module tb_top;
  timeunit 1ns; timeprecision 1ps;
  import tb_top_pkg::*;

  tb_harness u_h ();

  // Stage times of express frames, with +latency_monitor
  tb_latency_monitor u_latency ();

  // TEST SELECTION
  bit claimed = 1'b0;  // a random start reaches testbench variables too

  function automatic bit test_is(string name);
    string test;
    if ($value$plusargs("TEST=%s", test) == 0 || test != name) return 1'b0;
    claimed = 1'b1;
    return 1'b1;
  endfunction

  // Stop at once on a name that no block claims, rather than at the watchdog
  initial begin
    string test;
    #1ps;
    if ($value$plusargs("TEST=%s", test) == 0) $fatal(1, "no test given: run with +TEST=<name>");
    if (!claimed) $fatal(1, "no test named %s in tb_top", test);
  end

  // TESTS
  `include "tb_perf_latency.svh"
  `include "tb_perf_linerate.svh"
  `include "tb_perf_tsn.svh"
  `include "tb_top_cell.svh"
  `include "tb_top_egress_rate.svh"
  `include "tb_top_exhaust.svh"
  `include "tb_top_exhaust_frer.svh"
  `include "tb_top_express.svh"
  `include "tb_top_flood.svh"
  `include "tb_top_frer.svh"
  `include "tb_top_frer_wrap.svh"
  `include "tb_top_gates.svh"
  `include "tb_top_host.svh"
  `include "tb_top_learning.svh"
  `include "tb_top_merge_verify.svh"
  `include "tb_top_psfp.svh"
  `include "tb_top_psfp_change.svh"
  `include "tb_top_psfp_yellow.svh"
  `include "tb_top_ptp_step.svh"
  `include "tb_top_reset_core.svh"
  `include "tb_top_reset_port.svh"
  `include "tb_top_smoke.svh"
  `include "tb_top_streams.svh"
  `include "tb_top_trap.svh"
  `include "tb_top_tsfifo.svh"
  `include "tb_top_unicast.svh"
  `include "tb_top_vlan.svh"
  `include "tb_top_gate_midframe.svh"
  `include "tb_top_reset_alltx.svh"
  `include "tb_top_jumbo.svh"
  `include "tb_top_gate_long_window.svh"
  `include "tb_perf_cyclic.svh"
  `include "tb_top_reset_lanes.svh"
  `include "tb_top_psfp_window.svh"
  `include "tb_top_gate_admin.svh"
  `include "tb_top_gate_refused.svh"
  `include "tb_top_mac_counts_reset.svh"
  `include "tb_top_hold_change.svh"
  `include "tb_top_hold_step_pending.svh"
  `include "tb_top_hold_accept_extension.svh"
endmodule

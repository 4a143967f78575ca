// =============================================================================
// mpsn_cover_bridge.sv : Test-plan cover points of the instrument bridge
// =============================================================================

module mpsn_cover_bridge
  import mpsn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic inst_clk_i,
    input logic inst_side_rst_n,
    input logic check,
    input logic raised,
    input logic cas,
    input logic cas_write,
    input logic link_up,
    input logic abort,
    input logic ack,
    input logic raise_ok,
    input logic hold,
    input logic cleared,
    input logic clock_stopped
);

  default clocking @(posedge inst_clk_i);
  endclocking

  default disable iff (!inst_side_rst_n);

  // Abort before the raise ends BRIDGE_TIMEOUT, after it the access runs out
  c_bridge_abort_before_raise: cover property (check && link_up && abort);
  c_bridge_abort_after_raise: cover property (raised && !cas && abort && ack);
  c_bridge_abort_in_cas: cover property (raised && cas && abort && ack && cas_write);

  // A request ready to raise meets the hold
  c_bridge_raise_held: cover property (check && link_up && !abort && !raise_ok);

  // The hold set by a ring-side reset meets a stopped clock
  c_bridge_reset_hold_stopped: cover property (
      @(posedge clk_i) disable iff (!rst_ni) hold && !cleared && clock_stopped);

endmodule

bind mpsn_node_bridge mpsn_cover_bridge u_cover_bridge (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .inst_clk_i     (inst_clk_i),
    .inst_side_rst_n(inst_side_rst_n),
    .check          (checking),
    .raised         (inst_req_q),
    .cas            (op_q == PktCas),
    .cas_write      (inst_write_q || cas_write),
    .link_up        (link_up_inst),
    .abort          (at_inst.abort_req),
    .ack            (inst_ack_i),
    .raise_ok       (raise_ok),
    .hold           (hold_q),
    .cleared        (inst_cleared_q),
    .clock_stopped  (clock_stopped)
);

// =============================================================================
// mpsn_cover_apb.sv : Test-plan cover points of the APB slave
// =============================================================================

module mpsn_cover_apb
  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic push_seen,
    input logic ticket_busy,
    input logic ring_ready,
    input logic cpl_free,
    input logic deep_fifo
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // DR-20: more completions held or reserved than the first FIFO size of 64
  c_dr20_cpl_fifo_over_64: cover property (deep_fifo);

  // DR-21: a push refused only because its ticket is still outstanding
  c_dr21_ticket_refused: cover property (push_seen && ticket_busy && ring_ready && cpl_free);

endmodule

bind mpsn_apb_slave mpsn_cover_apb u_cover_apb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_seen  (capture && (kind == AccessPush)),
    .ticket_busy(ticket_busy_q),
    .ring_ready (req_ready_i[push_ring]),
    .cpl_free   (cpl_free),
    .deep_fifo  (used_q > cpl_level_t'(64))
);

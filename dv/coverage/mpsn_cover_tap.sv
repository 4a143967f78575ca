// =============================================================================
// mpsn_cover_tap.sv : Test-plan cover points of the TAP
// =============================================================================

module mpsn_cover_tap
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [TapSlots-1:0] newly_done,
    input cpl_code_e [TapSlots-1:0] code
);

  logic core_reset_end;

  always_comb begin
    core_reset_end = 1'b0;
    for (int k = 0; k < TapSlots; k++) begin
      if (newly_done[k] && (code[k] == CplCoreReset)) begin
        core_reset_end = 1'b1;
      end
    end
  end

  // Also the case of DR-08: a handed-over TAP request ended by a core reset
  c_cpl_core_reset: cover property (@(posedge clk_i) disable iff (!rst_ni) core_reset_end);

endmodule

bind mpsn_tap_store mpsn_cover_tap u_cover_tap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .newly_done(newly_done),
    .code      (code_d)
);

// =============================================================================
// TAP reset
// =============================================================================

module mpsn_cover_tap_reset
  import mpsn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tck_i,
    input logic trst_ni,
    input logic tms_i,
    input logic host_accept,
    input logic host_done
);

  localparam int unsigned CountW = 10;

  // Requests handed over to the core and not yet completed
  logic [CountW-1:0] held_q;

  initial begin
    held_q = '0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(host_accept) - CountW'(host_done);
    end
  end

  // The TAP reset is taken on its own edge, because a pulse shorter than a
  // core cycle is legal. Each event is counted and covered on the next core
  // and TCK edges, so the points do not depend on when the simulator samples
  // the flags of this module.
  logic [3:0] mid_count_q;
  logic [3:0] mid_covered_q;
  logic [3:0] mid_taken_q;
  logic       first_edge_q;

  initial begin
    mid_count_q   = '0;
    mid_covered_q = '0;
    mid_taken_q   = '0;
    first_edge_q  = 1'b0;
  end

  always @(negedge trst_ni) begin
    if (rst_ni && (held_q != '0)) begin
      mid_count_q <= mid_count_q + 4'd1;
    end
  end

  always @(posedge clk_i) begin
    mid_covered_q <= mid_count_q;
  end

  // Set through the reset and cleared by the first TCK edge after it, which
  // with TMS high would have been Update-DR had the reset been missed
  always @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      first_edge_q <= 1'b1;
    end else begin
      first_edge_q <= 1'b0;
      if (first_edge_q) begin
        mid_taken_q <= mid_count_q;
      end
    end
  end

  c_reset_tap_mid_traffic: cover property (@(posedge clk_i) mid_count_q != mid_covered_q);
  c_reset_tap_access_after: cover property (
      @(posedge tck_i) trst_ni && first_edge_q && (mid_count_q != mid_taken_q) && tms_i);

endmodule

bind mpsn_tap mpsn_cover_tap_reset u_cover_tap_reset (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .tck_i      (tck_i),
    .trst_ni    (trst_ni),
    .tms_i      (tms_i),
    .host_accept(req_valid_o && req_ready_i[req_o.ring]),
    .host_done  (cpl_valid_i && cpl_ready_o)
);

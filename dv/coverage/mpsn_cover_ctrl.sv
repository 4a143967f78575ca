// =============================================================================
// mpsn_cover_ctrl.sv : Test-plan cover points of the controller top level
// =============================================================================

module mpsn_cover_ctrl
  import mpsn_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        rst_n,
    input logic                                        psel_i,
    input logic                                        trst_ni,
    // Host ports
    input logic         [NumHosts-1:0]                 host_accept,
    input logic         [NumHosts-1:0]                 host_done,
    // Rings
    input ring_status_t [NumRings-1:0]                 ring_status,
    input logic         [NumRings-1:0][NumHosts-1:0]   ring_accept
);

  localparam int unsigned CountW = 10;

  // ===========================================================================
  // Requests held in the controller
  // ===========================================================================

  // Counted on the raw clock without the reset, so the count before a reset
  // is still there in the first cycle of that reset
  logic [NumHosts-1:0][CountW-1:0] held_q;

  initial begin
    held_q = '0;
  end

  always @(posedge clk_i) begin
    for (int h = 0; h < NumHosts; h++) begin
      if (!rst_n) begin
        held_q[h] <= '0;
      end else begin
        held_q[h] <= held_q[h] + CountW'(host_accept[h]) - CountW'(host_done[h]);
      end
    end
  end

  logic any_held;

  assign any_held = held_q != '0;

  // ===========================================================================
  // Core reset
  // ===========================================================================

  logic       rst_seen_q;
  logic       core_event_q;
  logic       core_mid_q;
  logic [1:0] since_release_q;

  initial begin
    rst_seen_q      = 1'b0;
    core_event_q    = 1'b0;
    core_mid_q      = 1'b0;
    since_release_q = '1;
  end

  always @(posedge clk_i) begin
    rst_seen_q   <= rst_ni;
    core_event_q <= rst_seen_q && !rst_ni && trst_ni && any_held;
    if (rst_seen_q && !rst_ni && trst_ni && any_held) begin
      core_mid_q <= 1'b1;
    end else if (rst_ni && (since_release_q == '1)) begin
      core_mid_q <= 1'b0;
    end
    if (!rst_ni) begin
      since_release_q <= '0;
    end else if (since_release_q != '1) begin
      since_release_q <= since_release_q + 2'd1;
    end
  end

  // Each reset event is registered and covered a cycle later, so the point
  // does not depend on when the simulator samples the flags of this module
  c_reset_core_mid_traffic: cover property (@(posedge clk_i) core_event_q);
  c_reset_core_access_after: cover property (
      @(posedge clk_i) rst_ni && core_mid_q && (since_release_q < 2'd2) && psel_i);

  // ===========================================================================
  // Rings
  // ===========================================================================

  logic resync_others_busy;
  logic down_others_accept;

  always_comb begin
    resync_others_busy = 1'b0;
    down_others_accept = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      logic others_busy;
      logic others_accept;
      others_busy   = 1'b1;
      others_accept = 1'b0;
      for (int o = 0; o < NumRings; o++) begin
        if (o != r) begin
          others_busy   = others_busy && (ring_status[o].tags_in_use != '0);
          others_accept = others_accept || (ring_accept[o] != '0);
        end
      end
      if ((ring_status[r].resync || (ring_status[r].delin != DelinSync)) && others_busy) begin
        resync_others_busy = 1'b1;
      end
      if (ring_status[r].down && others_accept) begin
        down_others_accept = 1'b1;
      end
    end
  end

  c_resync_others_busy: cover property (
      @(posedge clk_i) disable iff (!rst_n) resync_others_busy);
  c_dr10_ring_down_others_accept: cover property (
      @(posedge clk_i) disable iff (!rst_n) down_others_accept);

endmodule

bind mpsn_ctrl mpsn_cover_ctrl u_cover_ctrl (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_n      (rst_n),
    .psel_i     (psel_i),
    .trst_ni    (trst_ni),
    .host_accept({host_req_valid[2] && host_ring_ready[2][host_req[2].ring],
                  host_req_valid[1] && host_ring_ready[1][host_req[1].ring],
                  host_req_valid[0] && host_ring_ready[0][host_req[0].ring]}),
    .host_done  (host_cpl_valid & host_cpl_ready),
    .ring_status(ring_status),
    .ring_accept(ring_req_valid & ring_req_ready)
);

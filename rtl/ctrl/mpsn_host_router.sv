// =============================================================================
// mpsn_host_router.sv : host requests to rings, completions to hosts
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_host_router
  import mpsn_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [NumHosts-1:0]               host_req_valid_i,
    input  host_req_t [NumHosts-1:0]               host_req_i,
    output logic      [NumHosts-1:0]               host_req_ready_o,
    output logic      [NumHosts-1:0][NumRings-1:0] host_ring_ready_o,
    output logic      [NumRings-1:0][NumHosts-1:0] ring_req_valid_o,
    output host_req_t [NumRings-1:0][NumHosts-1:0] ring_req_o,
    input  logic      [NumRings-1:0][NumHosts-1:0] ring_req_ready_i,
    input  logic      [NumRings-1:0]               ring_cpl_valid_i,
    input  host_cpl_t [NumRings-1:0]               ring_cpl_i,
    output logic      [NumRings-1:0]               ring_cpl_ready_o,
    output logic      [NumHosts-1:0]               host_cpl_valid_o,
    output host_cpl_t [NumHosts-1:0]               host_cpl_o,
    input  logic      [NumHosts-1:0]               host_cpl_ready_i
);

  // ===========================================================================
  // Requests
  // ===========================================================================

  // The host field is set here from the port, whatever the host wrote
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      for (int h = 0; h < NumHosts; h++) begin
        ring_req_o[r][h]       = host_req_i[h];
        ring_req_o[r][h].host  = host_t'(h);
        ring_req_valid_o[r][h] = host_req_valid_i[h] && (host_req_i[h].ring == ring_t'(r));
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int r = 0; r < NumRings; r++) begin
        host_ring_ready_o[h][r] = ring_req_ready_i[r][h];
      end
      host_req_ready_o[h] = ring_req_ready_i[host_req_i[h].ring][h];
    end
  end

  // ===========================================================================
  // Completion arbitration
  // ===========================================================================

  logic      [NumHosts-1:0][NumRings-1:0] wants;
  logic      [NumHosts-1:0][NumRings-1:0] grant;
  ring_t     [NumHosts-1:0]               pick;
  ring_t                                  candidate;
  logic      [NumHosts-1:0]               any;
  logic      [NumHosts-1:0]               load;
  ring_t     [NumHosts-1:0]               last_q;
  logic      [NumHosts-1:0]               out_valid_q;
  host_cpl_t [NumHosts-1:0]               out_q;

  // Round robin over the rings, starting after the ring served last
  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int r = 0; r < NumRings; r++) begin
        wants[h][r] = ring_cpl_valid_i[r] && (ring_cpl_i[r].host == host_t'(h));
      end
      any[h]   = |wants[h];
      pick[h]  = last_q[h];
      grant[h] = '0;
      for (int i = NumRings; i >= 1; i--) begin
        candidate = last_q[h] + ring_t'(i);
        if (wants[h][candidate]) begin
          pick[h] = candidate;
        end
      end
      load[h] = !out_valid_q[h] || host_cpl_ready_i[h];
      if (any[h] && load[h]) begin
        grant[h][pick[h]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_cpl_ready_o[r] = 1'b0;
      for (int h = 0; h < NumHosts; h++) begin
        ring_cpl_ready_o[r] = ring_cpl_ready_o[r] | grant[h][r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q      <= '0;
      out_valid_q <= '0;
      out_q       <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (load[h]) begin
          out_valid_q[h] <= any[h];
          if (any[h]) begin
            out_q[h]  <= ring_cpl_i[pick[h]];
            last_q[h] <= pick[h];
          end
        end
      end
    end
  end

  assign host_cpl_valid_o = out_valid_q;
  assign host_cpl_o       = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar h = 0; h < NumHosts; h++) begin : g_host_check
    logic [NumRings-1:0] routed;
    for (genvar r = 0; r < NumRings; r++) begin : g_routed
      assign routed[r] = ring_req_valid_o[r][h];
    end
    `MPSN_ASSERT(a_req_one_ring, $onehot0(routed), clk_i, rst_ni)
    `MPSN_ASSERT(a_req_reaches_ring, host_req_valid_i[h] |-> ring_req_valid_o[host_req_i[h].ring][h],
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_one_grant, $onehot0(grant[h]), clk_i, rst_ni)
    `MPSN_ASSERT(a_grant_wanted, (grant[h] & ~wants[h]) == '0, clk_i, rst_ni)
    `MPSN_ASSERT(a_cpl_held,
                 host_cpl_valid_o[h] && !host_cpl_ready_i[h] |=> host_cpl_valid_o[h] && $stable(
                     host_cpl_o[h]
                 ),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_cpl_to_own_host, host_cpl_valid_o[h] |-> host_cpl_o[h].host == host_t'(h), clk_i,
                 rst_ni)
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring_check
    `MPSN_ASSERT(a_ring_cpl_held,
                 ring_cpl_valid_i[r] && !ring_cpl_ready_o[r] |=> ring_cpl_valid_i[r] && $stable(
                     ring_cpl_i[r]
                 ),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_ring_cpl_host, ring_cpl_valid_i[r] |-> ring_cpl_i[r].host < host_t'(NumHosts), clk_i,
                 rst_ni)
    `MPSN_ASSERT(a_ready_only_valid, ring_cpl_ready_o[r] |-> ring_cpl_valid_i[r], clk_i, rst_ni)
    `MPSN_ASSERT_KNOWN(a_cpl_valid_known, ring_cpl_valid_i[r], clk_i, rst_ni)
  end

  `MPSN_ASSERT_KNOWN(a_req_valid_known, host_req_valid_i, clk_i, rst_ni)

endmodule

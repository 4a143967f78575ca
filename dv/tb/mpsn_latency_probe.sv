// =============================================================================
// mpsn_latency_probe.sv : phase starts and host completions for latency checks
// =============================================================================

// ===========================================================================
// Phase starts
// ===========================================================================

// A tag allocation starts a packet phase at t0. The slot is read in the cycle
// the allocation is reported, when it already holds the new phase.
module mpsn_phase_probe
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
  import mpsn_tb_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  alloc_valid_i,
    input tag_t                  alloc_tag_i,
    input slot_t [NumTags-1:0]   slot_i
);

  localparam int KeepStarts = 4096;

  initial begin
    probes_bound = 1'b1;
  end

  always @(posedge clk_i) begin
    phase_start_t start;
    slot_t        slot;
    if (rst_ni && alloc_valid_i) begin
      slot         = slot_i[alloc_tag_i];
      start.host   = int'(slot.host);
      start.ticket = int'(slot.ticket);
      start.sync   = slot.step == StepSync;
      start.tag    = int'(alloc_tag_i);
      start.at     = cycle;
      phase_starts[slot.ring].push_back(start);
      if (phase_starts[slot.ring].size() > KeepStarts) begin
        void'(phase_starts[slot.ring].pop_front());
      end
    end
  end

endmodule

bind mpsn_engine_table mpsn_phase_probe u_phase_probe (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_o),
    .alloc_tag_i  (alloc_tag_o),
    .slot_i       (slot_q)
);

// ===========================================================================
// Host completions
// ===========================================================================

// Completions as the port of each host takes them
module mpsn_arrival_probe
  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [NumHosts-1:0]   valid_i,
    input host_cpl_t [NumHosts-1:0]   cpl_i,
    input logic      [NumHosts-1:0]   ready_i
);

  localparam int KeepArrivals = 1024;

  // The completion FIFO and the sequencer queue are emptied by a core reset,
  // so their arrivals go too. A TAP completion that arrived before the reset
  // can still be shown.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      host_arrivals[int'(HostApb)].delete();
      host_arrivals[int'(HostSeq)].delete();
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        host_arrival_t arrival;
        if (valid_i[h] && ready_i[h]) begin
          arrival.ring   = int'(cpl_i[h].ring);
          arrival.ticket = int'(cpl_i[h].ticket);
          arrival.code   = int'(cpl_i[h].code);
          arrival.at     = cycle;
          host_arrivals[h].push_back(arrival);
          if (host_arrivals[h].size() > KeepArrivals) begin
            void'(host_arrivals[h].pop_front());
          end
        end
      end
    end
  end

endmodule

bind mpsn_host_router mpsn_arrival_probe u_arrival_probe (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(host_cpl_valid_o),
    .cpl_i  (host_cpl_o),
    .ready_i(host_cpl_ready_i)
);

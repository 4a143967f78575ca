// =============================================================================
// mpsn_node_insert.sv : response insertion and insertion buffer
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_insert
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // Ring byte after conversion
    input  byte_t               byte_i,
    input  logic                boundary_i,
    input  logic                last_good_i,
    input  logic                drop_i,
    output byte_t               data_o,
    // Responses to insert
    input  logic                load_valid_i,
    input  host_t               load_host_i,
    input  insert_slot_t        load_slot_i,
    input  logic                flush_valid_i,
    input  host_t               flush_host_i,
    input  logic         [15:0] insert_limit_i,
    output logic         [ 1:0] insert_drops_o
);

  localparam int unsigned PktW = 8 * PktBytes;
  localparam int unsigned AgeW = 16;
  localparam phase_t LastByte = phase_t'(PktBytes - 1);

  // ===========================================================================
  // Slots
  // ===========================================================================

  insert_slot_t [NumHosts-1:0]           slot_q;
  logic         [NumHosts-1:0]           slot_valid_q;
  logic         [NumHosts-1:0][AgeW-1:0] age_q;
  logic         [NumHosts-1:0]           loading;
  logic         [NumHosts-1:0]           flushing;
  logic         [NumHosts-1:0]           expire;
  logic         [NumHosts-1:0]           taken;
  logic         [NumHosts-1:0]           pickable;
  logic         [NumHosts-1:0]           building;

  build_state_e                          build_q;
  host_t                                 build_host_q;
  logic                                  start;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      loading[h]  = load_valid_i && (load_host_i == host_t'(h));
      flushing[h] = flush_valid_i && (flush_host_i == host_t'(h));
      taken[h]    = start && building[h];
      expire[h]   = slot_valid_q[h] && (age_q[h] >= insert_limit_i);
      pickable[h] = slot_valid_q[h] && !loading[h] && !expire[h] && !flushing[h];
    end
  end

  always_comb begin
    insert_drops_o = '0;
    for (int h = 0; h < NumHosts; h++) begin
      insert_drops_o = insert_drops_o + 2'(expire[h] && !loading[h]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= '0;
      slot_valid_q <= '0;
      age_q        <= '0;
    end else begin
      for (int h = 0; h < NumHosts; h++) begin
        if (loading[h]) begin
          slot_q[h]       <= load_slot_i;
          slot_valid_q[h] <= 1'b1;
          age_q[h]        <= '0;
        end else if (taken[h] || expire[h] || flushing[h]) begin
          slot_valid_q[h] <= 1'b0;
        end else if (slot_valid_q[h] && (age_q[h] != '1)) begin
          age_q[h] <= age_q[h] + AgeW'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Packet build
  // ===========================================================================

  host_t                             rr_q;
  host_t                             pick;
  logic                              pick_valid;
  logic                              abort;
  insert_slot_t                      pick_slot;
  hdr_t                              build_hdr_q;
  logic         [8*PayloadBytes-1:0] build_plain_q;
  byte_t                             build_hec_q;
  logic         [              15:0] build_seed_q;
  logic         [8*PayloadBytes-1:0] build_wire_q;
  logic         [              15:0] build_crc_q;
  phase_t                            send_count_q;
  logic         [          PktW-1:0] packet;

  // Round robin from the host after the last one picked
  always_comb begin
    pick       = '0;
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (pickable[h]) begin
        pick       = host_t'(h);
        pick_valid = 1'b1;
        pick_slot  = slot_q[h];
      end
    end
    for (int h = NumHosts - 1; h >= 0; h--) begin
      if (pickable[h] && (host_t'(h) >= rr_q)) begin
        pick      = host_t'(h);
        pick_slot = slot_q[h];
      end
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      building[h] = (build_host_q == host_t'(h));
    end
  end

  assign abort = (build_q inside {BuildHeader, BuildScramble, BuildCheck, BuildReady}) &&
                 ((building & (loading | expire | flushing)) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q       <= BuildIdle;
      build_host_q  <= '0;
      rr_q          <= '0;
      build_hdr_q   <= '0;
      build_plain_q <= '0;
      build_hec_q   <= '0;
      build_seed_q  <= '0;
      build_wire_q  <= '0;
      build_crc_q   <= '0;
      send_count_q  <= '0;
    end else if (abort) begin
      build_q <= BuildIdle;
    end else begin
      case (build_q)
        BuildIdle: begin
          if (pick_valid) begin
            build_q       <= BuildHeader;
            build_host_q  <= pick;
            rr_q          <= (pick == host_t'(NumHosts - 1)) ? '0 : pick + host_t'(1);
            build_hdr_q   <= pick_slot.hdr;
            build_plain_q <= {pick_slot.status, 8'h00, pick_slot.data, 16'h0000};
          end
        end
        BuildHeader: begin
          build_q      <= BuildScramble;
          build_hec_q  <= hec_of(build_hdr_q);
          build_seed_q <= crc16_hdr(build_hdr_q);
        end
        BuildScramble: begin
          build_q      <= BuildCheck;
          build_wire_q <= build_plain_q ^ scramble_key(build_seed_q);
        end
        BuildCheck: begin
          build_q     <= BuildReady;
          build_crc_q <= crc16_payload(build_seed_q, build_wire_q);
        end
        BuildReady: begin
          if (start) begin
            build_q      <= BuildSend;
            send_count_q <= phase_t'(1);
          end
        end
        BuildSend: begin
          send_count_q <= send_count_q + phase_t'(1);
          if (send_count_q == LastByte) begin
            build_q <= BuildIdle;
          end
        end
        default: build_q <= BuildIdle;
      endcase
    end
  end

  assign packet = {build_hdr_q, build_hec_q, build_wire_q, build_crc_q};

  // ===========================================================================
  // Output select and insertion buffer
  // ===========================================================================

  out_sel_e                out_sel_q;
  out_sel_e                out_sel_d;
  byte_t    [PktBytes-1:0] buffer_q;
  phase_t                  pointer_q;
  byte_t                   ring_q;
  byte_t                   ring_d;

  assign start = (out_sel_q == OutDirect) && (build_q == BuildReady) && !abort && boundary_i &&
                 last_good_i;

  always_comb begin
    out_sel_d = out_sel_q;
    ring_d    = byte_i;
    case (out_sel_q)
      OutDirect: begin
        if (start) begin
          out_sel_d = OutInsert;
          ring_d    = packet[PktW-1-:8];
        end
      end
      OutInsert: begin
        ring_d = packet[PktW-1-8*send_count_q-:8];
        if (send_count_q == LastByte) begin
          out_sel_d = drop_i ? OutDirect : OutBuffer;
        end
      end
      OutBuffer: begin
        ring_d = buffer_q[pointer_q];
        if (drop_i) begin
          out_sel_d = OutDirect;
        end
      end
      default: out_sel_d = OutDirect;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sel_q <= OutDirect;
      pointer_q <= '0;
    end else begin
      out_sel_q <= out_sel_d;
      pointer_q <= pointer_q + phase_t'(1);
    end
  end

  // Forwarding data is not reset, so bytes pass during a ring-side reset
  always_ff @(posedge clk_i) begin
    buffer_q[pointer_q] <= byte_i;
    ring_q              <= ring_d;
  end

  assign data_o = ring_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_out_sel_known, out_sel_q, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_build_known, build_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_load_host_in_range, load_valid_i |-> load_host_i < host_t'(NumHosts), clk_i, rst_ni)
  `MPSN_ASSERT(a_no_load_while_flushed, (loading & flushing) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_flushed_slot_cleared, flushing != '0 |=> (slot_valid_q & $past(flushing)) == '0,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_flushed_not_started, start |-> (building & flushing) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_start_at_boundary, start |-> boundary_i && last_good_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_send_in_insert, (build_q == BuildSend) == (out_sel_q == OutInsert), clk_i, rst_ni)
  `MPSN_ASSERT(a_insert_whole_packet, start |=> (out_sel_q == OutInsert) [* PktBytes - 1], clk_i,
               rst_ni)
  `MPSN_ASSERT(a_no_insert_while_buffered, out_sel_q == OutBuffer |-> !start, clk_i, rst_ni)
  `MPSN_ASSERT(a_sent_slot_cleared, (taken & ~loading) != '0 |=> (slot_valid_q & $past
                                (taken & ~loading)) == '0, clk_i, rst_ni)

endmodule

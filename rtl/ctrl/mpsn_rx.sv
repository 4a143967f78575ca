// =============================================================================
// mpsn_rx.sv : ring response receiver
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_rx
  import mpsn_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  byte_t                      rx_data_i,
    input  logic         [        3:0] alpha_i,
    input  logic         [        3:0] delta_i,
    input  tag_view_t    [NumTags-1:0] tag_view_i,
    output logic                       evt_valid_o,
    output rx_evt_t                    evt_o,
    output delin_state_e               state_o,
    output logic                       hec_bad_o,
    output logic                       crc_bad_o,
    output logic                       stale_o,
    output logic                       unserved_o,
    output logic                       sync_lost_o
);

  localparam int unsigned HdrW = 8 * HdrBytes;
  localparam int unsigned PayloadW = 8 * PayloadBytes;
  localparam phase_t FirstIndex = '0;
  localparam phase_t HecIndex = phase_t'(HdrBytes);
  localparam phase_t CrcHighIndex = phase_t'(PktBytes - 2);
  localparam phase_t LastIndex = phase_t'(PktBytes - 1);

  // ===========================================================================
  // Delineation
  // ===========================================================================

  delin_state_e delin_state;
  phase_t       byte_index;
  logic         hdr_valid;
  logic         hdr_good;
  logic         last_good;
  logic         lock_moved;
  logic         sync_lost;

  mpsn_delin u_delin (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .data_i      (rx_data_i),
      .alpha_i     (alpha_i),
      .delta_i     (delta_i),
      .state_o     (delin_state),
      .byte_index_o(byte_index),
      .hdr_valid_o (hdr_valid),
      .hdr_good_o  (hdr_good),
      .last_good_o (last_good),
      .lock_moved_o(lock_moved),
      .sync_lost_o (sync_lost)
  );

  // ===========================================================================
  // Packet assembly
  // ===========================================================================

  logic in_sync;
  logic active_q;
  logic take_byte;

  // A lock move ends the packet of the old phase, and a packet of the new
  // phase can start in the same cycle
  assign in_sync   = (delin_state == DelinSync);
  assign take_byte = in_sync && ((active_q && !lock_moved) || (byte_index == FirstIndex));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!in_sync) begin
      active_q <= 1'b0;
    end else if (byte_index == FirstIndex) begin
      active_q <= 1'b1;
    end else if (lock_moved) begin
      active_q <= 1'b0;
    end
  end

  logic      [    HdrW-1:0] hdr_bytes_q;
  logic      [        15:0] crc_q;
  logic      [        15:0] key_q;
  key_step_t                key_step;
  logic      [PayloadW-1:0] plain_q;
  byte_t                    crc_high_q;
  logic                     hec_good_q;
  logic                     payload_byte;

  // The key register takes the header's CRC-16 at the HEC and steps eight
  // times a payload byte, since the 64 steps of the whole key are too deep
  // for one cycle
  assign key_step     = scramble_step(key_q);
  assign payload_byte = (byte_index > HecIndex) && (byte_index < CrcHighIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_bytes_q <= '0;
      crc_q       <= '0;
      key_q       <= '0;
      plain_q     <= '0;
      crc_high_q  <= '0;
      hec_good_q  <= 1'b0;
    end else if (take_byte) begin
      if (byte_index == FirstIndex) begin
        hdr_bytes_q <= {hdr_bytes_q[HdrW-9:0], rx_data_i};
        crc_q       <= crc16_byte(Crc16Init, rx_data_i);
      end else if (byte_index < HecIndex) begin
        hdr_bytes_q <= {hdr_bytes_q[HdrW-9:0], rx_data_i};
        crc_q       <= crc16_byte(crc_q, rx_data_i);
      end else if (byte_index == HecIndex) begin
        key_q <= crc_q;
      end else if (payload_byte) begin
        crc_q   <= crc16_byte(crc_q, rx_data_i);
        plain_q <= {plain_q[PayloadW-9:0], rx_data_i ^ key_step.key};
        key_q   <= key_step.state;
      end else if (byte_index == CrcHighIndex) begin
        crc_high_q <= rx_data_i;
      end

      if (hdr_valid) begin
        hec_good_q <= hdr_good;
      end
    end
  end

  // ===========================================================================
  // Check stage
  // ===========================================================================

  logic                done_q;
  logic                done_hec_q;
  logic                done_crc_q;
  hdr_t                done_hdr_q;
  logic [PayloadW-1:0] done_payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q         <= 1'b0;
      done_hec_q     <= 1'b0;
      done_crc_q     <= 1'b0;
      done_hdr_q     <= '0;
      done_payload_q <= '0;
    end else begin
      done_q <= take_byte && active_q && (byte_index == LastIndex);
      if (take_byte && (byte_index == LastIndex)) begin
        done_hec_q     <= hec_good_q;
        done_crc_q     <= (crc_q == {crc_high_q, rx_data_i});
        done_hdr_q     <= hdr_bytes_q;
        done_payload_q <= plain_q;
      end
    end
  end

  // ===========================================================================
  // Classification and tag match
  // ===========================================================================

  rsp_payload_t done_rsp;
  tag_view_t    view;
  logic         good;
  logic         fields_match;
  logic         node_match;
  logic         evt_valid_d;
  rx_kind_e     evt_kind_d;
  logic         stale_d;
  logic         unserved_d;

  assign done_rsp = done_payload_q;
  assign view = tag_view_i[done_hdr_q.tag];
  assign good = done_q && done_hec_q && done_crc_q;

  assign fields_match = (view.state == TagWaiting)
                     && (view.host == done_hdr_q.host)
                     && (view.seq == done_hdr_q.seq)
                     && (view.op == done_hdr_q.op)
                     && (view.addr == done_hdr_q.addr);
  assign node_match = (view.node == done_hdr_q.node);

  always_comb begin
    evt_valid_d = 1'b0;
    evt_kind_d  = RxFinal;
    stale_d     = 1'b0;
    unserved_d  = 1'b0;
    if (good) begin
      unique case (done_hdr_q.kind)
        KindResponse: begin
          if (done_rsp.status.final_rsp) begin
            if (view.bcast) begin
              evt_kind_d  = RxAck;
              evt_valid_d = fields_match;
            end else begin
              evt_kind_d  = RxFinal;
              evt_valid_d = fields_match && node_match;
            end
            stale_d = !evt_valid_d;
          end
        end
        KindRequest: begin
          evt_kind_d  = RxUnserved;
          evt_valid_d = fields_match && node_match && !view.bcast;
          unserved_d  = evt_valid_d;
          stale_d     = !evt_valid_d;
        end
        KindBroadcast: begin
          evt_kind_d  = RxBroadcast;
          evt_valid_d = fields_match && node_match && view.bcast;
          stale_d     = !evt_valid_d;
        end
        KindIdle: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic    evt_valid_q;
  rx_evt_t evt_q;
  logic    hec_bad_q;
  logic    crc_bad_q;
  logic    stale_q;
  logic    unserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
      hec_bad_q   <= 1'b0;
      crc_bad_q   <= 1'b0;
      stale_q     <= 1'b0;
      unserved_q  <= 1'b0;
    end else begin
      evt_valid_q <= evt_valid_d;
      if (evt_valid_d) begin
        evt_q.kind   <= evt_kind_d;
        evt_q.hdr    <= done_hdr_q;
        evt_q.status <= done_rsp.status;
        evt_q.data   <= done_rsp.data;
      end
      hec_bad_q  <= hdr_valid && !hdr_good;
      crc_bad_q  <= done_q && done_hec_q && !done_crc_q;
      stale_q    <= stale_d;
      unserved_q <= unserved_d;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o       = evt_q;
  assign state_o     = delin_state;
  assign hec_bad_o   = hec_bad_q;
  assign crc_bad_o   = crc_bad_q;
  assign stale_o     = stale_q;
  assign unserved_o  = unserved_q;
  assign sync_lost_o = sync_lost;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_event_valid_known, evt_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_event_known, evt_valid_o ? evt_o : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_pulses_known, {hec_bad_o, crc_bad_o, stale_o, unserved_o, sync_lost_o}, clk_i,
                     rst_ni)
  `MPSN_ASSERT(a_header_checked_at_six, in_sync && (byte_index == HecIndex + phase_t'(1)) |-> hdr_valid,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_event_or_stale, !(evt_valid_o && stale_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_event_is_checked, evt_valid_o |-> $past(done_q && done_hec_q && done_crc_q), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_event_tag_waiting, evt_valid_d |-> view.state == TagWaiting, clk_i, rst_ni)

  // The insertion flag serves nodes, and info and reserved carry nothing here
  logic unused;
  assign unused = ^{last_good, done_rsp.info, done_rsp.reserved};

endmodule

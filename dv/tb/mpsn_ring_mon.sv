// =============================================================================
// mpsn_ring_mon.sv : packet monitor at the controller ring ports
// =============================================================================

module mpsn_ring_mon #(
  parameter int Ring = 0
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [7:0] tx_i,
  input logic [7:0] rx_i
);

  timeunit 1ps;
  timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;


  localparam int KeepPackets = 512;

  pkt_bits_t       tx_window;
  pkt_bits_t       rx_window;
  longint unsigned tx_at   [NumTags];
  int              rx_phase;
  hdr_t            tx_hdr  [NumTags];

  initial begin
    tx_window = '0;
    rx_window = '0;
    rx_phase  = -1;
    for (int t = 0; t < NumTags; t++) begin
      tx_at[t]  = 0;
      tx_hdr[t] = '0;
    end
  end

  function automatic bit same_request(hdr_t a, hdr_t b);
    return a.node == b.node && a.tag == b.tag && a.host == b.host && a.op == b.op
        && a.seq == b.seq && a.addr == b.addr;
  endfunction

  // ===========================================================================
  // Transmit side
  // ===========================================================================

  always @(posedge clk_i) begin
    pkt_bits_t   window;
    hdr_t        hdr;
    logic [63:0] plain;
    bit          hec_ok;
    bit          crc_ok;
    mon_pkt_t    rec;
    window    = {tx_window[119:0], tx_i};
    tx_window = window;
    if (rst_ni && tb_hec_ok(window)) begin
      tb_parse(window, hdr, plain, hec_ok, crc_ok);
      if (crc_ok && hdr.kind != KindIdle) begin
        rec.hdr    = hdr;
        rec.plain  = plain;
        rec.crc_ok = crc_ok;
        rec.at     = cycle - 15;
        rec.serial = 0;
        if (hdr.kind == KindRequest) begin
          tx_serial[Ring][hdr.node]++;
          rec.serial = tx_serial[Ring][hdr.node];
          tx_req[Ring][hdr.node].push_back(rec);
          if (tx_req[Ring][hdr.node].size() > KeepPackets) begin
            void'(tx_req[Ring][hdr.node].pop_front());
          end
        end else if (hdr.kind == KindBroadcast) begin
          tx_bc[Ring].push_back(rec);
          if (tx_bc[Ring].size() > KeepPackets) begin
            void'(tx_bc[Ring].pop_front());
          end
        end
        tx_at[hdr.tag]  = rec.at;
        tx_hdr[hdr.tag] = hdr;
        tb_debug($sformatf("ring %0d tx %s", Ring, hdr_str(hdr)));
      end
    end
  end

  // ===========================================================================
  // Receive side
  // ===========================================================================

  always @(posedge clk_i) begin
    pkt_bits_t   window;
    hdr_t        hdr;
    logic [63:0] plain;
    bit          hec_ok;
    bit          crc_ok;
    mon_pkt_t    rec;
    window    = {rx_window[119:0], rx_i};
    rx_window = window;
    if (tb_hec_ok(window)) begin
      tb_parse(window, hdr, plain, hec_ok, crc_ok);
      // A good HEC alone also turns up at false byte phases, so a bad CRC-16
      // is counted only at the phase of the last whole good packet.
      if (crc_ok) begin
        rx_phase = int'(cycle % PktLen);
      end
      if (!crc_ok && int'(cycle % PktLen) == rx_phase) begin
        rx_bad_crc[Ring]++;
      end else if (crc_ok && hdr.kind != KindIdle) begin
        rec.hdr    = hdr;
        rec.plain  = plain;
        rec.crc_ok = crc_ok;
        rec.at     = cycle - 15;
        rec.serial = 0;
        if (hdr.host != ProbeHost && same_request(hdr, tx_hdr[hdr.tag])
            && (hdr.kind == KindRequest || (hdr.kind == KindResponse && !plain[63]))) begin
          if (rec.at - tx_at[hdr.tag] > ring_trip_max[Ring]) begin
            ring_trip_max[Ring] = rec.at - tx_at[hdr.tag];
          end
        end
        if (hdr.kind == KindResponse && plain[63]) begin
          rx_finals[Ring]++;
          rx_fin[Ring][hdr.node].push_back(rec);
          if (rx_fin[Ring][hdr.node].size() > KeepPackets) begin
            void'(rx_fin[Ring][hdr.node].pop_front());
          end
          tb_debug($sformatf("ring %0d rx final %s code %0d data %08h", Ring, hdr_str(hdr),
                             plain[62:59], plain[47:16]));
        end else if (hdr.kind == KindResponse) begin
          rx_pending[Ring]++;
        end else if (hdr.kind == KindRequest) begin
          rx_unserved[Ring]++;
        end
      end
    end
  end

endmodule

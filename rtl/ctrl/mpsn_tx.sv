// =============================================================================
// mpsn_tx.sv : ring packet transmitter
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_tx
  import mpsn_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic  [4:0] idle_min_i,
    input  logic  [7:0] flush_len_i,
    input  logic        pkt_valid_i,
    input  pkt_t        pkt_i,
    output logic        pkt_ready_o,
    input  logic        flush_i,
    output logic        flush_busy_o,
    output byte_t       tx_data_o
);

  localparam int unsigned PayloadW = 8 * PayloadBytes;
  localparam int unsigned RunW = 5;
  localparam int unsigned FlushW = 8;
  localparam phase_t LastIndex = phase_t'(PktBytes - 1);
  localparam phase_t HecIndex = phase_t'(HdrBytes);
  localparam phase_t SeedIndex = phase_t'(1);
  localparam phase_t KeyIndex = phase_t'(2);
  localparam phase_t CrcHighIndex = phase_t'(PktBytes - 2);
  localparam logic [RunW-1:0] RunMax = '1;

  // ===========================================================================
  // Slot timing
  // ===========================================================================

  // index_q names the packet byte loaded into the output register this cycle
  logic   started_q;
  phase_t index_q;
  logic   slot_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      index_q   <= '0;
    end else begin
      started_q <= 1'b1;
      if (started_q) begin
        index_q <= index_q + phase_t'(1);
      end
    end
  end

  assign slot_start = started_q && (index_q == '0);

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  logic [  FlushW-1:0] flush_left_q;
  logic                flush_busy_q;
  logic [    RunW-1:0] busy_run_q;
  logic                flush_now;
  logic                idle_due;
  logic                take;
  hdr_t                next_hdr;
  logic [PayloadW-1:0] next_payload;

  assign flush_now    = (flush_left_q != '0);
  assign idle_due     = (idle_min_i != '0) && (busy_run_q >= idle_min_i - RunW'(1));
  assign pkt_ready_o  = slot_start && !flush_now && !idle_due;
  assign take         = pkt_ready_o && pkt_valid_i;

  assign next_hdr     = take ? pkt_i.hdr : '0;
  assign next_payload = take ? pkt_i.payload : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_left_q <= '0;
      flush_busy_q <= 1'b0;
      busy_run_q   <= '0;
    end else begin
      if (slot_start) begin
        if (take) begin
          if (busy_run_q != RunMax) begin
            busy_run_q <= busy_run_q + RunW'(1);
          end
        end else begin
          busy_run_q <= '0;
        end
      end

      if (flush_i) begin
        flush_left_q <= flush_len_i;
      end else if (slot_start && flush_now) begin
        flush_left_q <= flush_left_q - FlushW'(1);
      end

      // Busy ends once the last byte of the last flush idle is out
      if (flush_i) begin
        flush_busy_q <= 1'b1;
      end else if ((index_q == LastIndex) && !flush_now) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign flush_busy_o = flush_busy_q;

  // ===========================================================================
  // Check bytes and scrambling
  // ===========================================================================

  hdr_t                 hdr_q;
  logic  [PayloadW-1:0] payload_q;
  byte_t                hec_q;
  logic  [        15:0] seed_q;
  logic  [PayloadW-1:0] wire_q;
  logic  [        15:0] crc_q;
  logic                 payload_byte;

  assign payload_byte = (index_q > HecIndex) && (index_q < CrcHighIndex);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_q     <= '0;
      payload_q <= '0;
      hec_q     <= '0;
      seed_q    <= '0;
      wire_q    <= '0;
      crc_q     <= '0;
    end else begin
      if (slot_start) begin
        hdr_q     <= next_hdr;
        payload_q <= next_payload;
      end

      if (index_q == SeedIndex) begin
        hec_q  <= hec_of(hdr_q);
        seed_q <= crc16_hdr(hdr_q);
      end

      if (index_q == KeyIndex) begin
        wire_q <= payload_q ^ scramble_key(seed_q);
        crc_q  <= seed_q;
      end else if (payload_byte) begin
        wire_q <= {wire_q[PayloadW-9:0], 8'h00};
        crc_q  <= crc16_byte(crc_q, wire_q[PayloadW-1-:8]);
      end
    end
  end

  // ===========================================================================
  // Output byte
  // ===========================================================================

  logic  [8*HdrBytes-9:0] hdr_tail;
  byte_t                  out_d;
  byte_t                  out_q;

  assign hdr_tail = hdr_q[8*HdrBytes-9:0];

  always_comb begin
    out_d = '0;
    if (started_q) begin
      case (index_q)
        phase_t'(0): out_d = next_hdr[8*HdrBytes-1-:8];
        phase_t'(1): out_d = hdr_tail[31:24];
        phase_t'(2): out_d = hdr_tail[23:16];
        phase_t'(3): out_d = hdr_tail[15:8];
        phase_t'(4): out_d = hdr_tail[7:0];
        HecIndex: out_d = hec_q;
        CrcHighIndex: out_d = crc_q[15:8];
        LastIndex: out_d = crc_q[7:0];
        default: out_d = wire_q[PayloadW-1-:8];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_d;
    end
  end

  assign tx_data_o = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_ready_known, pkt_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_valid_known, pkt_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_data_known, tx_data_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_ready_at_slot_start, pkt_ready_o |-> index_q == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_busy_after_flush, flush_i |=> flush_busy_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_idle_minimum_kept, (idle_min_i != '0) && slot_start |-> busy_run_q < idle_min_i,
               clk_i, rst_ni)

endmodule

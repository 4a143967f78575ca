// =============================================================================
// mpsn_node_ring.sv : ring node datapath and in-place conversion
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_ring
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  node_t                         node_id_i,
    input  byte_t                         ring_data_i,
    output byte_t                         ring_data_o,
    // Delineator
    input  delin_state_e                  delin_state_i,
    input  phase_t                        byte_index_i,
    input  logic                          hdr_valid_i,
    input  logic                          hdr_good_i,
    input  logic                          last_good_i,
    // Node-local registers
    output reg_addr_t                     local_addr_o,
    input  word_t                         local_data_i,
    input  logic                          local_exists_i,
    input  logic                          local_writable_i,
    output logic                          local_wr_valid_o,
    output reg_addr_t                     local_wr_addr_o,
    output word_t                         local_wr_data_o,
    input  logic          [NumGroups-1:0] group_mask_i,
    input  logic          [         15:0] insert_limit_i,
    output logic                          hec_error_o,
    output logic                          crc_error_o,
    output logic          [          1:0] insert_drops_o,
    output host_record_t  [ NumHosts-1:0] records_o,
    output bcast_record_t [ NumHosts-1:0] bcast_records_o,
    output logic          [ NumHosts-1:0] busy_o,
    // Bridge
    output logic                          req_valid_o,
    output bridge_req_t                   req_o,
    input  logic                          req_ready_i,
    input  logic                          rsp_valid_i,
    input  bridge_rsp_t                   rsp_i,
    input  logic                          stalled_i,
    input  logic                          inst_reset_i
);

  localparam int unsigned PayloadW = 8 * PayloadBytes;
  localparam int unsigned HdrW = 8 * HdrBytes;

  localparam phase_t IdxFirst = phase_t'(0);
  localparam phase_t IdxHec = phase_t'(HdrBytes);
  localparam phase_t IdxPayload = phase_t'(HdrBytes + 1);
  localparam phase_t IdxPayloadLast = phase_t'(HdrBytes + PayloadBytes);
  localparam phase_t IdxCrcHigh = phase_t'(PktBytes - 2);
  localparam phase_t IdxCrcLow = phase_t'(PktBytes - 1);

  // ===========================================================================
  // First stage
  // ===========================================================================

  byte_t  s1_data_q;
  phase_t s1_index_q;
  logic   s1_sync_q;
  phase_t prev_index_q;
  logic   live_q;
  logic   live;

  // Forwarding data is not reset, so bytes pass during a ring-side reset
  always_ff @(posedge clk_i) begin
    s1_data_q <= ring_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_index_q   <= '0;
      s1_sync_q    <= 1'b0;
      prev_index_q <= '0;
      live_q       <= 1'b0;
    end else begin
      s1_index_q   <= byte_index_i;
      s1_sync_q    <= (delin_state_i == DelinSync);
      prev_index_q <= s1_index_q;
      live_q       <= live;
    end
  end

  // A packet is followed only while its bytes arrive in order from byte 0 at
  // the locked phase. A lock move in mid-packet ends the conversion.
  assign live = s1_sync_q &&
                ((s1_index_q == IdxFirst) || (live_q && (s1_index_q == prev_index_q + phase_t'(1))));

  logic at_first;
  logic at_header;
  logic at_hec;
  logic at_payload;
  logic at_crc_high;
  logic at_crc_low;

  assign at_first    = live && (s1_index_q == IdxFirst);
  assign at_header   = live && (s1_index_q < IdxHec);
  assign at_hec      = live && (s1_index_q == IdxHec);
  assign at_payload  = live && (s1_index_q >= IdxPayload) && (s1_index_q <= IdxPayloadLast);
  assign at_crc_high = live && (s1_index_q == IdxCrcHigh);
  assign at_crc_low  = live && (s1_index_q == IdxCrcLow);

  // ===========================================================================
  // Header and checks of the incoming packet
  // ===========================================================================

  logic  [    HdrW-1:0] hdr_bytes_q;
  hdr_t                 hdr;
  logic  [        15:0] crc_q;
  logic  [PayloadW-1:0] key_q;
  logic                 hdr_ok_q;
  logic                 crc_high_ok_q;
  logic                 crc_good;
  byte_t                plain_in;
  logic  [PayloadW-1:0] words_q;
  logic                 final_in_q;

  assign hdr      = hdr_t'(hdr_bytes_q);
  assign plain_in = s1_data_q ^ key_q[PayloadW-1-:8];
  assign crc_good = crc_high_ok_q && (s1_data_q == crc_q[7:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_bytes_q   <= '0;
      crc_q         <= Crc16Init;
      key_q         <= '0;
      hdr_ok_q      <= 1'b0;
      crc_high_ok_q <= 1'b0;
      words_q       <= '0;
      final_in_q    <= 1'b0;
    end else begin
      if (at_header) begin
        hdr_bytes_q <= {hdr_bytes_q[HdrW-9:0], s1_data_q};
      end

      if (at_first) begin
        crc_q <= crc16_byte(Crc16Init, {2'b00, s1_data_q[5:0]});
      end else if (at_header || at_payload) begin
        crc_q <= crc16_byte(crc_q, s1_data_q);
      end

      if (at_hec) begin
        key_q    <= scramble_key(crc_q);
        hdr_ok_q <= hdr_valid_i && hdr_good_i;
      end else if (at_payload) begin
        key_q <= {key_q[PayloadW-9:0], 8'h00};
      end else if (!live || at_first) begin
        hdr_ok_q <= 1'b0;
      end

      if (at_payload) begin
        words_q <= {words_q[PayloadW-9:0], plain_in};
      end

      if (live && (s1_index_q == IdxPayload)) begin
        final_in_q <= plain_in[7];
      end

      if (at_crc_high) begin
        crc_high_ok_q <= (s1_data_q == crc_q[15:8]);
      end
    end
  end

  assign hec_error_o = hdr_valid_i && !hdr_good_i;

  // ===========================================================================
  // Decision
  // ===========================================================================

  node_rule_e                 decide_rule;
  rsp_status_t                decide_status;
  word_t                      decide_data;
  logic                       convert_now;
  logic                       convert_q;
  logic                       rewrite_q;
  node_rule_e                 rule_q;
  rsp_status_t                status_q;
  word_t                      data_q;
  logic        [PayloadW-1:0] answer_q;

  assign convert_now = at_first && (kind_e'(s1_data_q[7:6]) == KindRequest) &&
                       (s1_data_q[NodeW-1:0] == node_id_i);
  assign local_addr_o = hdr.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_q <= 1'b0;
      rewrite_q <= 1'b0;
      rule_q    <= RuleNone;
      status_q  <= '0;
      data_q    <= '0;
      answer_q  <= '0;
    end else begin
      if (at_first || !live) begin
        convert_q <= convert_now;
      end

      // The payload is decided from the registered header as the HEC passes
      if (at_hec) begin
        rewrite_q <= convert_q && hdr_valid_i && hdr_good_i;
        rule_q    <= decide_rule;
        status_q  <= decide_status;
        data_q    <= decide_data;
        answer_q  <= {decide_status, 8'h00, decide_data, 16'h0000};
      end else if (at_payload) begin
        answer_q <= {answer_q[PayloadW-9:0], 8'h00};
      end else if (at_first || !live) begin
        rewrite_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Rewrite
  // ===========================================================================

  byte_t        out_byte;
  byte_t        payload_out;
  logic  [15:0] fix_q;

  assign payload_out = answer_q[PayloadW-1-:8] ^ key_q[PayloadW-1-:8];

  always_comb begin
    out_byte = s1_data_q;
    if (convert_now) begin
      out_byte = s1_data_q ^ KindFlipMask;
    end else if (at_hec && convert_q) begin
      out_byte = s1_data_q ^ HecKindFix;
    end else if (at_payload && rewrite_q) begin
      out_byte = payload_out;
    end else if (at_crc_high && rewrite_q) begin
      out_byte = s1_data_q ^ fix_q[15:8];
    end else if (at_crc_low && rewrite_q) begin
      out_byte = s1_data_q ^ fix_q[7:0];
    end
  end

  // The CRC-16 of the change is added to the received check bytes, so a
  // payload corrupted upstream still fails downstream.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_q <= '0;
    end else if (at_hec) begin
      fix_q <= '0;
    end else if (at_payload && rewrite_q) begin
      fix_q <= crc16_byte(fix_q, s1_data_q ^ payload_out);
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic         commit_request_q;
  logic         commit_bcast_q;
  logic         crc_error_q;
  node_commit_t commit_q;
  logic         drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_request_q <= 1'b0;
      commit_bcast_q   <= 1'b0;
      crc_error_q      <= 1'b0;
      commit_q         <= '0;
    end else begin
      commit_request_q <= at_crc_low && rewrite_q && crc_good;
      commit_bcast_q   <= at_crc_low && hdr_ok_q && (hdr.kind == KindBroadcast) && crc_good;
      crc_error_q      <= at_crc_low && rewrite_q && !crc_good;
      if (at_crc_low) begin
        commit_q.hdr            <= hdr;
        commit_q.word0          <= words_q[PayloadW-1-:DataW];
        commit_q.word1          <= words_q[DataW-1:0];
        commit_q.rule           <= rule_q;
        commit_q.status         <= status_q;
        commit_q.data           <= data_q;
        commit_q.local_value    <= local_data_i;
        commit_q.local_writable <= local_writable_i;
        commit_q.cas_equal      <= (words_q[PayloadW-1-:DataW] == local_data_i);
      end
    end
  end

  assign crc_error_o = crc_error_q;

  // Idle packets and PENDING responses with good checks drain the buffer
  assign drop = at_crc_low && hdr_ok_q && crc_good &&
                ((hdr.kind == KindIdle) || ((hdr.kind == KindResponse) && !final_in_q) ||
                 (rewrite_q && !status_q.final_rsp));

  // ===========================================================================
  // Records and queue
  // ===========================================================================

  logic         load_valid;
  host_t        load_host;
  insert_slot_t load_slot;
  logic         flush_valid;
  host_t        flush_host;
  logic         hold_valid;

  // From the decision at the HEC to the commit
  assign hold_valid = (at_hec && convert_q) || rewrite_q;

  mpsn_node_record u_record (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (node_id_i),
      .hdr_i           (hdr),
      .local_data_i    (local_data_i),
      .local_exists_i  (local_exists_i),
      .local_writable_i(local_writable_i),
      .stalled_i       (stalled_i),
      .inst_reset_i    (inst_reset_i),
      .rule_o          (decide_rule),
      .status_o        (decide_status),
      .data_o          (decide_data),
      .hold_valid_i    (hold_valid),
      .hold_host_i     (hdr.host),
      .commit_request_i(commit_request_q),
      .commit_bcast_i  (commit_bcast_q),
      .commit_i        (commit_q),
      .group_mask_i    (group_mask_i),
      .local_wr_valid_o(local_wr_valid_o),
      .local_wr_addr_o (local_wr_addr_o),
      .local_wr_data_o (local_wr_data_o),
      .req_valid_o     (req_valid_o),
      .req_o           (req_o),
      .req_ready_i     (req_ready_i),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_i           (rsp_i),
      .load_valid_o    (load_valid),
      .load_host_o     (load_host),
      .load_slot_o     (load_slot),
      .flush_valid_o   (flush_valid),
      .flush_host_o    (flush_host),
      .records_o       (records_o),
      .bcast_records_o (bcast_records_o),
      .busy_o          (busy_o)
  );

  // ===========================================================================
  // Insertion
  // ===========================================================================

  mpsn_node_insert u_insert (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .byte_i        (out_byte),
      .boundary_i    (at_first),
      .last_good_i   (last_good_i),
      .drop_i        (drop),
      .data_o        (ring_data_o),
      .load_valid_i  (load_valid),
      .load_host_i   (load_host),
      .load_slot_i   (load_slot),
      .flush_valid_i (flush_valid),
      .flush_host_i  (flush_host),
      .insert_limit_i(insert_limit_i),
      .insert_drops_o(insert_drops_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(LiveKnown, live, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(CommitKnown, {commit_request_q, commit_bcast_q, crc_error_q}, clk_i, rst_ni)
  `MPSN_ASSERT(ConvertOnlyInSync, convert_now |-> s1_sync_q, clk_i, rst_ni)
  `MPSN_ASSERT(RewriteNeedsConvert, rewrite_q |-> convert_q, clk_i, rst_ni)
  `MPSN_ASSERT(DecisionAtHec, hdr_valid_i && live_q |-> live && (s1_index_q == IdxHec), clk_i,
               rst_ni)
  `MPSN_ASSERT(CommitExclusive, !(commit_request_q && commit_bcast_q), clk_i, rst_ni)
  `MPSN_ASSERT(DropAtLastByte, drop |-> s1_index_q == IdxCrcLow, clk_i, rst_ni)

endmodule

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
    input  logic                          lock_moved_i,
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
  logic   in_order;
  logic   live;
  logic   convert_q;
  phase_t convert_index_q;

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

  // A packet is live while its bytes arrive in order from byte 0 at the
  // locked phase. No packet starts while a conversion is followed, nor on
  // the byte after the HEC whose check moved the lock, which is still
  // counted at the old phase.
  assign in_order = live_q && (s1_index_q == prev_index_q + phase_t'(1));
  assign live = s1_sync_q && ((s1_index_q == IdxFirst) ? !convert_q && !lock_moved_i : in_order);

  // ===========================================================================
  // Byte position
  // ===========================================================================

  // A conversion follows its packet by its own count to byte 15, so a lock
  // move or a loss of SYNC in mid-packet cannot cut the response short.
  logic   track;
  phase_t index;
  logic   at_first;
  logic   at_header;
  logic   at_hec;
  logic   at_payload;
  logic   at_crc_high;
  logic   at_crc_low;
  logic   convert_now;
  logic   convert_hec;
  logic   convert_payload;
  logic   convert_crc_high;
  logic   convert_crc_low;

  assign track = live || convert_q;
  assign index = convert_q ? convert_index_q : s1_index_q;

  assign at_first = live && (s1_index_q == IdxFirst);
  assign at_header = track && (index < IdxHec);
  assign at_hec = track && (index == IdxHec);
  assign at_payload = track && (index >= IdxPayload) && (index <= IdxPayloadLast);
  assign at_crc_high = track && (index == IdxCrcHigh);
  assign at_crc_low = track && (index == IdxCrcLow);

  assign convert_now = at_first && (kind_e'(s1_data_q[7:6]) == KindRequest) &&
                       (s1_data_q[NodeW-1:0] == node_id_i);

  assign convert_payload = convert_q && at_payload;
  assign convert_crc_high = convert_q && at_crc_high;
  assign convert_crc_low = convert_q && at_crc_low;

  // The HEC strobe is registered a byte ahead, because the record's hold
  // starts from it on a long path through the completion and insertion.
  logic convert_hec_q;

  assign convert_hec = convert_hec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_q       <= 1'b0;
      convert_index_q <= '0;
      convert_hec_q   <= 1'b0;
    end else begin
      convert_hec_q <= convert_q && (convert_index_q == IdxHec - phase_t'(1));
      if (convert_now) begin
        convert_q       <= 1'b1;
        convert_index_q <= phase_t'(1);
      end else if (convert_q) begin
        convert_index_q <= convert_index_q + phase_t'(1);
        if (convert_index_q == IdxCrcLow) begin
          convert_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Header and checks of the incoming packet
  // ===========================================================================

  logic  [    HdrW-1:0] hdr_bytes_q;
  hdr_t                 hdr;
  logic  [        15:0] crc_q;
  logic  [PayloadW-1:0] key_q;
  logic                 hdr_good;
  logic                 hdr_ok_q;
  logic                 crc_high_ok_q;
  logic                 crc_good;
  byte_t                plain_in;
  logic  [PayloadW-1:0] words_q;
  logic                 final_in_q;

  assign hdr      = hdr_t'(hdr_bytes_q);
  assign hdr_good = hdr_valid_i && hdr_good_i && live;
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
        crc_q <= crc16_byte(Crc16Init, s1_data_q);
      end else if (at_header || at_payload) begin
        crc_q <= crc16_byte(crc_q, s1_data_q);
      end

      if (at_hec) begin
        key_q    <= scramble_key(crc_q);
        hdr_ok_q <= hdr_good;
      end else if (at_payload) begin
        key_q <= {key_q[PayloadW-9:0], 8'h00};
      end else if (!track || at_first) begin
        hdr_ok_q <= 1'b0;
      end

      if (at_payload) begin
        words_q <= {words_q[PayloadW-9:0], plain_in};
      end

      if (track && (index == IdxPayload)) begin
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
  logic                       rewrite_q;
  node_rule_e                 rule_q;
  rsp_status_t                status_q;
  word_t                      data_q;
  logic        [PayloadW-1:0] answer_q;

  assign local_addr_o = hdr.addr;

  // The payload is decided from the registered header as the HEC passes.
  // The rewrite flag stays up through the commit cycle, which the record
  // takes as part of the hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewrite_q <= 1'b0;
      rule_q    <= RuleNone;
      status_q  <= '0;
      data_q    <= '0;
      answer_q  <= '0;
    end else begin
      if (convert_hec) begin
        rewrite_q <= hdr_good;
      end else if (!convert_q) begin
        rewrite_q <= 1'b0;
      end

      if (convert_hec) begin
        rule_q   <= decide_rule;
        status_q <= decide_status;
        data_q   <= decide_data;
        answer_q <= {decide_status, 8'h00, decide_data, 16'h0000};
      end else if (convert_payload) begin
        answer_q <= {answer_q[PayloadW-9:0], 8'h00};
      end
    end
  end

  // ===========================================================================
  // Rewrite and fresh check bytes
  // ===========================================================================

  // The CRC-16 of the bytes sent runs from byte 0 with the kind flipped, so
  // after header byte 4 it is the seed of the response key.
  logic  [        15:0] sent_crc_q;
  logic  [PayloadW-1:0] sent_key_q;
  logic  [        15:0] check_pass;
  logic  [        15:0] check_fail;
  logic                 received_ok;
  logic                 verified;
  logic                 verified_q;
  logic                 crc_bad_q;
  byte_t                out_byte;

  assign check_pass = sent_crc_q;
  assign check_fail = sent_crc_q ^ CrcFailMark;

  // Byte 15 is at the input as byte 14 leaves. Both received check bytes
  // are compared with the registered CRC, and the verdict only selects one
  // of two precomputed output bytes.
  assign received_ok = (s1_data_q == crc_q[15:8]) && (ring_data_i == crc_q[7:0]);
  assign verified    = hdr_ok_q && live && received_ok;

  always_comb begin
    out_byte = s1_data_q;
    if (convert_now) begin
      out_byte = s1_data_q ^ KindFlipMask;
    end else if (convert_hec) begin
      out_byte = s1_data_q ^ HecKindFix;
    end else if (convert_payload && rewrite_q) begin
      out_byte = answer_q[PayloadW-1-:8] ^ sent_key_q[PayloadW-1-:8];
    end else if (convert_crc_high) begin
      out_byte = verified ? check_pass[15:8] : check_fail[15:8];
    end else if (convert_crc_low) begin
      out_byte = verified_q ? check_pass[7:0] : check_fail[7:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_crc_q <= Crc16Init;
      sent_key_q <= '0;
      verified_q <= 1'b0;
      crc_bad_q  <= 1'b0;
    end else begin
      if (convert_now) begin
        sent_crc_q <= crc16_byte(Crc16Init, out_byte);
      end else if (convert_q && (at_header || at_payload)) begin
        sent_crc_q <= crc16_byte(sent_crc_q, out_byte);
      end

      if (convert_hec) begin
        sent_key_q <= scramble_key(sent_crc_q);
      end else if (convert_payload) begin
        sent_key_q <= {sent_key_q[PayloadW-9:0], 8'h00};
      end

      if (convert_crc_high) begin
        verified_q <= verified;
        crc_bad_q  <= hdr_ok_q && !received_ok;
      end else if (!convert_q) begin
        verified_q <= 1'b0;
        crc_bad_q  <= 1'b0;
      end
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
      commit_request_q <= convert_crc_low && verified_q;
      commit_bcast_q   <= at_crc_low && !convert_q && hdr_ok_q && (hdr.kind == KindBroadcast) &&
                          crc_good;
      crc_error_q <= convert_crc_low && crc_bad_q;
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

  // Idle packets and PENDING responses with good checks drain the buffer,
  // the own PENDING answer only when its conversion was verified
  assign drop = at_crc_low &&
                (convert_q ? (verified_q && !status_q.final_rsp) :
                 (hdr_ok_q && crc_good &&
                  ((hdr.kind == KindIdle) || ((hdr.kind == KindResponse) && !final_in_q))));

  // ===========================================================================
  // Records and queue
  // ===========================================================================

  logic         load_valid;
  host_t        load_host;
  insert_slot_t load_slot;
  logic         flush_valid;
  host_t        flush_host;
  logic         hold_valid;
  host_t        hold_host_q;
  hdr_t         hdr_next;
  logic         unused_next;

  // From the decision at the HEC to the commit
  assign hold_valid = convert_hec || rewrite_q;

  // The hold compares the host on a long path through the completion and
  // insertion, so it takes a copy of its own, loaded with header byte 4.
  assign hdr_next = hdr_t'({hdr_bytes_q[HdrW-9:0], s1_data_q});
  assign unused_next = ^{hdr_next.kind, hdr_next.node, hdr_next.tag, hdr_next.op, hdr_next.retry,
                         hdr_next.seq, hdr_next.addr};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_host_q <= '0;
    end else if (convert_q && (convert_index_q == IdxHec - phase_t'(1))) begin
      hold_host_q <= hdr_next.host;
    end
  end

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
      .hold_host_i     (hold_host_q),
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

  `MPSN_ASSERT_KNOWN(a_live_known, live, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_convert_known, {convert_q, verified_q}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_commit_known, {commit_request_q, commit_bcast_q, crc_error_q}, clk_i, rst_ni)
  `MPSN_ASSERT(a_convert_only_in_sync, convert_now |-> s1_sync_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_convert_only_one, convert_q |-> !convert_now, clk_i, rst_ni)
  `MPSN_ASSERT(a_convert_sixteen_bytes, convert_now |=> convert_q [* PktBytes - 1] ##1 !convert_q,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_convert_hec_strobe, convert_hec == (convert_q && at_hec), clk_i, rst_ni)
  `MPSN_ASSERT(a_convert_in_step, live && convert_q |-> s1_index_q == convert_index_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_rewrite_needs_convert, rewrite_q |-> convert_q || $past(convert_crc_low), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_decision_at_hec, hdr_valid_i && live && !lock_moved_i |-> s1_index_q == IdxHec,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_commit_exclusive, !(commit_request_q && commit_bcast_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_drop_at_last_byte, drop |-> index == IdxCrcLow, clk_i, rst_ni)
  `MPSN_ASSERT(a_hold_host_copy, hold_valid |-> hold_host_q == hdr.host, clk_i, rst_ni)
  `MPSN_ASSERT(a_count_only_converted, crc_error_q |-> $past(convert_crc_low), clk_i, rst_ni)

`ifndef SYNTHESIS
  // A request is committed only after a good HEC, both received check bytes
  // good and its packet live at the locked phase up to byte 14
  logic high_byte_good;
  logic high_byte_good_q;
  logic low_byte_good;
  logic both_bytes_good;

  assign high_byte_good  = hdr_ok_q && live && (s1_data_q == crc_q[15:8]);
  assign low_byte_good   = rewrite_q && (s1_data_q == crc_q[7:0]);
  assign both_bytes_good = high_byte_good_q && low_byte_good;

  always_ff @(posedge clk_i) begin
    high_byte_good_q <= high_byte_good;
  end

  `MPSN_ASSERT(a_commit_only_verified, commit_request_q |-> $past(both_bytes_good), clk_i, rst_ni)

  // Check bytes recomputed from the bytes sent, marked unless verified
  logic [8*(PktBytes-1)-1:0] sent_history_q;
  logic [              15:0] check_sent;

  always_ff @(posedge clk_i) begin
    sent_history_q <= {sent_history_q[8*(PktBytes-2)-1:0], out_byte};
  end

  function automatic logic [15:0] check_of(logic [8*(PktBytes-1)-1:0] sent);
    logic [15:0] crc;
    crc = Crc16Init;
    for (int i = 0; i < PktBytes - 2; i++) begin
      if (i != int'(IdxHec)) begin
        crc = crc16_byte(crc, sent[8*(PktBytes-2-i)+:8]);
      end
    end
    return crc;
  endfunction

  assign check_sent = check_of(sent_history_q) ^ (verified_q ? 16'h0000 : CrcFailMark);

  `MPSN_ASSERT(a_check_bytes_fresh, convert_crc_low |-> {sent_history_q[7:0], out_byte} == check_sent,
               clk_i, rst_ni)
`endif

endmodule

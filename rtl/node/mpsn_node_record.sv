// =============================================================================
// mpsn_node_record.sv : node records, host queue and bridge hand-over
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_record
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  node_t                         node_id_i,
    // Decision on the registered header
    input  hdr_t                          hdr_i,
    input  word_t                         local_data_i,
    input  logic                          local_exists_i,
    input  logic                          local_writable_i,
    input  logic                          stalled_i,
    input  logic                          inst_reset_i,
    output node_rule_e                    rule_o,
    output rsp_status_t                   status_o,
    output word_t                         data_o,
    // Host of a request between decision and commit
    input  logic                          hold_valid_i,
    input  host_t                         hold_host_i,
    // Commit after a good CRC-16
    input  logic                          commit_request_i,
    input  logic                          commit_bcast_i,
    input  node_commit_t                  commit_i,
    input  logic          [NumGroups-1:0] group_mask_i,
    output logic                          local_wr_valid_o,
    output reg_addr_t                     local_wr_addr_o,
    output word_t                         local_wr_data_o,
    // Bridge
    output logic                          req_valid_o,
    output bridge_req_t                   req_o,
    input  logic                          req_ready_i,
    input  logic                          rsp_valid_i,
    input  bridge_rsp_t                   rsp_i,
    // Insertion slots
    output logic                          load_valid_o,
    output host_t                         load_host_o,
    output insert_slot_t                  load_slot_o,
    output logic                          flush_valid_o,
    output host_t                         flush_host_o,
    // Views
    output host_record_t  [ NumHosts-1:0] records_o,
    output bcast_record_t [ NumHosts-1:0] bcast_records_o,
    output logic          [ NumHosts-1:0] busy_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  host_record_t  [NumHosts-1:0]               record_q;
  host_record_t  [NumHosts-1:0]               record_d;
  bcast_record_t [NumHosts-1:0]               bcast_q;
  bcast_record_t [NumHosts-1:0]               bcast_d;
  queue_entry_t  [NumHosts-1:0]               queue_q;
  queue_entry_t  [NumHosts-1:0]               queue_d;
  logic          [NumHosts-1:0][NumHosts-1:0] older_q;
  logic          [NumHosts-1:0][NumHosts-1:0] older_d;

  // ===========================================================================
  // Decision
  // ===========================================================================

  host_t                                      dec_host;
  logic                                       dec_host_ok;
  host_record_t                               dec_record;
  logic                                       dec_entry_valid;
  logic                                       dec_entry_bcast;
  seq_t                                       dec_entry_seq;
  sync_record_t                               dec_sync;
  logic                                       dec_match;

  assign dec_host    = hdr_i.host;
  assign dec_host_ok = (dec_host < host_t'(NumHosts));

  always_comb begin
    dec_record      = '0;
    dec_entry_valid = 1'b0;
    dec_entry_bcast = 1'b0;
    dec_entry_seq   = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (dec_host == host_t'(h)) begin
        dec_record      = record_q[h];
        dec_entry_valid = queue_q[h].valid;
        dec_entry_bcast = queue_q[h].bcast;
        dec_entry_seq   = queue_q[h].hdr.seq;
      end
    end
  end

  always_comb begin
    dec_sync       = '0;
    dec_sync.valid = 1'b1;
    dec_sync.done  = dec_record.valid && dec_record.done;
    dec_sync.seq   = dec_record.valid ? dec_record.seq : hdr_i.seq;
  end

  // Rule 4 needs the whole request to match, not only its sequence number
  assign dec_match = dec_record.valid && dec_record.done && (dec_record.seq == hdr_i.seq) &&
                     (dec_record.op == hdr_i.op) && (dec_record.addr == hdr_i.addr);

  always_comb begin
    rule_o             = RuleNone;
    status_o           = '0;
    status_o.final_rsp = 1'b1;
    status_o.code      = NodeOk;
    data_o             = '0;

    if (!dec_host_ok) begin
      rule_o        = RuleBadHost;
      status_o.code = NodeBusy;
    end else if ((hdr_i.op == PktSync) && dec_entry_valid) begin
      rule_o             = RuleSyncWait;
      status_o.final_rsp = 1'b0;
    end else if (hdr_i.op == PktSync) begin
      rule_o = RuleSync;
      data_o = DataW'(dec_sync);
    end else if (dec_entry_valid && !dec_entry_bcast && (dec_entry_seq == hdr_i.seq)) begin
      rule_o             = RuleWait;
      status_o.final_rsp = 1'b0;
    end else if (hdr_i.retry && !dec_record.valid) begin
      rule_o        = RuleNoRecord;
      status_o.code = NodeNoRecord;
    end else if (hdr_i.retry && dec_match) begin
      rule_o               = RuleReplay;
      status_o.code        = dec_record.rsp.code;
      status_o.side_effect = dec_record.rsp.side_effect;
      status_o.replay      = 1'b1;
      data_o               = dec_record.rsp.data;
    end else if (hdr_i.addr[RegW-1]) begin
      rule_o = RuleLocal;
      case (hdr_i.op)
        PktRead: begin
          if (local_exists_i) begin
            data_o = local_data_i;
          end else begin
            status_o.code = NodeBadReg;
          end
        end
        PktWrite: begin
          if (!local_writable_i) begin
            status_o.code = NodeBadReg;
          end
        end
        default: begin
          // A compare-and-write is answered PENDING in place, because its
          // outcome depends on word0, which follows the status byte.
          if (local_writable_i) begin
            rule_o             = RuleLocalCas;
            status_o.final_rsp = 1'b0;
          end else begin
            status_o.code = NodeBadReg;
          end
        end
      endcase
    end else if (dec_entry_valid) begin
      rule_o        = RuleBusy;
      status_o.code = NodeBusy;
    end else if (inst_reset_i) begin
      rule_o        = RuleInstReset;
      status_o.code = NodeInstReset;
    end else if (stalled_i) begin
      rule_o        = RuleStalled;
      status_o.code = NodeStalled;
    end else begin
      rule_o             = RuleQueue;
      status_o.final_rsp = 1'b0;
    end
  end

  // ===========================================================================
  // Bridge hand-over
  // ===========================================================================

  logic                        req_valid_q;
  bridge_req_t                 req_q;
  logic                        inflight_q;
  host_t                       serve_host_q;
  logic                        rsp_pend_q;
  bridge_rsp_t                 rsp_hold_q;
  logic                        bridge_busy;
  logic                        commit_any;
  logic                        held;
  logic                        complete;
  logic         [NumHosts-1:0] oldest;
  logic                        issue;
  host_t                       issue_host;
  queue_entry_t                issue_entry;
  logic         [NumHosts-1:0] waiting;
  host_t                       drop_host;
  logic                        drop;
  host_t                       end_host;
  bridge_rsp_t                 end_rsp;

  assign bridge_busy = req_valid_q || inflight_q || rsp_pend_q;
  assign commit_any  = commit_request_i || commit_bcast_i;

  // A completion waits while a commit is made, and while a request of the
  // same host sits between its decision and its commit. The record and queue
  // entry that the decision read then stay as they were until the commit.
  assign held        = hold_valid_i && (hold_host_i == serve_host_q);
  assign complete    = rsp_pend_q && !commit_any && !held;

  always_comb begin
    for (int i = 0; i < NumHosts; i++) begin
      oldest[i] = queue_q[i].valid;
      for (int j = 0; j < NumHosts; j++) begin
        if ((j != i) && queue_q[j].valid && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    issue_host  = '0;
    issue_entry = '0;
    for (int i = 0; i < NumHosts; i++) begin
      if (oldest[i]) begin
        issue_host  = host_t'(i);
        issue_entry = queue_q[i];
      end
    end
  end

  assign issue = !bridge_busy && (oldest != '0);

  // Entries behind the access in the bridge
  always_comb begin
    drop_host = '0;
    for (int i = NumHosts - 1; i >= 0; i--) begin
      waiting[i] = queue_q[i].valid && (serve_host_q != host_t'(i));
      if (waiting[i]) begin
        drop_host = host_t'(i);
      end
    end
  end

  // While the instrument domain is in reset, an entry waiting behind an
  // access that the bridge holds ends at once. The held access may wait for
  // a stopped clock to return, and the entry must not.
  assign drop = inflight_q && inst_reset_i && (waiting != '0) && !commit_any &&
                !(hold_valid_i && (hold_host_i == drop_host));

  // The access in service ends, or else a dropped entry
  localparam bridge_rsp_t InstResetRsp = '{code: NodeInstReset, side_effect: 1'b0, data: '0};

  assign end_host = rsp_pend_q ? serve_host_q : drop_host;
  assign end_rsp  = rsp_pend_q ? rsp_hold_q : InstResetRsp;

  logic unused_fields;
  assign unused_fields = ^{hdr_i.kind, hdr_i.node, hdr_i.tag, issue_entry.valid};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      req_q        <= '0;
      inflight_q   <= 1'b0;
      serve_host_q <= '0;
      rsp_pend_q   <= 1'b0;
      rsp_hold_q   <= '0;
    end else begin
      if (issue && inst_reset_i) begin
        // An entry that finds the instrument domain in reset ends at once
        rsp_pend_q      <= 1'b1;
        rsp_hold_q      <= '0;
        rsp_hold_q.code <= NodeInstReset;
        serve_host_q    <= issue_host;
      end else if (issue) begin
        req_valid_q  <= 1'b1;
        req_q.op     <= issue_entry.bcast ? PktWrite : issue_entry.hdr.op;
        req_q.addr   <= issue_entry.hdr.addr[InstRegW-1:0];
        req_q.word0  <= issue_entry.word0;
        req_q.word1  <= issue_entry.word1;
        serve_host_q <= issue_host;
      end else if (req_valid_q && inst_reset_i) begin
        // An offer not yet taken ends the same way. Waiting for the link
        // would hang the entry while the instrument clock stays stopped.
        req_valid_q     <= 1'b0;
        rsp_pend_q      <= 1'b1;
        rsp_hold_q      <= '0;
        rsp_hold_q.code <= NodeInstReset;
      end else if (req_valid_q && req_ready_i) begin
        req_valid_q <= 1'b0;
      end

      inflight_q <= (inflight_q || (req_valid_q && req_ready_i)) && !rsp_valid_i;

      if (rsp_valid_i) begin
        rsp_pend_q <= 1'b1;
        rsp_hold_q <= rsp_i;
      end else if (complete) begin
        rsp_pend_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o       = req_q;

  // ===========================================================================
  // Commit and completion
  // ===========================================================================

  host_t         commit_host;
  logic          commit_host_ok;
  logic          commit_record_valid;
  bcast_record_t commit_bcast_record;
  logic          commit_entry_valid;
  logic          member;
  logic          serve_bcast;
  hdr_t          serve_hdr;
  logic          serve_bcast_valid;
  seq_t          serve_bcast_seq;
  logic          serve_record_match;
  node_code_e    cas_code;
  insert_slot_t  ack_slot;

  assign commit_host = commit_i.hdr.host;
  assign commit_host_ok = (commit_host < host_t'(NumHosts));
  assign member = !commit_i.hdr.node[NodeW-1] && group_mask_i[commit_i.hdr.node[NumGroupsW-1:0]];

  always_comb begin
    commit_record_valid = 1'b0;
    commit_bcast_record = '0;
    commit_entry_valid  = 1'b0;
    serve_bcast         = 1'b0;
    serve_hdr           = '0;
    serve_bcast_valid   = 1'b0;
    serve_bcast_seq     = '0;
    serve_record_match  = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      if (commit_host == host_t'(h)) begin
        commit_record_valid = record_q[h].valid;
        commit_bcast_record = bcast_q[h];
        commit_entry_valid  = queue_q[h].valid;
      end
      if (end_host == host_t'(h)) begin
        serve_bcast        = queue_q[h].bcast;
        serve_hdr          = queue_q[h].hdr;
        serve_bcast_valid  = bcast_q[h].valid;
        serve_bcast_seq    = bcast_q[h].seq;
        serve_record_match = record_q[h].valid && (record_q[h].seq == queue_q[h].hdr.seq);
      end
    end
  end

  assign cas_code = commit_i.cas_equal ? NodeOk : NodeCasMismatch;

  always_comb begin
    ack_slot                  = '0;
    ack_slot.hdr              = commit_i.hdr;
    ack_slot.hdr.kind         = KindResponse;
    ack_slot.hdr.node         = node_id_i;
    ack_slot.status.final_rsp = 1'b1;
    ack_slot.status.code      = NodeOk;
  end

  always_comb begin
    record_d         = record_q;
    bcast_d          = bcast_q;
    queue_d          = queue_q;
    older_d          = older_q;
    local_wr_valid_o = 1'b0;
    local_wr_addr_o  = commit_i.hdr.addr;
    local_wr_data_o  = commit_i.word0;
    load_valid_o     = 1'b0;
    load_host_o      = commit_host;
    load_slot_o      = ack_slot;
    flush_valid_o    = 1'b0;
    flush_host_o     = commit_host;

    // Record takes the request
    if (commit_request_i && commit_host_ok &&
        (commit_i.rule inside {RuleWait, RuleReplay, RuleLocal, RuleLocalCas, RuleBusy,
                               RuleInstReset, RuleStalled, RuleQueue})) begin
      record_d[commit_host].valid = 1'b1;
      record_d[commit_host].seq   = commit_i.hdr.seq;
      record_d[commit_host].op    = commit_i.hdr.op;
      record_d[commit_host].addr  = commit_i.hdr.addr;
    end

    // Unicast request to this node
    if (commit_request_i && commit_host_ok) begin
      case (commit_i.rule)
        RuleSync: begin
          if (!commit_record_valid) begin
            record_d[commit_host].valid = 1'b1;
            record_d[commit_host].seq   = commit_i.hdr.seq;
            record_d[commit_host].done  = 1'b0;
          end
          bcast_d[commit_host].valid   = 1'b1;
          bcast_d[commit_host].seq     = commit_i.hdr.addr[SeqW-1:0];
          bcast_d[commit_host].applied = 1'b0;
          flush_valid_o                = 1'b1;
        end
        // Final answers in place, refusals included
        RuleReplay, RuleLocal, RuleBusy, RuleInstReset, RuleStalled: begin
          record_d[commit_host].done            = 1'b1;
          record_d[commit_host].rsp.code        = commit_i.status.code;
          record_d[commit_host].rsp.side_effect = commit_i.status.side_effect;
          record_d[commit_host].rsp.data        = commit_i.data;
          if ((commit_i.rule == RuleLocal) && (commit_i.hdr.op == PktWrite) &&
              (commit_i.status.code == NodeOk)) begin
            local_wr_valid_o = 1'b1;
          end
        end
        RuleLocalCas: begin
          record_d[commit_host].done            = 1'b1;
          record_d[commit_host].rsp.code        = cas_code;
          record_d[commit_host].rsp.side_effect = 1'b0;
          record_d[commit_host].rsp.data        = commit_i.local_value;
          local_wr_valid_o                      = commit_i.cas_equal;
          local_wr_data_o                       = commit_i.word1;
          load_valid_o                          = 1'b1;
          load_slot_o.status.code               = cas_code;
          load_slot_o.data                      = commit_i.local_value;
        end
        RuleQueue: begin
          record_d[commit_host].done = 1'b0;
          queue_d[commit_host].valid = 1'b1;
          queue_d[commit_host].bcast = 1'b0;
          queue_d[commit_host].hdr   = commit_i.hdr;
          queue_d[commit_host].word0 = commit_i.word0;
          queue_d[commit_host].word1 = commit_i.word1;
        end
        // A retry of the queued request keeps the done flag. A refused retry
        // leaves the record invalid until a sync op, and a waiting sync op
        // changes nothing.
        default: ;
      endcase
    end

    // Broadcast, recorded by every node
    if (commit_bcast_i && commit_host_ok && (commit_i.hdr.op == PktWrite)) begin
      if (commit_i.hdr.retry && !commit_bcast_record.valid) begin
        load_valid_o            = member;
        load_slot_o.status.code = NodeNoRecord;
      end else if (commit_bcast_record.valid && (commit_bcast_record.seq == commit_i.hdr.seq) &&
                   commit_bcast_record.applied) begin
        load_valid_o = member;
      end else begin
        bcast_d[commit_host].valid   = 1'b1;
        bcast_d[commit_host].seq     = commit_i.hdr.seq;
        bcast_d[commit_host].applied = 1'b0;
        if (member && !commit_entry_valid) begin
          if (commit_i.hdr.addr[RegW-1]) begin
            // Node-local broadcast writes apply at once
            local_wr_valid_o = commit_i.local_writable;
            bcast_d[commit_host].applied = commit_i.local_writable;
            load_valid_o = 1'b1;
            load_slot_o.status.code = commit_i.local_writable ? NodeOk : NodeBadReg;
          end else begin
            queue_d[commit_host].valid = 1'b1;
            queue_d[commit_host].bcast = 1'b1;
            queue_d[commit_host].hdr   = commit_i.hdr;
            queue_d[commit_host].word0 = commit_i.word0;
            queue_d[commit_host].word1 = commit_i.word1;
          end
        end
      end
    end

    // Age order of the queue entries
    for (int i = 0; i < NumHosts; i++) begin
      if (queue_d[i].valid && !queue_q[i].valid) begin
        for (int j = 0; j < NumHosts; j++) begin
          older_d[j][i] = (j != i);
          older_d[i][j] = 1'b0;
        end
      end
    end

    // Completion of the access in service or of a dropped entry
    if (complete || drop) begin
      queue_d[end_host].valid      = 1'b0;
      load_valid_o                 = 1'b1;
      load_host_o                  = end_host;
      load_slot_o                  = '0;
      load_slot_o.hdr              = serve_hdr;
      load_slot_o.hdr.kind         = KindResponse;
      load_slot_o.hdr.node         = node_id_i;
      load_slot_o.status.final_rsp = 1'b1;
      load_slot_o.status.code      = end_rsp.code;
      if (serve_bcast) begin
        if (serve_bcast_valid && (serve_bcast_seq == serve_hdr.seq) &&
            (end_rsp.code == NodeOk)) begin
          bcast_d[end_host].applied = 1'b1;
        end
      end else begin
        load_slot_o.status.side_effect = end_rsp.side_effect;
        load_slot_o.data               = end_rsp.data;

        // A record that has moved on to a later request is left alone
        if (serve_record_match) begin
          record_d[end_host].done            = 1'b1;
          record_d[end_host].rsp.code        = end_rsp.code;
          record_d[end_host].rsp.side_effect = end_rsp.side_effect;
          record_d[end_host].rsp.data        = end_rsp.data;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      bcast_q  <= '0;
      queue_q  <= '0;
      older_q  <= '0;
    end else begin
      record_q <= record_d;
      bcast_q  <= bcast_d;
      queue_q  <= queue_d;
      older_q  <= older_d;
    end
  end

  // ===========================================================================
  // Views
  // ===========================================================================

  assign records_o       = record_q;
  assign bcast_records_o = bcast_q;

  always_comb begin
    for (int i = 0; i < NumHosts; i++) begin
      busy_o[i] = queue_q[i].valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_req_valid_known, req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_rsp_valid_known, rsp_valid_i, clk_i, rst_ni)
`ifndef SYNTHESIS
  logic offer_waits;
  logic offer_ended;

  assign offer_waits = req_valid_o && !req_ready_i && !inst_reset_i;
  assign offer_ended = !req_valid_o && rsp_pend_q && (rsp_hold_q.code == NodeInstReset);
`endif

  `MPSN_ASSERT(a_req_stable, offer_waits |=> req_valid_o && $stable(req_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_req_withdrawn, req_valid_o && inst_reset_i |=> offer_ended, clk_i, rst_ni)
  `MPSN_ASSERT(a_ready_only_with_link, req_ready_i |-> !inst_reset_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_rsp_only_in_flight, rsp_valid_i |-> inflight_q || (req_valid_q && req_ready_i), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_no_rsp_while_pending, rsp_valid_i |-> !rsp_pend_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_served_entry_held,
               (req_valid_q || inflight_q || rsp_pend_q) |-> queue_q[serve_host_q].valid, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_one_oldest, $onehot0(oldest), clk_i, rst_ni)
  `MPSN_ASSERT(a_drop_not_served, drop |-> !complete && (drop_host != serve_host_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_one_commit_kind, !(commit_request_i && commit_bcast_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_no_queue_overwrite,
               commit_request_i && (commit_i.rule == RuleQueue) |-> !queue_q[commit_host].valid,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_load_host_in_range, load_valid_o |-> load_host_o < host_t'(NumHosts), clk_i, rst_ni)
  `MPSN_ASSERT(a_serve_host_in_range, serve_host_q < host_t'(NumHosts), clk_i, rst_ni)

  // Replay and record rules
`ifndef SYNTHESIS
  logic commit_unicast;
  logic replay_commit;
  logic full_match;
  logic wait_commit;
  logic wait_match;
  logic refusal_commit;
  logic refusal_cached;
  logic sync_wait_commit;
  logic state_kept;
  logic foreign_completion;

  assign commit_unicast = commit_request_i && commit_host_ok;
  assign replay_commit = commit_unicast && (commit_i.rule == RuleReplay);
  assign full_match = commit_i.hdr.retry && record_q[commit_host].valid &&
                      record_q[commit_host].done &&
                      (record_q[commit_host].seq == commit_i.hdr.seq) &&
                      (record_q[commit_host].op == commit_i.hdr.op) &&
                      (record_q[commit_host].addr == commit_i.hdr.addr);
  assign wait_commit = commit_unicast && (commit_i.rule == RuleWait);
  assign wait_match = queue_q[commit_host].valid && !queue_q[commit_host].bcast &&
                      (queue_q[commit_host].hdr.seq == commit_i.hdr.seq);
  assign refusal_commit = commit_unicast &&
                          (commit_i.rule inside {RuleBusy, RuleInstReset, RuleStalled});
  assign refusal_cached = commit_i.status.final_rsp && record_d[commit_host].done &&
                          (record_d[commit_host].rsp.code == commit_i.status.code);
  assign sync_wait_commit = commit_unicast && (commit_i.rule == RuleSyncWait);
  assign state_kept = (record_d == record_q) && (queue_d == queue_q) && (bcast_d == bcast_q);
  assign foreign_completion = (complete || drop) && !serve_bcast &&
                              !(record_q[end_host].valid &&
                                (record_q[end_host].seq == serve_hdr.seq));
`endif

  `MPSN_ASSERT(a_replay_on_full_match, replay_commit |-> full_match, clk_i, rst_ni)
  `MPSN_ASSERT(a_wait_still_queued, wait_commit |-> wait_match, clk_i, rst_ni)
  `MPSN_ASSERT(a_refusal_cached, refusal_commit |-> refusal_cached, clk_i, rst_ni)
  `MPSN_ASSERT(a_queued_not_done,
               commit_unicast && (commit_i.rule == RuleQueue) |-> !record_d[commit_host].done,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_no_record_stays_invalid,
               commit_unicast && (commit_i.rule == RuleNoRecord) |-> !record_d[commit_host].valid,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_sync_on_free_entry,
               commit_unicast && (commit_i.rule == RuleSync) |-> !queue_q[commit_host].valid,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_sync_wait_changes_nothing,
               sync_wait_commit |-> state_kept && !load_valid_o && !flush_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_completion_own_record_only, foreign_completion |-> (record_d == record_q), clk_i,
               rst_ni)

endmodule

// =============================================================================
// mpsn_cover_node.sv : Test-plan cover points of the ring node
// =============================================================================

module mpsn_cover_node
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rst_n,
    input logic                         inst_rst_ni,
    // Delineator
    input delin_state_e                 delin_state,
    input logic                         lock_moved,
    input logic                         sync_lost,
    input logic                         false_phase_ready,
    // Records and decision
    input logic                         hold_valid,
    input logic                         commit_request,
    input logic                         commit_bcast,
    input node_commit_t                 commit,
    input host_record_t  [NumHosts-1:0] record,
    input bcast_record_t [NumHosts-1:0] bcast_record,
    input logic                         commit_entry_valid,
    input logic                         member,
    input logic                         complete,
    input logic                         entry_drop,
    input logic                         serve_bcast,
    input logic                         serve_record_match,
    input logic          [NumHosts-1:0] busy,
    input logic                         stalled,
    input logic                         inst_reset,
    // Insertion
    input out_sel_e                     out_sel,
    input logic                         drop,
    input logic          [NumHosts-1:0] slot_valid,
    input logic          [NumHosts-1:0] expire,
    input logic          [NumHosts-1:0] loading,
    // Conversion outcome
    input logic                         mark_bad_hec,
    input logic                         mark_bad_crc,
    input logic                         mark_lock_move
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Decision rules of a verified conversion
  // ===========================================================================

  host_t commit_host;
  logic  commit_ok;
  logic  commit_write;

  assign commit_host  = commit.hdr.host;
  assign commit_ok    = commit_request && (commit_host < host_t'(NumHosts));
  assign commit_write = commit_bcast && (commit_host < host_t'(NumHosts)) &&
                        (commit.hdr.op == PktWrite);

  c_rule1_sync_pending: cover property (commit_ok && commit.rule == RuleSyncWait);
  c_rule1_sync_ok: cover property (commit_ok && commit.rule == RuleSync);
  c_rule2_pending: cover property (commit_ok && commit.rule == RuleWait);
  c_rule3_no_record: cover property (commit_ok && commit.rule == RuleNoRecord);
  c_rule4_replay: cover property (commit_ok && commit.rule == RuleReplay);
  c_rule5_local: cover property (commit_ok && commit.rule inside {RuleLocal, RuleLocalCas});
  c_rule6_busy: cover property (commit_ok && commit.rule == RuleBusy);
  c_rule7_inst_reset: cover property (commit_ok && commit.rule == RuleInstReset);
  c_rule8_stalled: cover property (commit_ok && commit.rule == RuleStalled);
  c_rule9_queue: cover property (commit_ok && commit.rule == RuleQueue);

  // ===========================================================================
  // Broadcast rules
  // ===========================================================================

  bcast_record_t own_bcast;
  logic          bcast_first;
  logic          bcast_again;

  assign own_bcast   = bcast_record[commit_host];
  assign bcast_first = commit.hdr.retry && !own_bcast.valid;
  assign bcast_again = own_bcast.valid && (own_bcast.seq == commit.hdr.seq) && own_bcast.applied;

  c_bcast_rule1_no_record: cover property (commit_write && bcast_first && member);
  c_bcast_rule2_ack_again: cover property (commit_write && !bcast_first && bcast_again && member);
  c_bcast_rule3_apply: cover property (
      commit_write && !bcast_first && !bcast_again && member && !commit_entry_valid);
  c_bcast_rule3_member_busy: cover property (
      commit_write && !bcast_first && !bcast_again && member && commit_entry_valid);
  c_dr15_non_member_record: cover property (
      commit_write && !bcast_first && !bcast_again && !member);

  // ===========================================================================
  // Record findings
  // ===========================================================================

  host_record_t own_record;
  logic         seq_matches;

  assign own_record  = record[commit_host];
  assign seq_matches = own_record.valid && own_record.done && (own_record.seq == commit.hdr.seq);

  c_dr07_sync_finds_record: cover property (commit_ok && commit.rule == RuleSync && own_record.valid);
  c_dr16_stalled_retry_pending: cover property (
      commit_ok && commit.rule == RuleWait && commit.hdr.retry && stalled);
  c_m3_retry_other_request: cover property (
      commit_ok && commit.hdr.retry && seq_matches && commit.rule != RuleReplay &&
      ((own_record.op != commit.hdr.op) || (own_record.addr != commit.hdr.addr)));
  c_m5_completion_after_record_moved: cover property (
      complete && !serve_bcast && !serve_record_match);
  c_m6_refusal_replayed: cover property (
      commit_ok && commit.rule == RuleReplay &&
      commit.status.code inside {NodeBusy, NodeStalled});
  c_m7_sync_drops_waiting: cover property (
      commit_ok && commit.rule == RuleSync && slot_valid[commit_host]);

  // An entry behind an access that the bridge holds ends with the instrument
  // domain in reset
  c_node_drop_behind_held: cover property (entry_drop);

  // DR-18: a ring-side reset cleared a valid record, then a sync op made the
  // record valid again. The flag lives outside the reset on purpose.
  logic any_record;
  logic record_was_valid_q;
  logic record_lost_q;

  always_comb begin
    any_record = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      any_record = any_record || record[h].valid;
    end
  end

  // Flags of this module start cleared, because a random start could
  // otherwise count an event that never took place
  initial begin
    record_was_valid_q = 1'b0;
    record_lost_q      = 1'b0;
  end

  always @(posedge clk_i) begin
    record_was_valid_q <= rst_n && any_record;
    if (!rst_n && record_was_valid_q) begin
      record_lost_q <= 1'b1;
    end else if (rst_n && commit_ok && commit.rule == RuleSync) begin
      record_lost_q <= 1'b0;
    end
  end

  c_dr18_sync_after_node_reset: cover property (
      commit_ok && commit.rule == RuleSync && !own_record.valid && record_lost_q);

  // ===========================================================================
  // Delineation
  // ===========================================================================

  c_node_lock_move: cover property (lock_moved);
  c_node_sync_loss: cover property (sync_lost);

  // DR-19: while the lock sees no bad header, another phase reaches DELTA.
  // A true phase after a slip needs DELTA packets, by which time the old
  // lock has two bad headers and has moved, so this phase is a false one.
  c_dr19_false_phase_ready: cover property (false_phase_ready);

  // ===========================================================================
  // Insertion
  // ===========================================================================

  c_insert_drain: cover property (out_sel == OutBuffer && drop);
  c_insert_limit: cover property ((expire & ~loading) != '0);

  // ===========================================================================
  // Conversion sent with the failure mark
  // ===========================================================================

  c_mark_bad_hec: cover property (mark_bad_hec);
  c_mark_bad_crc: cover property (mark_bad_crc);
  c_mark_lock_move: cover property (mark_lock_move);

  // ===========================================================================
  // Resets
  // ===========================================================================

  // The reset events are sampled with the disable off, because the reset is
  // the event itself. The traffic flags run on the raw clock.
  logic       rst_seen_q;
  logic       node_event_q;
  logic       traffic_q;
  logic [5:0] since_request_q;
  logic       node_reset_q;
  logic       first_sync_q;
  logic [4:0] since_sync_q;

  initial begin
    rst_seen_q      = 1'b0;
    node_event_q    = 1'b0;
    traffic_q       = 1'b0;
    since_request_q = '1;
    node_reset_q    = 1'b0;
    first_sync_q    = 1'b0;
    since_sync_q    = '0;
  end

  always @(posedge clk_i) begin
    rst_seen_q   <= rst_ni;
    node_event_q <= rst_seen_q && !rst_ni && inst_rst_ni && traffic_q;
    if (hold_valid && rst_n) begin
      since_request_q <= '0;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 6'd1;
    end
    traffic_q <= rst_n && ((busy != '0) || (since_request_q != '1));

    // First SYNC after a ring-side reset, and the packets that follow it
    if (!rst_n) begin
      node_reset_q <= 1'b1;
      first_sync_q <= 1'b0;
    end else if (node_reset_q && delin_state == DelinSync) begin
      node_reset_q <= 1'b0;
      first_sync_q <= 1'b1;
      since_sync_q <= '0;
    end else if (first_sync_q) begin
      since_sync_q <= since_sync_q + 5'd1;
      first_sync_q <= since_sync_q != '1;
    end
  end

  // Reset events are registered and covered a cycle later, so the point does
  // not depend on when the simulator samples the flags of this module
  c_reset_node_mid_traffic: cover property (@(posedge clk_i) disable iff (1'b0) node_event_q);
  c_reset_node_first_request: cover property (first_sync_q && hold_valid);

  // Instrument reset while an access is in the bridge, then a request that
  // finds the crossing still down after the release
  logic inst_seen_q;
  logic inst_event_q;
  logic inst_pending_q;
  logic inst_after_q;

  initial begin
    inst_seen_q    = 1'b0;
    inst_event_q   = 1'b0;
    inst_pending_q = 1'b0;
    inst_after_q   = 1'b0;
  end

  always @(posedge clk_i) begin
    inst_seen_q    <= inst_rst_ni;
    inst_event_q   <= inst_seen_q && !inst_rst_ni && rst_ni && inst_pending_q;
    inst_pending_q <= rst_n && (busy != '0);
    if (!inst_rst_ni && rst_n) begin
      inst_after_q <= 1'b1;
    end else if (!inst_reset || !rst_n) begin
      inst_after_q <= 1'b0;
    end
  end

  c_reset_inst_mid_traffic: cover property (@(posedge clk_i) disable iff (1'b0) inst_event_q);
  c_reset_inst_first_request: cover property (
      inst_rst_ni && inst_after_q && commit_ok && commit.rule == RuleInstReset);

endmodule

bind mpsn_node mpsn_cover_node u_cover_node (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .rst_n             (rst_n),
    .inst_rst_ni       (inst_rst_ni),
    .delin_state       (delin_state),
    .lock_moved        (lock_moved),
    .sync_lost         (unused_sync_lost),
    .false_phase_ready (u_delin.sync_q && (u_delin.bad_q == '0) &&
                        ((u_delin.ready & ~(16'b1 << u_delin.lock_q)) != '0)),
    .hold_valid        (u_ring.u_record.hold_valid_i),
    .commit_request    (u_ring.u_record.commit_request_i),
    .commit_bcast      (u_ring.u_record.commit_bcast_i),
    .commit            (u_ring.u_record.commit_i),
    .record            (u_ring.u_record.record_q),
    .bcast_record      (u_ring.u_record.bcast_q),
    .commit_entry_valid(u_ring.u_record.commit_entry_valid),
    .member            (u_ring.u_record.member),
    .complete          (u_ring.u_record.complete),
    .entry_drop        (u_ring.u_record.drop),
    .serve_bcast       (u_ring.u_record.serve_bcast),
    .serve_record_match(u_ring.u_record.serve_record_match),
    .busy              (busy),
    .stalled           (stalled),
    .inst_reset        (inst_reset),
    .out_sel           (u_ring.u_insert.out_sel_q),
    .drop              (u_ring.u_insert.drop_i),
    .slot_valid        (u_ring.u_insert.slot_valid_q),
    .expire            (u_ring.u_insert.expire),
    .loading           (u_ring.u_insert.loading),
    .mark_bad_hec      (u_ring.convert_hec && u_ring.hdr_valid_i && !u_ring.hdr_good_i),
    .mark_bad_crc      (u_ring.crc_error_q),
    .mark_lock_move    (u_ring.convert_crc_high && !u_ring.live)
);

// =============================================================================
// mpsn_node_once_formal.sv : Exactly-once proof harness of the node records
// =============================================================================

module mpsn_node_once_formal
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    // Request packets at their HEC and at their last byte
    input logic             decide_i,
    input logic             decide_host_i,
    input logic             decide_sync_i,
    input logic             retry_i,
    input logic       [1:0] propose_seq_i,
    input logic       [1:0] propose_bseq_i,
    input logic             finish_i,
    input logic             verified_i,
    input logic             heard_i,
    // Broadcast packets
    input logic             bcast_i,
    input logic             bcast_host_i,
    input logic             bcast_retry_i,
    input logic             member_i,
    // Phases of the controller
    input logic             open_i,
    input logic             open_bcast_i,
    input logic             close_i,
    input logic             keep_sync_i,
    input logic             unsync_i,
    input logic             phase_host_i,
    input pkt_op_e          phase_op_i,
    input logic             phase_local_i,
    // Node-local register file
    input logic             local_bit_i,
    input logic             local_exists_i,
    input logic             local_writable_i,
    input logic             cas_equal_i,
    // Bridge response side
    input logic             stalled_i,
    input logic             inst_reset_i,
    input logic             req_ready_i,
    input logic             rsp_valid_i,
    input node_code_e       rsp_code_i,
    input logic             rsp_side_effect_i,
    input logic             rsp_bit_i
);

  localparam int unsigned Hosts = 2;
  localparam int unsigned Seqs = 4;
  localparam reg_addr_t InstAddr = 16'h0001;
  localparam reg_addr_t LocalAddr = 16'h8001;
  localparam node_t NodeId = 6'd9;

  typedef logic [1:0] count_t;
  typedef logic [1:0] small_seq_t;

  // Every request carries its own identity in both data words, so the
  // hand-over to the bridge names the host and number it serves.
  function automatic word_t ident(logic bcast, logic host, small_seq_t seq);
    word_t word;
    word      = '0;
    word[4]   = bcast;
    word[2]   = host;
    word[1:0] = seq;
    return word;
  endfunction

  function automatic logic not_applied(node_code_e code);
    return code inside {NodeBusy, NodeStalled, NodeBridgeTmo, NodeInstReset};
  endfunction

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ===========================================================================
  // Controller state, one phase at a time for each host
  // ===========================================================================

  logic         [Hosts-1:0] open_q = '0;
  logic         [Hosts-1:0] bopen_q = '0;
  logic         [Hosts-1:0] synced_q = '0;
  logic         [Hosts-1:0] bsynced_q = '0;
  logic         [Hosts-1:0] presented_q = '0;
  logic         [Hosts-1:0] bpresented_q = '0;
  small_seq_t   [Hosts-1:0] seq_q = '0;
  small_seq_t   [Hosts-1:0] bseq_q = '0;
  pkt_op_e      [Hosts-1:0] op_q = {Hosts{PktWrite}};
  logic         [Hosts-1:0] local_q = '0;
  logic         [Hosts-1:0] bwrite_q = '0;

  // ===========================================================================
  // Request between its decision and its commit
  // ===========================================================================

  logic                     pend_q = 1'b0;
  hdr_t                     pend_hdr_q = '0;
  node_rule_e               pend_rule_q = RuleNone;
  rsp_status_t              pend_status_q = '0;
  word_t                    pend_data_q = '0;
  logic                     pend_sync_q = 1'b0;
  small_seq_t               pend_bseq_q = '0;

  hdr_t                     decide_hdr;
  hdr_t                     bcast_hdr;
  logic                     decide;
  logic                     finish;
  logic                     commit_request;
  logic                     commit_bcast;
  node_commit_t             commit;
  node_rule_e               rule;
  rsp_status_t              status;
  word_t                    data;
  host_t                    decide_host;
  host_t                    bcast_host;
  host_t                    pend_host;

  assign decide_host = host_t'(decide_host_i);
  assign bcast_host  = host_t'(bcast_host_i);
  assign pend_host   = pend_hdr_q.host;

  always_comb begin
    decide_hdr      = '0;
    decide_hdr.kind = KindRequest;
    decide_hdr.node = NodeId;
    decide_hdr.host = decide_host;
    if (decide_sync_i) begin
      decide_hdr.op    = PktSync;
      decide_hdr.retry = retry_i;
      decide_hdr.seq   = seq_t'(propose_seq_i);
      decide_hdr.addr  = reg_addr_t'(propose_bseq_i);
    end else begin
      decide_hdr.op    = op_q[decide_host_i];
      decide_hdr.retry = presented_q[decide_host_i] || retry_i;
      decide_hdr.seq   = seq_t'(seq_q[decide_host_i]);
      decide_hdr.addr  = local_q[decide_host_i] ? LocalAddr : InstAddr;
    end
  end

  always_comb begin
    bcast_hdr       = '0;
    bcast_hdr.kind  = KindBroadcast;
    bcast_hdr.node  = '0;
    bcast_hdr.host  = bcast_host;
    bcast_hdr.op    = bwrite_q[bcast_host_i] ? PktWrite : PktRead;
    bcast_hdr.retry = bpresented_q[bcast_host_i] || bcast_retry_i;
    bcast_hdr.seq   = seq_t'(bseq_q[bcast_host_i]);
    bcast_hdr.addr  = local_q[bcast_host_i] ? LocalAddr : InstAddr;
  end

  assign decide         = rst_ni && decide_i;
  assign finish         = rst_ni && pend_q && finish_i;
  assign commit_request = finish && verified_i;
  assign commit_bcast   = rst_ni && bcast_i;

  always_comb begin
    commit                = '0;
    commit.local_value    = word_t'(local_bit_i);
    commit.local_writable = local_writable_i;
    commit.cas_equal      = cas_equal_i;
    if (commit_bcast) begin
      commit.hdr   = bcast_hdr;
      commit.word0 = ident(1'b1, bcast_host_i, bseq_q[bcast_host_i]);
      commit.word1 = ident(1'b1, bcast_host_i, bseq_q[bcast_host_i]);
    end else begin
      commit.hdr    = pend_hdr_q;
      commit.word0  = ident(1'b0, pend_host[0], pend_hdr_q.seq[1:0]);
      commit.word1  = ident(1'b0, pend_host[0], pend_hdr_q.seq[1:0]);
      commit.rule   = pend_rule_q;
      commit.status = pend_status_q;
      commit.data   = pend_data_q;
    end
  end

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                          local_wr_valid;
  reg_addr_t                     local_wr_addr;
  word_t                         local_wr_data;
  logic                          req_valid;
  bridge_req_t                   req;
  bridge_rsp_t                   rsp;
  logic                          load_valid;
  host_t                         load_host;
  insert_slot_t                  load_slot;
  logic                          flush_valid;
  host_t                         flush_host;
  host_record_t  [ NumHosts-1:0] records;
  bcast_record_t [ NumHosts-1:0] bcast_records;
  logic          [ NumHosts-1:0] busy;
  logic          [NumGroups-1:0] group_mask;

  assign rsp.code        = rsp_code_i;
  assign rsp.side_effect = rsp_side_effect_i;
  assign rsp.data        = word_t'(rsp_bit_i);
  assign group_mask      = NumGroups'(member_i);

  mpsn_node_record u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .node_id_i       (NodeId),
      .hdr_i           (decide_hdr),
      .local_data_i    (word_t'(local_bit_i)),
      .local_exists_i  (local_exists_i),
      .local_writable_i(local_writable_i),
      .stalled_i       (stalled_i),
      .inst_reset_i    (inst_reset_i),
      .rule_o          (rule),
      .status_o        (status),
      .data_o          (data),
      .hold_valid_i    (decide || (rst_ni && pend_q)),
      .hold_host_i     (decide ? decide_host : pend_host),
      .commit_request_i(commit_request),
      .commit_bcast_i  (commit_bcast),
      .commit_i        (commit),
      .group_mask_i    (group_mask),
      .local_wr_valid_o(local_wr_valid),
      .local_wr_addr_o (local_wr_addr),
      .local_wr_data_o (local_wr_data),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_ready_i     (req_ready_i),
      .rsp_valid_i     (rsp_valid_i),
      .rsp_i           (rsp),
      .load_valid_o    (load_valid),
      .load_host_o     (load_host),
      .load_slot_o     (load_slot),
      .flush_valid_o   (flush_valid),
      .flush_host_o    (flush_host),
      .records_o       (records),
      .bcast_records_o (bcast_records),
      .busy_o          (busy)
  );

  logic unused_outputs;
  assign unused_outputs = ^{local_wr_addr, local_wr_data, flush_valid, flush_host, records,
                            bcast_records, req.addr, req.word1};

  // ===========================================================================
  // Bridge, one access open at a time
  // ===========================================================================

  logic    bridge_open_q = 1'b0;
  word_t   bridge_id_q = '0;
  pkt_op_e bridge_op_q = PktRead;
  logic  accept;

  assign accept = rst_ni && req_valid && req_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      // The held access may still be raised once, but its result is dropped
      bridge_open_q <= 1'b0;
    end else if (accept) begin
      bridge_open_q <= 1'b1;
      bridge_id_q   <= req.word0;
      bridge_op_q   <= req.op;
    end else if (rsp_valid_i) begin
      bridge_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic phase_idle;
  logic decide_pending;

  assign phase_idle     = !open_q[phase_host_i] && !bopen_q[phase_host_i];
  assign decide_pending = pend_q && (pend_host[0] == phase_host_i);

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end

    // Bridge handshake
    assume (!req_ready_i || !inst_reset_i);
    assume (!rsp_valid_i || (rst_ni && bridge_open_q));
    assume (rsp_code_i inside {NodeOk, NodeBridgeTmo, NodeInstReset} ||
            ((rsp_code_i == NodeCasMismatch) && (bridge_op_q == PktCas)));

    // One packet at a time, decided at its HEC and committed after its CRC
    assume (!decide_i || !pend_q);
    assume (!bcast_i || (!pend_q && !decide_i));
    assume (!bcast_i || bopen_q[bcast_host_i]);
    assume (!decide_i || (decide_sync_i ? (!open_q[decide_host_i] && !bopen_q[decide_host_i]) :
                                          open_q[decide_host_i]));
    assume (local_exists_i || !local_writable_i);

    // A phase starts only once the pair is synchronized, and ends with no
    // attempt of it between decision and commit
    assume (!open_i || (phase_idle && synced_q[phase_host_i] && !decide_pending));
    assume (!open_bcast_i || (phase_idle && bsynced_q[phase_host_i] && !decide_pending));
    assume (!close_i || (!phase_idle && !decide_pending));
    assume (!(open_i && open_bcast_i) && !(open_i && close_i) && !(open_bcast_i && close_i));
    assume (!(open_i || open_bcast_i || close_i || unsync_i) || !(decide_i || bcast_i));
    assume (!unsync_i || phase_idle);
    assume (phase_op_i != PktSync);
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  count_t     [Hosts-1:0][Seqs-1:0] count_q = '0;
  count_t     [Hosts-1:0][Seqs-1:0] bcount_q = '0;
  logic       [Hosts-1:0]           outcome_q = '0;
  node_code_e [Hosts-1:0]           outcome_code_q = {Hosts{NodeOk}};
  logic       [Hosts-1:0]           outcome_side_q = '0;
  word_t      [Hosts-1:0]           outcome_data_q = '0;
  logic       [Hosts-1:0]           queued_q = '0;

  count_t     [Hosts-1:0][Seqs-1:0] count_d;
  count_t     [Hosts-1:0][Seqs-1:0] bcount_d;
  logic                             completion;
  logic                             completion_own;
  logic                             in_place_final;
  logic                             replay;
  logic                             attempt_commit;
  logic                             sync_commit;

  assign attempt_commit = commit_request && !pend_sync_q;
  assign sync_commit = commit_request && pend_sync_q && (pend_rule_q == RuleSync);
  assign replay = attempt_commit && (pend_rule_q == RuleReplay);
  assign in_place_final = attempt_commit &&
                          (pend_rule_q inside {RuleLocal, RuleLocalCas, RuleBusy, RuleInstReset,
                                               RuleStalled});
  assign completion = rst_ni && load_valid && !commit_request && !commit_bcast;
  assign completion_own = completion && (load_host[1] == 1'b0) && queued_q[load_host[0]] &&
                          open_q[load_host[0]] && (load_slot.hdr.seq == seq_t'(seq_q[load_host[0]]));

  always_comb begin
    count_d  = count_q;
    bcount_d = bcount_q;

    // A new phase starts its own count
    if (open_i) begin
      count_d[phase_host_i][seq_q[phase_host_i]+2'd1] = '0;
    end
    if (open_bcast_i) begin
      bcount_d[phase_host_i][bseq_q[phase_host_i]+2'd1] = '0;
    end

    // Node-local writes
    if (commit_request && local_wr_valid) begin
      count_d[pend_host[0]][pend_hdr_q.seq[1:0]] += 2'd1;
    end
    if (commit_bcast && local_wr_valid) begin
      bcount_d[bcast_host_i][bseq_q[bcast_host_i]] += 2'd1;
    end

    // Hand-over to the bridge, taken back when the answer says not applied
    if (accept) begin
      if (req.word0[4]) begin
        bcount_d[req.word0[2]][req.word0[1:0]] += 2'd1;
      end else begin
        count_d[req.word0[2]][req.word0[1:0]] += 2'd1;
      end
    end
    if (rsp_valid_i && (rsp_code_i inside {NodeBridgeTmo, NodeInstReset})) begin
      if (bridge_id_q[4]) begin
        bcount_d[bridge_id_q[2]][bridge_id_q[1:0]] -= 2'd1;
      end else begin
        count_d[bridge_id_q[2]][bridge_id_q[1:0]] -= 2'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    count_q  <= count_d;
    bcount_q <= bcount_d;

    // Controller phases
    if (open_i) begin
      open_q[phase_host_i]      <= 1'b1;
      presented_q[phase_host_i] <= 1'b0;
      seq_q[phase_host_i]       <= seq_q[phase_host_i] + 2'd1;
      op_q[phase_host_i]        <= phase_op_i;
      local_q[phase_host_i]     <= phase_local_i;
      outcome_q[phase_host_i]   <= 1'b0;
      queued_q[phase_host_i]    <= 1'b0;
    end
    if (open_bcast_i) begin
      bopen_q[phase_host_i]      <= 1'b1;
      bpresented_q[phase_host_i] <= 1'b0;
      bseq_q[phase_host_i]       <= bseq_q[phase_host_i] + 2'd1;
      bwrite_q[phase_host_i]     <= (phase_op_i == PktWrite);
      local_q[phase_host_i]      <= phase_local_i;
    end

    // A unicast phase stays synchronized only after a final answer other
    // than NO_RECORD. A broadcast phase ends synchronized only once the
    // host's queue entry is free, because an acknowledgement needs the
    // access to end and a broadcast that ends otherwise resynchronizes.
    if (close_i) begin
      open_q[phase_host_i]  <= 1'b0;
      bopen_q[phase_host_i] <= 1'b0;
      if (open_q[phase_host_i]) begin
        synced_q[phase_host_i] <= synced_q[phase_host_i] && keep_sync_i && outcome_q[phase_host_i];
      end else begin
        bsynced_q[phase_host_i] <= bsynced_q[phase_host_i] && keep_sync_i && !busy[phase_host_i];
      end
    end
    if (unsync_i) begin
      synced_q[phase_host_i]  <= 1'b0;
      bsynced_q[phase_host_i] <= 1'b0;
    end

    // Decision and commit
    if (decide) begin
      pend_q        <= 1'b1;
      pend_hdr_q    <= decide_hdr;
      pend_rule_q   <= rule;
      pend_status_q <= status;
      pend_data_q   <= data;
      pend_sync_q   <= decide_sync_i;
      pend_bseq_q   <= propose_bseq_i;
      if (!decide_sync_i) begin
        presented_q[decide_host_i] <= 1'b1;
      end
    end else if (finish || !rst_ni) begin
      pend_q <= 1'b0;
    end
    if (commit_bcast) begin
      bpresented_q[bcast_host_i] <= 1'b1;
    end

    // The controller learns the record from a sync op answer it receives
    if (sync_commit && heard_i) begin
      synced_q[pend_host[0]]  <= 1'b1;
      bsynced_q[pend_host[0]] <= 1'b1;
      seq_q[pend_host[0]]     <= pend_data_q[1:0];
      bseq_q[pend_host[0]]    <= pend_bseq_q;
    end

    // Outcome of the open phase, first final answer only
    if (attempt_commit && (pend_rule_q == RuleQueue)) begin
      queued_q[pend_host[0]] <= 1'b1;
    end
    if (in_place_final && !outcome_q[pend_host[0]]) begin
      outcome_q[pend_host[0]] <= 1'b1;
      if (pend_rule_q == RuleLocalCas) begin
        outcome_code_q[pend_host[0]] <= load_slot.status.code;
        outcome_side_q[pend_host[0]] <= load_slot.status.side_effect;
        outcome_data_q[pend_host[0]] <= load_slot.data;
      end else begin
        outcome_code_q[pend_host[0]] <= pend_status_q.code;
        outcome_side_q[pend_host[0]] <= pend_status_q.side_effect;
        outcome_data_q[pend_host[0]] <= pend_data_q;
      end
    end
    if (completion_own && !outcome_q[load_host[0]]) begin
      outcome_q[load_host[0]]      <= 1'b1;
      outcome_code_q[load_host[0]] <= load_slot.status.code;
      outcome_side_q[load_host[0]] <= load_slot.status.side_effect;
      outcome_data_q[load_host[0]] <= load_slot.data;
    end
    if (completion && (load_host[1] == 1'b0)) begin
      queued_q[load_host[0]] <= 1'b0;
    end
    if (!rst_ni) begin
      queued_q <= '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic once_ok;
  logic bcast_once_ok;
  logic refusal_ok;
  logic done_ok;
  logic outcome_here;

  always_comb begin
    once_ok       = 1'b1;
    bcast_once_ok = 1'b1;
    refusal_ok    = 1'b1;
    done_ok       = 1'b1;
    for (int h = 0; h < Hosts; h++) begin
      for (int s = 0; s < Seqs; s++) begin
        once_ok &= (count_q[h][s] <= 2'd1);
        bcast_once_ok &= (bcount_q[h][s] <= 2'd1);
      end
      if (open_q[h] && outcome_q[h] && not_applied(outcome_code_q[h])) begin
        refusal_ok &= (count_q[h][seq_q[h]] == 2'd0);
      end
      if (open_q[h] && outcome_q[h] && (outcome_code_q[h] == NodeOk) && !local_q[h] &&
          (op_q[h] != PktRead)) begin
        done_ok &= (count_q[h][seq_q[h]] == 2'd1);
      end
    end
  end

  assign outcome_here = (in_place_final && outcome_q[pend_host[0]]) ||
                        (completion_own && outcome_q[load_host[0]]);

  always_comb begin
    if (started_q) begin
      // Each access of a host and number is applied at most once
      p_once : assert (once_ok);
      p_bcast_once : assert (bcast_once_ok);
      // A retry is answered only with the outcome its phase already had
      p_replay_outcome :
      assert (!replay || (outcome_q[pend_host[0]] &&
                                 pend_status_q.code == outcome_code_q[pend_host[0]] &&
                                 pend_status_q.side_effect == outcome_side_q[pend_host[0]] &&
                                 pend_data_q == outcome_data_q[pend_host[0]]));
      // A phase gets one outcome, never a second one
      p_one_outcome : assert (!outcome_here);
      // A refusal or abort is never followed by the access taking effect
      p_refusal_not_applied : assert (refusal_ok);
      // An instrument write answered OK was handed over and not taken back
      p_done_applied : assert (done_ok);
      // Sync op answers stay within the numbers in use
      p_sync_seq : assert (!sync_commit || (pend_data_q[SeqW-1:2] == '0));
    end
  end

  // A retry answered from the cache after its access completed, a refused
  // retry, a broadcast retry after the write was applied, and a retry after
  // a ring-side reset of an access already handed over
  always_comb begin
    if (started_q && rst_ni) begin
      v_replay_after_access :
      cover (replay && queued_q == '0 && count_q[pend_host[0]][pend_hdr_q.seq[1:0]] == 2'd1 &&
                                     !local_q[pend_host[0]] && outcome_code_q[pend_host[0]] == NodeOk);
      v_replay_refusal : cover (replay && outcome_code_q[pend_host[0]] == NodeStalled);
      v_bcast_repeat :
      cover (commit_bcast && bcast_hdr.retry &&
                              bcount_q[bcast_host_i][bseq_q[bcast_host_i]] == 2'd1 && load_valid);
      v_refused_after_reset :
      cover (attempt_commit && (pend_rule_q == RuleNoRecord) &&
                                     count_q[pend_host[0]][pend_hdr_q.seq[1:0]] == 2'd1);
    end
  end

endmodule

// =============================================================================
// mpsn_node_once_sva.sv : Exactly-once checks of the node records, bound in
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_once_sva
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         commit_request_i,
    input logic                         commit_bcast_i,
    input node_commit_t                 commit_i,
    input logic                         local_wr_valid_o,
    input logic                         req_valid_o,
    input logic                         req_ready_i,
    input host_t                        serve_host_q,
    input logic                         entry_end,
    input host_t                        end_host,
    input logic                         serve_bcast,
    input hdr_t                         serve_hdr,
    input bridge_rsp_t                  end_rsp,
    input logic                         load_valid_o,
    input insert_slot_t                 load_slot_o,
    input host_record_t  [NumHosts-1:0] record_q,
    input bcast_record_t [NumHosts-1:0] bcast_q,
    input queue_entry_t  [NumHosts-1:0] queue_q,
    input queue_entry_t  [NumHosts-1:0] queue_d
);

  localparam int unsigned Seqs = 2 ** SeqW;

  host_t        host;
  host_record_t record;
  logic         host_ok;
  logic         accept;
  logic         queued_now;
  logic         in_place_final;
  logic         replay;

  assign host = commit_i.hdr.host;
  assign host_ok = host < host_t'(NumHosts);
  assign record = host_ok ? record_q[host] : '0;
  assign accept = req_valid_o && req_ready_i;
  assign queued_now = host_ok && queue_d[host].valid && !queue_q[host].valid;
  assign replay = commit_request_i && (commit_i.rule == RuleReplay);
  assign in_place_final = commit_request_i && host_ok &&
                          (commit_i.rule inside {RuleLocal, RuleLocalCas, RuleBusy, RuleInstReset,
                                                 RuleStalled});

  // ===========================================================================
  // Ghost state
  // ===========================================================================

  // Final answers given for each host and number, whichever path gave them
  typedef struct packed {
    logic       valid;
    node_code_e code;
    logic       side_effect;
    word_t      data;
  } answer_t;

  logic    [NumHosts-1:0]           handed_q;
  answer_t [NumHosts-1:0][Seqs-1:0] answer_q;
  logic    [NumHosts-1:0]           bcast_done_q;
  seq_t    [NumHosts-1:0]           bcast_done_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q         <= '0;
      answer_q         <= '0;
      bcast_done_q     <= '0;
      bcast_done_seq_q <= '0;
    end else begin
      // Hand-overs of each queue entry
      for (int h = 0; h < NumHosts; h++) begin
        if (!queue_q[h].valid) begin
          handed_q[h] <= 1'b0;
        end
      end
      if (accept) begin
        handed_q[serve_host_q] <= 1'b1;
      end

      // Answers given in place and inserted after an access
      if (in_place_final) begin
        answer_q[host][commit_i.hdr.seq].valid <= 1'b1;
        if (commit_i.rule == RuleLocalCas) begin
          answer_q[host][commit_i.hdr.seq].code        <= load_slot_o.status.code;
          answer_q[host][commit_i.hdr.seq].side_effect <= 1'b0;
          answer_q[host][commit_i.hdr.seq].data        <= load_slot_o.data;
        end else begin
          answer_q[host][commit_i.hdr.seq].code        <= commit_i.status.code;
          answer_q[host][commit_i.hdr.seq].side_effect <= commit_i.status.side_effect;
          answer_q[host][commit_i.hdr.seq].data        <= commit_i.data;
        end
      end
      if (entry_end && !serve_bcast) begin
        answer_q[end_host][serve_hdr.seq] <= '{
            valid: 1'b1,
            code: end_rsp.code,
            side_effect: end_rsp.side_effect,
            data: end_rsp.data
        };
      end

      // Broadcast numbers acknowledged after their write
      if (commit_request_i && host_ok && (commit_i.rule == RuleSync)) begin
        bcast_done_q[host] <= 1'b0;
      end
      if (commit_bcast_i && host_ok && (commit_i.hdr.op == PktWrite)) begin
        if (local_wr_valid_o) begin
          bcast_done_q[host]     <= 1'b1;
          bcast_done_seq_q[host] <= commit_i.hdr.seq;
        end else if (commit_i.hdr.seq != bcast_done_seq_q[host]) begin
          bcast_done_q[host] <= 1'b0;
        end
      end
      if (entry_end && serve_bcast && (end_rsp.code == NodeOk) &&
          bcast_q[end_host].valid && (bcast_q[end_host].seq == serve_hdr.seq)) begin
        bcast_done_q[end_host]     <= 1'b1;
        bcast_done_seq_q[end_host] <= serve_hdr.seq;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic    retry_done;
  logic    applies;
  answer_t given;
  logic    bcast_repeat;

  assign retry_done   = commit_request_i && commit_i.hdr.retry && record.valid && record.done &&
                        (record.seq == commit_i.hdr.seq) && (record.op == commit_i.hdr.op) &&
                        (record.addr == commit_i.hdr.addr);
  assign applies = queued_now || local_wr_valid_o;
  assign given = host_ok ? answer_q[host][commit_i.hdr.seq] : '0;
  assign bcast_repeat = commit_bcast_i && host_ok && (commit_i.hdr.op == PktWrite) &&
                        bcast_done_q[host] && (bcast_done_seq_q[host] == commit_i.hdr.seq);

  // A queue entry reaches the bridge once
  `MPSN_ASSERT(p_handover_once, accept |-> !handed_q[serve_host_q], clk_i, rst_ni)

  // A retry of a request done before is never queued or written again
  `MPSN_ASSERT(p_retry_done_not_applied, retry_done |-> !applies, clk_i, rst_ni)

  // A retry without a record is refused and changes nothing
  `MPSN_ASSERT(
      p_retry_no_record,
      commit_request_i && host_ok && commit_i.hdr.retry && (commit_i.hdr.op != PktSync) && !record.valid |-> !applies,
      clk_i, rst_ni)

  // A replay repeats the final answer given for that host and number
  `MPSN_ASSERT(
      p_replay_outcome,
      replay |-> given.valid && (commit_i.status.code == given.code) && (commit_i.status.side_effect == given.side_effect) && (commit_i.data == given.data),
      clk_i, rst_ni)

  // A broadcast number applied and acknowledged is not applied again
  `MPSN_ASSERT(p_bcast_once, bcast_repeat |-> !applies, clk_i, rst_ni)

  // ===========================================================================
  // Exercise counts
  // ===========================================================================

  int replays = 0;
  int retries_refused = 0;
  int bcast_repeats = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      replays         <= replays + int'(replay);
      retries_refused <= retries_refused + int'(retry_done && !replay);
      bcast_repeats   <= bcast_repeats + int'(bcast_repeat);
    end
  end

  final begin
    $display(
        "mpsn_node_once_sva: %0d replays, %0d other answers to done retries, %0d repeated broadcasts",
        replays, retries_refused, bcast_repeats);
  end

endmodule

bind mpsn_node_record mpsn_node_once_sva u_once_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .commit_request_i(commit_request_i),
    .commit_bcast_i  (commit_bcast_i),
    .commit_i        (commit_i),
    .local_wr_valid_o(local_wr_valid_o),
    .req_valid_o     (req_valid_o),
    .req_ready_i     (req_ready_i),
    .serve_host_q    (serve_host_q),
    .entry_end       (complete || drop),
    .end_host        (end_host),
    .serve_bcast     (serve_bcast),
    .serve_hdr       (serve_hdr),
    .end_rsp         (end_rsp),
    .load_valid_o    (load_valid_o),
    .load_slot_o     (load_slot_o),
    .record_q        (record_q),
    .bcast_q         (bcast_q),
    .queue_q         (queue_q),
    .queue_d         (queue_d)
);

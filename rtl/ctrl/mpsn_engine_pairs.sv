// =============================================================================
// mpsn_engine_pairs.sv : sequence numbers and busy state of host-node pairs
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_pairs
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [  CountW-1:0] node_count_i,
    input logic [NumNodes-1:0] failed_i,
    input logic [NumNodes-1:0] failed_clear_i,
    input logic                result_wait_i,

    // Sync stage of the broadcast in flight
    input  logic             bcast_admit_i,
    input  logic             start_bcast_i,
    input  logic             answer_bcast_i,
    input  logic             again_valid_i,
    output logic [MissW-1:0] misses_o,

    // Lookup for the next phase start
    input  host_t lookup_host_i,
    input  node_t lookup_node_i,
    output seq_t  lookup_seq_o,
    output seq_t  lookup_bseq_o,

    // Phase start, with the numbers looked up a cycle before
    input logic  start_valid_i,
    input host_t start_host_i,
    input node_t start_node_i,
    input step_e start_step_i,
    input seq_t  start_seq_i,
    input seq_t  start_bseq_i,

    // Final answers and phase ends
    input logic  sync_valid_i,
    input logic  unsync_valid_i,
    input host_t answer_host_i,
    input node_t answer_node_i,
    input seq_t  answer_seq_i,
    input logic  lapse_valid_i,
    input host_t lapse_host_i,
    input node_t lapse_node_i,
    input logic  bcast_end_valid_i,
    input host_t bcast_end_host_i,
    input logic  bcast_end_fail_i,
    input logic  ack_valid_i,
    input node_t ack_node_i,

    // Admission and completion
    input  host_t admit_host_i,
    input  node_t admit_node_i,
    input  logic  admit_hold_i,
    output logic  admit_synced_o,
    input  logic  release_a_valid_i,
    input  host_t release_a_host_i,
    input  node_t release_a_node_i,
    input  logic  release_b_valid_i,
    input  host_t release_b_host_i,
    input  node_t release_b_node_i,

    // Views
    output logic  [NumHosts-1:0][NumNodes-1:0] busy_o,
    output logic  [NumNodes-1:0]               map_o,
    output logic  [NumHosts-1:0]               sync_any_o,
    output node_t [NumHosts-1:0]               sync_node_o,
    output logic                               sync_stale_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  seq_t [NumHosts-1:0][NumNodes-1:0] seq_q, seq_d;
  logic [NumHosts-1:0][NumNodes-1:0] synced_q, synced_d;
  logic [NumHosts-1:0][NumNodes-1:0] busy_q, busy_d;
  seq_t [NumHosts-1:0] bseq_q, bseq_d;
  logic [NumHosts-1:0][BcastCountW-1:0] bcount_q, bcount_d;
  logic [NumNodes-1:0] map_q, map_d;

  // Padded views for reads with a host field
  seq_t [HostSlots-1:0][NumNodes-1:0] seq_view;
  logic [HostSlots-1:0][NumNodes-1:0] synced_view;
  seq_t [HostSlots-1:0] bseq_view;
  logic [HostSlots-1:0][BcastCountW-1:0] bcount_view;

  always_comb begin
    seq_view = '0;
    synced_view = '0;
    bseq_view = '0;
    bcount_view = '0;
    for (int h = 0; h < NumHosts; h++) begin
      seq_view[h] = seq_q[h];
      synced_view[h] = synced_q[h];
      bseq_view[h] = bseq_q[h];
      bcount_view[h] = bcount_q[h];
    end
  end

  assign lookup_seq_o   = seq_view[lookup_host_i][lookup_node_i];
  assign lookup_bseq_o  = bseq_view[lookup_host_i];
  assign admit_synced_o = synced_view[admit_host_i][admit_node_i];
  assign busy_o         = busy_q;
  assign map_o          = map_q;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  // Losses of sync, broadcast ends and acknowledgements take effect a cycle
  // late. The pair they name cannot be admitted or started before
  // that, because its completion or its end notice is taken first.
  logic  unsync_q;
  host_t unsync_host_q;
  node_t unsync_node_q;
  logic  lapse_q;
  host_t lapse_host_q;
  node_t lapse_node_q;
  logic  bend_valid_q;
  host_t bend_host_q;
  logic  bend_fail_q;
  logic  ack_new_q;
  node_t ack_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsync_q <= 1'b0;
      unsync_host_q <= '0;
      unsync_node_q <= '0;
      lapse_q <= 1'b0;
      lapse_host_q <= '0;
      lapse_node_q <= '0;
      bend_valid_q <= 1'b0;
      bend_host_q <= '0;
      bend_fail_q <= 1'b0;
      ack_new_q <= 1'b0;
      ack_node_q <= '0;
    end else begin
      unsync_q <= unsync_valid_i;
      unsync_host_q <= answer_host_i;
      unsync_node_q <= answer_node_i;
      lapse_q <= lapse_valid_i;
      lapse_host_q <= lapse_host_i;
      lapse_node_q <= lapse_node_i;
      bend_valid_q <= bcast_end_valid_i;
      bend_host_q <= bcast_end_host_i;
      bend_fail_q <= bcast_end_fail_i;
      ack_new_q <= ack_valid_i;
      ack_node_q <= ack_node_i;
    end
  end

  // A broadcast is ordered by its fence, not by the pair state. A poll holds
  // its pair from acceptance to completion, so its host's later requests to
  // the node complete after it, and no tag is held between its reads.
  // ===========================================================================
  // Update
  // ===========================================================================

  always_comb begin
    seq_d = seq_q;
    synced_d = synced_q;
    busy_d = busy_q;
    bseq_d = bseq_q;
    bcount_d = bcount_q;
    map_d = map_q;

    if (start_valid_i && start_step_i inside {StepMain, StepCas}) begin
      seq_d[start_host_i][start_node_i] = start_seq_i + 1'b1;
    end
    if (start_valid_i && start_step_i == StepBcast) begin
      bseq_d[start_host_i] = start_bseq_i + 1'b1;
      if (bcount_view[start_host_i] != BcastLimit) begin
        bcount_d[start_host_i] = bcount_view[start_host_i] + 1'b1;
      end
      map_d = '0;
    end
    if (ack_new_q) begin
      map_d[ack_node_q] = 1'b1;
    end

    // a sync answer continues the pair from the record, NO_RECORD drops it
    if (sync_valid_i) begin
      seq_d[answer_host_i][answer_node_i] = answer_seq_i;
      synced_d[answer_host_i][answer_node_i] = 1'b1;
    end
    if (unsync_q) begin
      synced_d[unsync_host_q][unsync_node_q] = 1'b0;
    end

    // A phase that ended TIMEOUT or NOT_SENT may leave a record with a
    // number that would be reused
    if (lapse_q) begin
      synced_d[lapse_host_q][lapse_node_q] = 1'b0;
    end

    // Every node is synced again before the broadcast number can wrap onto
    // a stale record
    if (bend_valid_q && (bend_fail_q || bcount_view[bend_host_q] == BcastLimit)) begin
      synced_d[bend_host_q] = '0;
      bcount_d[bend_host_q] = '0;
    end
    for (int n = 0; n < NumNodes; n++) begin
      if (failed_clear_i[n]) begin
        for (int h = 0; h < NumHosts; h++) begin
          synced_d[h][n] = 1'b0;
        end
      end
    end

    if (release_a_valid_i) begin
      busy_d[release_a_host_i][release_a_node_i] = 1'b0;
    end
    if (release_b_valid_i) begin
      busy_d[release_b_host_i][release_b_node_i] = 1'b0;
    end
    if (admit_hold_i) begin
      busy_d[admit_host_i][admit_node_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      synced_q <= '0;
      busy_q <= '0;
      bseq_q <= '0;
      bcount_q <= '0;
      map_q <= '0;
    end else begin
      seq_q <= seq_d;
      synced_q <= synced_d;
      busy_q <= busy_d;
      bseq_q <= bseq_d;
      bcount_q <= bcount_d;
      map_q <= map_d;
    end
  end

  // ===========================================================================
  // Sync stage of the broadcast in flight
  // ===========================================================================

  // A ring has one broadcast in flight at a time. Its sync stage goes up from
  // node 0 and passes the node it waits on once the node answers or is seen
  // failed. It never goes back below that node, so a failed mark cleared
  // behind it counts from the host's next broadcast and no node is synced
  // twice. The misses count unanswered sync phases in a row to one node.
  logic  [CountW-1:0] from_q;
  logic  [CountW-1:0] from_d;
  logic               from_passed;
  logic               sync_start;
  logic  [ MissW-1:0] misses_q;
  logic  [ MissW-1:0] misses_d;
  node_t              miss_node_q;

  assign sync_start = start_valid_i && start_bcast_i && start_step_i == StepSync;
  assign from_passed = !from_q[CountW-1] &&
      ((sync_valid_i && answer_bcast_i && answer_node_i == node_t'(from_q)) ||
       failed_i[node_t'(from_q)]);

  always_comb begin
    from_d   = from_q;
    misses_d = misses_q;
    if (sync_start) begin
      from_d = CountW'(start_node_i);
    end
    if (from_passed && from_d == from_q) begin
      from_d = from_q + 1'b1;
    end
    if (again_valid_i) begin
      misses_d = misses_q + 1'b1;
    end
    if (sync_start && start_node_i != miss_node_q) begin
      misses_d = '0;
    end
    if (bcast_admit_i) begin
      from_d   = '0;
      misses_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_q      <= '0;
      misses_q    <= '0;
      miss_node_q <= '0;
    end else begin
      from_q   <= from_d;
      misses_q <= misses_d;
      if (sync_start) begin
        miss_node_q <= start_node_i;
      end
    end
  end

  assign misses_o = misses_q;

  // ===========================================================================
  // Next node to sync before a broadcast
  // ===========================================================================

  // The next node to sync is kept per host in registers. They are stale in the
  // cycle after the pair state or the failed map changed, and a broadcast does
  // not start then. A timeout result still to be applied to the failed map
  // holds them stale as well, from the deadline to the mark.
  logic  [NumHosts-1:0] sync_any;
  node_t [NumHosts-1:0] sync_node;
  logic  [NumNodes-1:0] failed_q;
  logic                 sync_stale_q;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      sync_any[h]  = 1'b0;
      sync_node[h] = '0;
      for (int n = NumNodes - 1; n >= 0; n--) begin
        if (!synced_q[h][n] && !failed_i[n] && n < int'(node_count_i) && n >= int'(from_q)) begin
          sync_any[h]  = 1'b1;
          sync_node[h] = node_t'(n);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_any_o   <= '0;
      sync_node_o  <= '0;
      sync_stale_q <= 1'b1;
      failed_q     <= '0;
    end else begin
      sync_any_o <= sync_any;
      sync_node_o <= sync_node;
      sync_stale_q <= sync_valid_i || unsync_q || lapse_q || bend_valid_q ||
          (|failed_clear_i) || (failed_i != failed_q) || result_wait_i;
      failed_q <= failed_i;
    end
  end

  assign sync_stale_o = sync_stale_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_hold_on_free_pair, admit_hold_i |-> !busy_q[admit_host_i][admit_node_i], clk_i, rst_ni)
  `MPSN_ASSERT(a_release_held_pair, release_a_valid_i |-> busy_q[release_a_host_i][release_a_node_i],
               clk_i, rst_ni)
  `MPSN_ASSERT(
      a_lapse_not_with_sync,
      lapse_q && sync_valid_i |-> lapse_host_q != answer_host_i || lapse_node_q != answer_node_i,
      clk_i, rst_ni)
  `MPSN_ASSERT(
      a_sync_not_with_start,
      sync_valid_i && start_valid_i && start_step_i != StepBcast |-> answer_host_i != start_host_i || answer_node_i != start_node_i,
      clk_i, rst_ni)
  `MPSN_ASSERT(a_sync_start_ahead, sync_start |-> CountW'(start_node_i) >= from_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_misses_no_wrap, again_valid_i |-> misses_q != '1, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_busy_known, busy_q, clk_i, rst_ni)

endmodule

// =============================================================================
// mpsn_engine.sv : ring transaction engine
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
#(
    parameter bit BcastEnable = 1'b1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input ring_cfg_t                cfg_i,
    input logic                     tick_i,
    input logic      [NumNodes-1:0] failed_clear_i,
    input logic      [NumHosts-1:0] host_reset_i,

    // Host ring queues
    input  logic      [NumHosts-1:0] req_valid_i,
    input  host_req_t [NumHosts-1:0] req_i,
    output logic      [NumHosts-1:0] req_ready_o,
    output logic                     cpl_valid_o,
    output host_cpl_t                cpl_o,
    input  logic                     cpl_ready_i,

    // Transmitter
    output logic pkt_valid_o,
    output pkt_t pkt_o,
    input  logic pkt_ready_i,

    // Receiver
    output tag_view_t [NumTags-1:0] tag_view_o,
    input  logic                    evt_valid_i,
    input  rx_evt_t                 evt_i,

    // Recovery manager
    output logic                 alloc_valid_o,
    output tag_t                 alloc_tag_o,
    output logic                 end_valid_o,
    output tag_t                 end_tag_o,
    output logic                 end_quarantine_o,
    input  logic                 deadline_valid_i,
    input  tag_t                 deadline_tag_i,
    input  logic                 deadline_last_i,
    input  logic                 release_valid_i,
    input  tag_t                 release_tag_i,
    output logic                 result_valid_o,
    output node_t                result_node_o,
    output logic                 result_timeout_o,
    input  logic  [NumNodes-1:0] failed_i,
    input  logic                 ring_up_i,
    input  logic                 ring_down_i,

    // Status and counter events
    output logic [         4:0] tags_in_use_o,
    output logic [NumNodes-1:0] reserved_o,
    output logic [NumNodes-1:0] bcast_map_o,
    output logic                stale_o,
    output logic                duplicate_o,
    output logic                retransmit_o,
    output logic                phase_timeout_o,

    // Fault records
    output mpsn_fault_pkg::engine_fault_t fault_o
);

  // ===========================================================================
  // Host ring queues
  // ===========================================================================

  logic      [NumHosts-1:0][WindowSize-1:0] win_valid;
  host_req_t [NumHosts-1:0][WindowSize-1:0] win;
  logic      [NumHosts-1:0]                 pop;
  pos_t                                     pop_pos;

  // The queue index names the host, whatever the request field holds
  host_req_t [NumHosts-1:0]                 req_host;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      req_host[h] = req_i[h];
      req_host[h].host = host_t'(h);
    end
  end

  for (genvar h = 0; h < NumHosts; h++) begin : g_queue
    mpsn_engine_queue u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(req_valid_i[h]),
        .push_i      (req_host[h]),
        .push_ready_o(req_ready_o[h]),
        .win_valid_o (win_valid[h]),
        .win_o       (win[h]),
        .pop_i       (pop[h]),
        .pop_pos_i   (pop_pos)
    );
  end

  // ===========================================================================
  // Reservation state
  // ===========================================================================

  logic      [NumNodes-1:0]                 reserved_q;
  host_t     [NumNodes-1:0]                 owner_q;
  logic                                     res_pend_q;
  tag_t                                     res_tag_q;
  host_t                                    res_host_q;
  node_t                                    res_node_q;

  // ===========================================================================
  // Window pick
  // ===========================================================================

  logic      [NumHosts-1:0][  NumNodes-1:0] busy;
  logic      [NumPolls-1:0]                 poll_due;
  host_req_t [NumPolls-1:0]                 poll_ctx;
  logic                                     poll_free;
  logic      [NumHosts-1:0][WindowSize-1:0] eligible;
  logic      [NumHosts-1:0]                 host_active;
  logic      [NumHosts-1:0]                 poll_active;
  logic      [NumHosts-1:0]                 bcast_fence;
  logic                                     bcast_busy;
  logic      [NumHosts-1:0]                 host_ready;
  pos_t      [NumHosts-1:0]                 host_pos;
  logic                                     pick_valid_q;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int p = 0; p < WindowSize; p++) begin
        logic named_older;
        logic held;
        logic bcast;
        bcast = win[h][p].op == OpBroadcast;
        named_older = 1'b0;
        for (int q = 0; q < p; q++) begin
          if (win_valid[h][q] && (win[h][q].node == win[h][p].node ||
                                  win[h][q].op == OpBroadcast || bcast)) begin
            named_older = 1'b1;
          end
        end
        held = res_pend_q && (win[h][p].op == OpReserve ||
                              (res_host_q != host_t'(h) && (win[h][p].node == res_node_q ||
                                                            bcast)));
        eligible[h][p] = win_valid[h][p] && !named_older && !held && !bcast_fence[h] &&
            !(win[h][p].op == OpPoll && !poll_free);
        if (bcast) begin
          eligible[h][p] = eligible[h][p] && !host_active[h] && !poll_active[h] && !bcast_busy;
        end else begin
          eligible[h][p] = eligible[h][p] && !busy[h][win[h][p].node];
        end
      end
    end
  end

  // The eligibility is registered and the pick is made from it a cycle later.
  // Only an admission makes an entry ineligible, and none takes place while
  // no pick is held, so a register loaded in such a cycle is still exact.
  logic [NumHosts-1:0][WindowSize-1:0] eligible_q;
  logic                                eligible_fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q       <= '0;
      eligible_fresh_q <= 1'b0;
    end else begin
      eligible_q       <= eligible;
      eligible_fresh_q <= !pick_valid_q;
    end
  end

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      host_ready[h] = eligible_fresh_q && (|eligible_q[h]);
      host_pos[h]   = '0;
      for (int p = WindowSize - 1; p >= 0; p--) begin
        if (eligible_q[h][p]) begin
          host_pos[h] = pos_t'(p);
        end
      end
    end
  end

  // Due poll reads come first, then the hosts in round robin from the host
  // after the last admitted one
  logic  [NumPolls-1:0] poll_ready;
  logic                 poll_found;
  poll_t                poll_pick;

  always_comb begin
    poll_found = 1'b0;
    poll_pick  = '0;
    for (int c = NumPolls - 1; c >= 0; c--) begin
      poll_ready[c] = poll_due[c] &&
          !(res_pend_q && poll_ctx[c].node == res_node_q && poll_ctx[c].host != res_host_q);
      if (poll_ready[c]) begin
        poll_found = 1'b1;
        poll_pick  = poll_t'(c);
      end
    end
  end

  host_t rr_q;
  logic pick_poll_q;
  host_t pick_host_q;
  pos_t pick_pos_q;
  poll_t pick_ctx_q;
  host_req_t pick_req_q;
  logic pick_found;
  host_t pick_host;

  // Round robin in two passes, the hosts from rr_q up first
  always_comb begin
    pick_found = 1'b0;
    pick_host  = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (!pick_found && host_ready[h] && host_t'(h) >= rr_q) begin
        pick_found = 1'b1;
        pick_host  = host_t'(h);
      end
    end
    for (int h = 0; h < NumHosts; h++) begin
      if (!pick_found && host_ready[h]) begin
        pick_found = 1'b1;
        pick_host  = host_t'(h);
      end
    end
  end

  // Window entry of the picked host
  pos_t      pick_pos;
  host_req_t pick_win;

  always_comb begin
    pick_pos = '0;
    pick_win = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (pick_host == host_t'(h)) begin
        pick_pos = host_pos[h];
        pick_win = win[h][host_pos[h]];
      end
    end
  end

  // ===========================================================================
  // Admission lookups
  // ===========================================================================

  // The reservation and failure of the admitted node are looked up a cycle
  // ahead, for every window entry and poll context at the pick and for the
  // held request after it. A lookup taken in a cycle that may change those
  // states is stale, and the admission waits one cycle for a fresh one.
  node_look_t [NumHosts-1:0][WindowSize-1:0] win_look;
  node_look_t [NumPolls-1:0]                 poll_look;
  node_look_t                                pick_look;
  node_look_t                                look_q;
  logic                                      look_stale_q;
  logic                                      look_change;

  always_comb begin
    for (int h = 0; h < NumHosts; h++) begin
      for (int p = 0; p < WindowSize; p++) begin
        win_look[h][p] = look_of(win[h][p].node, reserved_q, owner_q, failed_i);
      end
    end
    for (int c = 0; c < NumPolls; c++) begin
      poll_look[c] = look_of(poll_ctx[c].node, reserved_q, owner_q, failed_i);
    end
    pick_look = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (pick_host == host_t'(h)) begin
        pick_look = win_look[h][pick_pos];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_q       <= '0;
      look_stale_q <= 1'b1;
    end else begin
      look_stale_q <= look_change;
      if (pick_valid_q) begin
        look_q <= look_of(pick_req_q.node, reserved_q, owner_q, failed_i);
      end else if (poll_found) begin
        look_q <= poll_look[poll_pick];
      end else begin
        look_q <= pick_look;
      end
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  host_req_t admit_req;
  admit_e    admit_kind;
  cpl_code_e admit_code;
  logic      admit_ready;
  tag_t      admit_tag;
  logic      admit_valid;
  logic      admit_fire;
  logic      admit_drop;
  logic      table_valid;
  logic      owned_other;
  logic      owned_self;
  logic      needs_ring;
  logic      unsupported;
  logic      poll_refuse;
  logic      poll_accept;

  // The picked request is copied at the pick, and its entry stays in place
  // until it is admitted, because only an admission pops a queue.
  assign admit_req = pick_req_q;
  assign owned_self = look_q.reserved && look_q.owner == admit_req.host;
  assign owned_other = look_q.reserved && look_q.owner != admit_req.host;
  assign unsupported = !pick_poll_q && (admit_req.op == OpInvalid ||
                                        (admit_req.op == OpBroadcast && !BcastEnable));

  // Any node reserved by another host refuses a broadcast
  logic [ NumHosts-1:0] others_reserved_q;
  logic [HostSlots-1:0] others_reserved;
  logic                 reserved_by_other;

  assign others_reserved   = HostSlots'(others_reserved_q);
  assign reserved_by_other = others_reserved[admit_req.host];

  always_comb begin
    admit_kind = AdmitComplete;
    admit_code = CplOk;
    if (unsupported) begin
      admit_code = CplUnsupported;
    end else if (!pick_poll_q && admit_req.op == OpPoll) begin
      admit_kind = AdmitPoll;
    end else if (admit_req.op == OpRelease) begin
      admit_code = CplOk;
    end else if (admit_req.op == OpReserve) begin
      if (owned_other) begin
        admit_code = CplReserved;
      end else if (!owned_self) begin
        admit_kind = AdmitHold;
      end
    end else if (ring_down_i) begin
      admit_code = CplRingDown;
    end else if (admit_req.op == OpBroadcast) begin
      if (reserved_by_other) begin
        admit_code = CplReserved;
      end else begin
        admit_kind = AdmitPhase;
      end
    end else if (look_q.failed) begin
      admit_code = CplNodeFailed;
    end else if (owned_other) begin
      admit_code = CplReserved;
    end else begin
      admit_kind = AdmitPhase;
    end
  end

  // New phases wait while the ring resynchronizes, the rest are decided at once.
  // A poll read refused at allocation ends its poll and takes no tag.
  assign needs_ring = admit_kind == AdmitPhase;
  assign poll_refuse = pick_poll_q && admit_kind == AdmitComplete;
  assign admit_drop = pick_valid_q && pick_poll_q && !poll_due[pick_ctx_q];
  assign admit_valid = pick_valid_q && !admit_drop && !look_stale_q &&
      (!needs_ring || ring_up_i || ring_down_i);
  // A poll request takes a context and no tag, and is known from its op alone
  assign poll_accept = pick_valid_q && !pick_poll_q && pick_req_q.op == OpPoll && poll_free;
  assign admit_fire = poll_accept || (admit_valid && admit_kind != AdmitPoll &&
                                      (poll_refuse || admit_ready));
  assign table_valid = admit_valid && admit_kind != AdmitPoll && !poll_refuse;

  always_comb begin
    pop = '0;
    pop[pick_host_q] = admit_fire && !pick_poll_q;
  end
  assign pop_pos = pick_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= '0;
      pick_valid_q <= 1'b0;
      pick_poll_q <= 1'b0;
      pick_host_q <= '0;
      pick_pos_q <= '0;
      pick_ctx_q <= '0;
      pick_req_q <= '0;
    end else if (pick_valid_q) begin
      if (admit_fire || admit_drop) begin
        pick_valid_q <= 1'b0;
      end
      if (admit_fire && !pick_poll_q) begin
        rr_q <= (pick_host_q == host_t'(NumHosts - 1)) ? '0 : pick_host_q + 1'b1;
      end
    end else begin
      pick_valid_q <= poll_found || pick_found;
      pick_poll_q  <= poll_found;
      pick_host_q  <= pick_host;
      pick_pos_q   <= pick_pos;
      pick_ctx_q   <= poll_pick;
      pick_req_q   <= poll_found ? poll_ctx[poll_pick] : pick_win;
    end
  end

  // ===========================================================================
  // Poll contexts
  // ===========================================================================

  logic      [NumPolls-1:0] abandon;
  logic      [NumPolls-1:0] poll_ret_valid;
  cpl_code_e [NumPolls-1:0] poll_ret_code;
  word_t     [NumPolls-1:0] poll_ret_value;
  logic                     poll_cpl_valid;
  host_cpl_t                poll_cpl;
  node_t                    poll_cpl_node;
  logic                     poll_cpl_taken;

  mpsn_engine_poll u_poll (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tick_i        (tick_i),
      .accept_valid_i(poll_accept),
      .accept_req_i  (admit_req),
      .free_o        (poll_free),
      .due_o         (poll_due),
      .host_active_o (poll_active),
      .ctx_o         (poll_ctx),
      .start_valid_i (admit_fire && pick_poll_q && admit_kind == AdmitPhase),
      .start_ctx_i   (pick_ctx_q),
      .refuse_valid_i(admit_fire && poll_refuse),
      .refuse_ctx_i  (pick_ctx_q),
      .refuse_code_i (admit_code),
      .ret_valid_i   (poll_ret_valid),
      .ret_code_i    (poll_ret_code),
      .ret_value_i   (poll_ret_value),
      .abandon_o     (abandon),
      .cpl_valid_o   (poll_cpl_valid),
      .cpl_o         (poll_cpl),
      .cpl_node_o    (poll_cpl_node),
      .cpl_taken_i   (poll_cpl_taken)
  );

  // ===========================================================================
  // Tag table
  // ===========================================================================

  slot_t [NumTags-1:0] slot;
  logic  [NumTags-1:0] in_use;
  logic                start_valid;
  tag_t                start_tag;
  logic                take_valid;
  tag_t                take_tag;
  logic                hold_done;
  logic                table_stale;
  logic                table_duplicate;
  logic                table_timeout;
  logic                send_retransmit;

  mpsn_engine_table u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rmw_limit_i      (cfg_i.rmw_limit),
      .admit_valid_i    (table_valid),
      .admit_kind_i     (admit_kind),
      .admit_req_i      (admit_req),
      .admit_code_i     (admit_code),
      .admit_poll_i     (pick_ctx_q),
      .admit_ready_o    (admit_ready),
      .admit_tag_o      (admit_tag),
      .busy_o           (busy),
      .in_use_o         (in_use),
      .node_count_i     (cfg_i.node_count),
      .fail_limit_i     (cfg_i.fail_limit),
      .host_active_o    (host_active),
      .bcast_fence_o    (bcast_fence),
      .bcast_busy_o     (bcast_busy),
      .bcast_map_o      (bcast_map_o),
      .hold_done_valid_i(hold_done),
      .hold_done_tag_i  (res_tag_q),
      .alloc_valid_o    (alloc_valid_o),
      .alloc_tag_o      (alloc_tag_o),
      .end_valid_o      (end_valid_o),
      .end_tag_o        (end_tag_o),
      .end_quarantine_o (end_quarantine_o),
      .deadline_valid_i (deadline_valid_i),
      .deadline_tag_i   (deadline_tag_i),
      .deadline_last_i  (deadline_last_i),
      .release_valid_i  (release_valid_i),
      .release_tag_i    (release_tag_i),
      .result_valid_o   (result_valid_o),
      .result_node_o    (result_node_o),
      .result_timeout_o (result_timeout_o),
      .failed_i         (failed_i),
      .failed_clear_i   (failed_clear_i),
      .ring_up_i        (ring_up_i),
      .ring_down_i      (ring_down_i),
      .evt_valid_i      (evt_valid_i),
      .evt_i            (evt_i),
      .tag_view_o       (tag_view_o),
      .take_valid_i     (take_valid),
      .take_tag_i       (take_tag),
      .slot_o           (slot),
      .start_valid_o    (start_valid),
      .start_tag_o      (start_tag),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_o            (cpl_o),
      .cpl_ready_i      (cpl_ready_i),
      .ext_cpl_valid_i  (poll_cpl_valid),
      .ext_cpl_i        (poll_cpl),
      .ext_cpl_node_i   (poll_cpl_node),
      .poll_accept_i    (poll_accept),
      .ext_cpl_taken_o  (poll_cpl_taken),
      .abandon_i        (abandon),
      .poll_ret_valid_o (poll_ret_valid),
      .poll_ret_code_o  (poll_ret_code),
      .poll_ret_value_o (poll_ret_value),
      .stale_o          (table_stale),
      .duplicate_o      (table_duplicate),
      .phase_timeout_o  (table_timeout),
      .fault_o          (fault_o)
  );

  // ===========================================================================
  // Packet selection
  // ===========================================================================

  mpsn_engine_send u_send (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_i       (slot),
      .start_valid_i(start_valid),
      .start_tag_i  (start_tag),
      .pkt_valid_o  (pkt_valid_o),
      .pkt_o        (pkt_o),
      .pkt_ready_i  (pkt_ready_i),
      .take_valid_o (take_valid),
      .take_tag_o   (take_tag),
      .retransmit_o (send_retransmit)
  );

  // ===========================================================================
  // Reservations
  // ===========================================================================

  // A reserve is granted once no other host holds a tag naming the node, in
  // flight or in quarantine.
  logic others_on_node;

  always_comb begin
    others_on_node = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if (slot[t].state inside {SlotNext, SlotWait, SlotQuar, SlotHold} &&
          slot[t].host != res_host_q &&
          (slot[t].node == res_node_q || slot[t].op == OpBroadcast)) begin
        others_on_node = 1'b1;
      end
    end
  end

  assign hold_done = res_pend_q && !others_on_node;

  logic  [HostSlots-1:0] host_reset;
  logic  [ NumNodes-1:0] reset_release;

  assign host_reset = HostSlots'(host_reset_i);

  always_comb begin
    for (int n = 0; n < NumNodes; n++) begin
      reset_release[n] = reserved_q[n] && host_reset[owner_q[n]];
    end
  end

  // A host port can hold its reset for as long as its earlier requests run.
  // Only the cycle that releases its reservations marks the lookups stale, so
  // the other hosts keep being admitted meanwhile.
  assign look_change = hold_done || (|reset_release) || (|failed_clear_i) ||
      (result_valid_o && result_timeout_o);

  logic  [ NumNodes-1:0] reserved_d;
  host_t [ NumNodes-1:0] owner_d;

  always_comb begin
    reserved_d = reserved_q;
    owner_d = owner_q;
    if (hold_done && !host_reset[res_host_q]) begin
      reserved_d[res_node_q] = 1'b1;
      owner_d[res_node_q] = res_host_q;
    end
    if (admit_fire && admit_req.op == OpRelease && owned_self) begin
      reserved_d[admit_req.node] = 1'b0;
    end
    reserved_d = reserved_d & ~reset_release;
  end

  // Kept from the next state, so the view is exact in every cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      owner_q <= '0;
      others_reserved_q <= '0;
      res_pend_q <= 1'b0;
      res_tag_q <= '0;
      res_host_q <= '0;
      res_node_q <= '0;
    end else begin
      reserved_q <= reserved_d;
      owner_q <= owner_d;
      for (int h = 0; h < NumHosts; h++) begin
        others_reserved_q[h] <= 1'b0;
        for (int n = 0; n < NumNodes; n++) begin
          if (reserved_d[n] && owner_d[n] != host_t'(h)) begin
            others_reserved_q[h] <= 1'b1;
          end
        end
      end
      if (admit_fire && admit_kind == AdmitHold) begin
        res_pend_q <= 1'b1;
        res_tag_q  <= admit_tag;
        res_host_q <= admit_req.host;
        res_node_q <= admit_req.node;
      end else if (hold_done) begin
        res_pend_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Status and counter events
  // ===========================================================================

  logic [4:0] in_use_count;

  always_comb begin
    in_use_count = '0;
    for (int t = 0; t < NumTags; t++) begin
      in_use_count = in_use_count + 5'(in_use[t]);
    end
  end

  logic stale_q;
  logic duplicate_q;
  logic retransmit_q;
  logic timeout_q;
  logic [4:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
      duplicate_q <= 1'b0;
      retransmit_q <= 1'b0;
      timeout_q <= 1'b0;
      in_use_q <= '0;
    end else begin
      stale_q <= table_stale;
      duplicate_q <= table_duplicate;
      retransmit_q <= send_retransmit;
      timeout_q <= table_timeout;
      in_use_q <= in_use_count;
    end
  end

  assign tags_in_use_o = in_use_q;
  assign reserved_o = reserved_q;
  assign stale_o = stale_q;
  assign duplicate_o = duplicate_q;
  assign retransmit_o = retransmit_q;
  assign phase_timeout_o = timeout_q;

  logic unused;
  assign unused = ^{cfg_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_pick_copy_held,
               pick_valid_q && !pick_poll_q |-> win[pick_host_q][pick_pos_q] == pick_req_q, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_pick_still_eligible,
               !pick_valid_q && !poll_found && pick_found |-> eligible[pick_host][pick_pos], clk_i,
               rst_ni)
  `MPSN_ASSERT(a_pick_in_window, pick_valid_q && !pick_poll_q |-> win_valid[pick_host_q][pick_pos_q],
               clk_i, rst_ni)
  `MPSN_ASSERT(a_pick_stable, pick_valid_q && !admit_fire && !admit_drop |=> pick_valid_q && $stable
                           (pick_host_q) && $stable(pick_pos_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_look_fresh, pick_valid_q && !look_stale_q |-> look_q == look_of(
                          pick_req_q.node, reserved_q, owner_q, failed_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_one_reserve_waiting, admit_fire && admit_kind == AdmitHold |-> !res_pend_q, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_hold_tag_held, res_pend_q |-> slot[res_tag_q].state == SlotHold, clk_i, rst_ni)
  `MPSN_ASSERT(a_reserve_on_free_node, res_pend_q |-> !reserved_q[res_node_q], clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_cpl_known, cpl_valid_o, clk_i, rst_ni)

endmodule

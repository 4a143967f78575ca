// =============================================================================
// mpsn_cover_engine.sv : Test-plan cover points of the transaction engine
// =============================================================================

module mpsn_cover_engine
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    // Window and admission
    input host_req_t [NumHosts-1:0][WindowSize-1:0] win,
    input logic      [NumHosts-1:0][WindowSize-1:0] win_valid,
    input logic      [NumHosts-1:0][  NumNodes-1:0] busy,
    input logic      [NumHosts-1:0]                 bcast_fence,
    input logic      [NumHosts-1:0]                 host_active,
    input logic                                     res_pend,
    input host_t                                    res_host,
    input node_t                                    res_node,
    input logic                                     admit_window_skip,
    // Tag table
    input slot_t     [ NumTags-1:0]                 slot,
    input logic      [ NumTags-1:0]                 in_use,
    input logic      [ NumTags-1:0]                 ack_bad_hit,
    input logic      [ NumTags-1:0]                 dl_end_hit,
    input logic                                     take_at_final,
    input logic                                     bcast_limit_end,
    // Completions
    input logic                                     cpl_done,
    input cpl_code_e                                cpl_code,
    input logic                                     ring_up
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Window cases
  // ===========================================================================

  logic poll_behind_write;
  logic unicast_behind_bcast;
  logic reserve_behind_other;
  logic bcast_behind_retry;
  logic reserve_behind_bcast;

  always_comb begin
    poll_behind_write    = 1'b0;
    unicast_behind_bcast = 1'b0;
    reserve_behind_other = 1'b0;
    bcast_behind_retry   = 1'b0;
    reserve_behind_bcast = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      for (int p = 0; p < WindowSize; p++) begin
        if (win_valid[h][p] && (win[h][p].op == OpPoll) && busy[h][win[h][p].node]) begin
          poll_behind_write = 1'b1;
        end
      end
      if (bcast_fence[h] && win_valid[h][0] && (win[h][0].op != OpBroadcast)) begin
        unicast_behind_bcast = 1'b1;
      end
      if (res_pend && (res_host != host_t'(h)) && busy[h][res_node]) begin
        reserve_behind_other = 1'b1;
      end
      for (int t = 0; t < NumTags; t++) begin
        if (win_valid[h][0] && (win[h][0].op == OpBroadcast) && host_active[h] &&
            (slot[t].state == SlotWait) && (slot[t].step != StepBcast) &&
            (slot[t].host == host_t'(h)) && slot[t].retry) begin
          bcast_behind_retry = 1'b1;
        end
      end
    end
    for (int t = 0; t < NumTags; t++) begin
      if (res_pend && (slot[t].step == StepBcast) && (slot[t].host != res_host) &&
          (slot[t].state inside {SlotNext, SlotWait, SlotQuar})) begin
        reserve_behind_bcast = 1'b1;
      end
    end
  end

  c_dr01_poll_behind_write: cover property (poll_behind_write);
  c_dr02_unicast_behind_bcast: cover property (unicast_behind_bcast);
  c_dr03_reserve_behind_other_host: cover property (reserve_behind_other);
  c_dr04_window_skip: cover property (admit_window_skip);
  c_dr09_bcast_behind_retry: cover property (bcast_behind_retry);
  c_dr17_reserve_behind_bcast: cover property (reserve_behind_bcast);

  // ===========================================================================
  // Tags and phases
  // ===========================================================================

  logic bcast_deadline_end;
  logic shared_rmw;

  always_comb begin
    bcast_deadline_end = 1'b0;
    shared_rmw         = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if (dl_end_hit[t] && (slot[t].step == StepBcast)) begin
        bcast_deadline_end = 1'b1;
      end
      for (int u = 0; u < NumTags; u++) begin
        if ((slot[t].op == OpRmw) && (slot[u].op == OpRmw) &&
            (slot[t].state inside {SlotNext, SlotWait}) &&
            (slot[u].state inside {SlotNext, SlotWait}) && (slot[t].host != slot[u].host) &&
            (slot[t].node == slot[u].node) && (slot[t].addr == slot[u].addr)) begin
          shared_rmw = 1'b1;
        end
      end
    end
  end

  c_dr13_all_tags_in_use: cover property (in_use == '1);
  c_m2_bad_ack_ends_bcast: cover property (ack_bad_hit != '0);
  c_m4_bcast_limit_resync: cover property (bcast_limit_end);
  c_m8_take_at_final: cover property (take_at_final);
  c_bcast_silent_node: cover property (bcast_deadline_end);
  c_shared_rmw: cover property (shared_rmw);
  c_dr11_not_sent_ring_down: cover property (cpl_done && cpl_code == CplNotSent && !ring_up);

endmodule

bind mpsn_engine mpsn_cover_engine u_cover_engine (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .win              (win),
    .win_valid        (win_valid),
    .busy             (busy),
    .bcast_fence      (bcast_fence),
    .host_active      (host_active),
    .res_pend         (res_pend_q),
    .res_host         (res_host_q),
    .res_node         (res_node_q),
    .admit_window_skip(admit_fire && !pick_poll_q && (pick_pos_q != '0)),
    .slot             (u_table.slot_q),
    .in_use           (u_table.in_use_o),
    .ack_bad_hit      (u_table.ack_bad_hit),
    .dl_end_hit       (u_table.dl_end_hit),
    .take_at_final    (u_table.take_valid_i && u_table.u_update.final_hit_i[u_table.take_tag_i]),
    .bcast_limit_end  (u_table.u_pairs.bend_valid_q && !u_table.u_pairs.bend_fail_q &&
                       (u_table.u_pairs.bcount_view[u_table.u_pairs.bend_host_q] == BcastLimit)),
    .cpl_done         (cpl_valid_o && cpl_ready_i),
    .cpl_code         (cpl_o.code),
    .ring_up          (ring_up_i)
);

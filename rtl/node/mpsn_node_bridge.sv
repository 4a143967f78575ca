// =============================================================================
// mpsn_node_bridge.sv : Instrument bridge, crossing and timeout
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node_bridge
  import mpsn_pkg::*;
(
    // Core domain
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               req_valid_i,
    input  bridge_req_t        req_i,
    output logic               req_ready_o,
    output logic               rsp_valid_o,
    output bridge_rsp_t        rsp_o,
    input  logic        [15:0] timeout_i,
    output logic               stalled_o,
    output logic               inst_reset_o,

    // Instrument domain
    input  logic                 inst_clk_i,
    input  logic                 inst_rst_ni,
    output logic                 inst_req_o,
    output logic                 inst_write_o,
    output logic  [InstRegW-1:0] inst_addr_o,
    output word_t                inst_wdata_o,
    input  logic                 inst_ack_i,
    input  word_t                inst_rdata_i,
    input  logic                 inst_side_effect_i
);

  localparam int unsigned TimerW = 16;

  // Core cycles without an instrument edge that mark the clock stopped. A
  // 10 MHz instrument clock leaves at most 46 cycles between the edges seen.
  localparam int unsigned StopCycles = 48;
  localparam int unsigned QuietW = $clog2(StopCycles + 1);

  // Core cycles from the hold to the ring side's own verdict. They cover the
  // hold's path (one cycle), an access raised just before it took effect and
  // the raised flag's synchronizer (three), with room for a slow resolution.
  localparam int unsigned HoldCycles = 8;
  localparam int unsigned HoldW = $clog2(HoldCycles + 1);

  typedef enum logic [1:0] {
    CoreIdle    = 2'd0,
    CoreWait    = 2'd1,
    CoreConfirm = 2'd2,
    CoreDrain   = 2'd3
  } core_state_e;

  typedef struct packed {
    logic req_toggle;
    logic abort_req;
    logic core_ready;
    logic core_rst_n;
  } to_inst_t;

  typedef struct packed {
    logic ack_toggle;
    logic raised;
    logic tick;
    logic inst_ready;
    logic inst_rst_n;
  } to_core_t;

  // Ready flags are taken as still up until seen low after a reset
  localparam to_inst_t ToInstReset = '{
      req_toggle: 1'b0,
      abort_req: 1'b0,
      core_ready: 1'b1,
      core_rst_n: 1'b0
  };

  localparam to_core_t ToCoreReset = '{
      ack_toggle: 1'b0,
      raised: 1'b0,
      tick: 1'b0,
      inst_ready: 1'b1,
      inst_rst_n: 1'b0
  };

  // ===========================================================================
  // Reset synchronizers
  // ===========================================================================

  logic inst_side_rst_n;
  logic core_rst_at_inst_n;
  logic inst_rst_at_core_n;
  logic hold_q;
  logic hold_rst_n;
  logic raise_ok;

  // Own reset of the instrument domain
  mpsn_rst_sync u_inst_rst_sync (
      .clk_i (inst_clk_i),
      .rst_ni(inst_rst_ni),
      .rst_no(inst_side_rst_n)
  );

  // Far resets, stretched to whole cycles of the near clock so that no pulse
  // is lost. These two are read as data only.
  mpsn_rst_sync u_core_rst_inst_sync (
      .clk_i (inst_clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_at_inst_n)
  );

  mpsn_rst_sync u_inst_rst_core_sync (
      .clk_i (clk_i),
      .rst_ni(inst_rst_ni),
      .rst_no(inst_rst_at_core_n)
  );

  // Raise hold. The ring side asserts it while the instrument clock may be
  // stopped, so it must act with no instrument edge: it reaches the
  // instrument side as an asynchronous clear and is released on that clock.
  // Only the request flop reads it, so a hold that meets an edge leaves no
  // other flop in disagreement. A ring-side reset sets it too, and it stays
  // set until the instrument side has shown that it saw the reset, because
  // its release and that reset could otherwise reach the instrument side on
  // different edges.
  assign hold_rst_n = inst_rst_ni && !hold_q;

  mpsn_rst_sync u_hold_sync (
      .clk_i (inst_clk_i),
      .rst_ni(hold_rst_n),
      .rst_no(raise_ok)
  );

  // ===========================================================================
  // Status synchronizers
  // ===========================================================================

  to_inst_t to_inst;
  to_inst_t at_inst;
  to_core_t to_core;
  to_core_t at_core;

  logic     req_toggle_q;
  logic     abort_q;
  logic     core_ready_q;
  logic     ack_toggle_q;
  logic     inst_ready_q;
  logic     inst_req_q;
  logic     tick_q;

  assign to_inst = '{
          req_toggle: req_toggle_q,
          abort_req: abort_q,
          core_ready: core_ready_q,
          core_rst_n: core_rst_at_inst_n
      };

  assign to_core = '{
          ack_toggle: ack_toggle_q,
          raised: inst_req_q,
          tick: tick_q,
          inst_ready: inst_ready_q,
          inst_rst_n: inst_rst_at_core_n
      };

  mpsn_cdc_sync #(
      .Width     ($bits(to_inst_t)),
      .ResetValue(ToInstReset)
  ) u_to_inst_sync (
      .clk_i (inst_clk_i),
      .rst_ni(inst_side_rst_n),
      .d_i   (to_inst),
      .q_o   (at_inst)
  );

  mpsn_cdc_sync #(
      .Width     ($bits(to_core_t)),
      .ResetValue(ToCoreReset)
  ) u_to_core_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (to_core),
      .q_o   (at_core)
  );

  // ===========================================================================
  // Instrument clock watch
  // ===========================================================================

  logic              tick_seen_q;
  logic              tick_moved;
  logic [QuietW-1:0] quiet_q;
  logic              clock_stopped;

  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= !tick_q;
    end
  end

  // A move clears the verdict in the cycle it is seen, which narrows the
  // window in which a hold can meet a clock that has just restarted
  assign tick_moved    = at_core.tick != tick_seen_q;
  assign clock_stopped = (quiet_q == QuietW'(StopCycles)) && !tick_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_seen_q <= 1'b0;
      quiet_q     <= '0;
    end else begin
      tick_seen_q <= at_core.tick;
      if (tick_moved) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietW'(StopCycles)) begin
        quiet_q <= quiet_q + QuietW'(1);
      end
    end
  end

  // ===========================================================================
  // Core side
  // ===========================================================================

  core_state_e              core_state_q;
  core_state_e              core_state_d;
  logic                     inst_down_core;
  logic                     inst_cleared_q;
  logic                     link_up_core;
  logic                     ack_toggle_core_q;
  logic                     accept;
  logic                     ack_seen;
  logic                     timer_expired;
  logic        [TimerW-1:0] timer_q;
  logic        [TimerW-1:0] timer_load;
  logic                     raised_last_q;
  logic                     raised_seen_q;
  logic                     raised_rise;
  logic        [ HoldW-1:0] hold_age_q;
  logic                     give_up;
  logic                     rsp_valid_q;
  bridge_rsp_t              rsp_q;
  bridge_rsp_t              result_q;
  bridge_req_t              req_q;

  assign inst_down_core = !at_core.inst_rst_n;
  assign link_up_core   = inst_cleared_q && at_core.inst_ready && !inst_down_core;

  assign req_ready_o    = (core_state_q == CoreIdle) && link_up_core && !clock_stopped;
  assign accept         = req_valid_i && req_ready_o;
  assign ack_seen       = ack_toggle_core_q == req_toggle_q;
  assign timer_load     = (timeout_i == '0) ? TimerW'(1) : timeout_i;
  assign timer_expired  = (timer_q == TimerW'(1));

  // Only a rise after the hand-over counts, because an access from before a
  // ring-side reset can still be raised when the next one is taken
  assign raised_rise    = at_core.raised && !raised_last_q;

  // Own verdict of the ring side
  assign give_up        = (hold_age_q == HoldW'(HoldCycles)) && !raised_seen_q && !raised_rise;

  // Request state
  always_comb begin
    core_state_d = core_state_q;
    case (core_state_q)
      CoreIdle: begin
        if (accept) begin
          core_state_d = CoreWait;
        end
      end
      CoreWait: begin
        if (!link_up_core) begin
          core_state_d = CoreIdle;
        end else if (ack_seen) begin
          core_state_d = CoreConfirm;
        end else if (give_up) begin
          core_state_d = CoreDrain;
        end
      end
      CoreConfirm: begin
        core_state_d = CoreIdle;
      end
      // Answered already, the instrument side still has to drop the request
      CoreDrain: begin
        if (!link_up_core || ack_seen) begin
          core_state_d = CoreIdle;
        end
      end
      default: begin
        core_state_d = CoreIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_state_q <= CoreIdle;
    end else begin
      core_state_q <= core_state_d;
    end
  end

  // Toggle and abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_toggle_q <= 1'b0;
      abort_q      <= 1'b0;
      timer_q      <= TimerW'(1);
    end else if (!link_up_core) begin
      req_toggle_q <= 1'b0;
      abort_q      <= 1'b0;
    end else if (accept) begin
      req_toggle_q <= !req_toggle_q;
      abort_q      <= 1'b0;
      timer_q      <= timer_load;
    end else if (core_state_d == CoreIdle) begin
      abort_q <= 1'b0;
    end else if ((core_state_q == CoreWait) && !ack_seen && !abort_q) begin
      if (timer_expired) begin
        abort_q <= 1'b1;
      end else begin
        timer_q <= timer_q - TimerW'(1);
      end
    end
  end

  // Hold and raised flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b1;
      hold_age_q    <= '0;
      raised_last_q <= 1'b0;
      raised_seen_q <= 1'b0;
    end else begin
      if ((core_state_d == CoreIdle) && inst_cleared_q) begin
        hold_q <= 1'b0;
      end else if ((core_state_q == CoreWait) && abort_q && clock_stopped) begin
        hold_q <= 1'b1;
      end

      if (!hold_q) begin
        hold_age_q <= '0;
      end else if (hold_age_q != HoldW'(HoldCycles)) begin
        hold_age_q <= hold_age_q + HoldW'(1);
      end

      raised_last_q <= at_core.raised;
      if (accept) begin
        raised_seen_q <= 1'b0;
      end else if (raised_rise) begin
        raised_seen_q <= 1'b1;
      end
    end
  end

  // Held for the instrument side, so a reset must not touch it
  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_q <= req_i;
    end
  end

  // Link state. After its own reset this side waits to see the far ready
  // flag low, so a flag left up from before the reset is never trusted. The
  // toggle takes one flop more than the reset and ready flags, so a toggle
  // moved by a far reset is seen no earlier than that reset. The confirm
  // cycle covers skew between the reset nets of up to one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_cleared_q    <= 1'b0;
      core_ready_q      <= 1'b0;
      ack_toggle_core_q <= 1'b0;
    end else begin
      inst_cleared_q    <= inst_cleared_q || !at_core.inst_ready;
      core_ready_q      <= link_up_core;
      ack_toggle_core_q <= at_core.ack_toggle;
    end
  end

  // Response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '{code: NodeOk, side_effect: 1'b0, data: '0};
    end else begin
      rsp_valid_q <= 1'b0;
      if ((core_state_q inside {CoreWait, CoreConfirm}) && !link_up_core) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '{code: NodeInstReset, side_effect: 1'b0, data: '0};
      end else if (core_state_q == CoreConfirm) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= result_q;
      end else if ((core_state_q == CoreWait) && (core_state_d == CoreDrain)) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '{code: NodeBridgeTmo, side_effect: 1'b0, data: '0};
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign stalled_o    = abort_q && (core_state_q != CoreDrain);
  assign inst_reset_o = !link_up_core || clock_stopped;

  // ===========================================================================
  // Instrument side
  // ===========================================================================

  logic                       taken_q;
  logic                       taken_d;
  logic                       core_down_inst;
  logic                       core_cleared_q;
  logic                       link_up_inst;
  logic                       req_toggle_inst_q;
  logic                       req_seen_q;
  logic                       new_req;
  logic                       take;
  logic                       checking;
  logic                       raise;
  logic                       refuse;
  logic                       access_end;
  logic                       cas_next;
  logic                       discard_q;
  logic                       keep_result;
  logic                       cas_write;
  logic                       answer;
  pkt_op_e                    op_q;
  word_t                      word1_q;
  word_t                      cas_data_q;
  logic                       cas_effect_q;
  logic                       inst_write_q;
  logic        [InstRegW-1:0] inst_addr_q;
  word_t                      inst_wdata_q;
  bridge_rsp_t                result_d;

  assign core_down_inst = !at_inst.core_rst_n;
  assign link_up_inst   = core_cleared_q && at_inst.core_ready && !core_down_inst;
  assign new_req        = link_up_inst && (req_toggle_inst_q != req_seen_q);
  assign take           = new_req && !taken_q;
  assign keep_result    = link_up_inst && !discard_q;
  assign cas_write      = (op_q == PktCas) && (inst_rdata_i == inst_wdata_q);

  // A taken request waits one cycle before its raise, so an abort cleared
  // before its toggle, or a far reset that moved the toggle, is seen first.
  // The raise moves the request flop alone, and the raised access is then
  // told apart by that flop.
  assign checking       = taken_q && !inst_req_q;
  assign raise          = checking && link_up_inst && !at_inst.abort_req && raise_ok;
  assign refuse         = checking && link_up_inst && at_inst.abort_req;

  // Access sequence
  always_comb begin
    answer     = 1'b0;
    access_end = 1'b0;
    cas_next   = 1'b0;
    result_d   = '{code: NodeOk, side_effect: 1'b0, data: '0};
    if (refuse) begin
      answer   = 1'b1;
      result_d = '{code: NodeBridgeTmo, side_effect: 1'b0, data: '0};
    end else if (inst_req_q && inst_ack_i && !inst_write_q) begin
      result_d = '{code: NodeOk, side_effect: inst_side_effect_i, data: inst_rdata_i};
      if ((op_q == PktCas) && !cas_write) begin
        result_d.code = NodeCasMismatch;
      end
      if (cas_write && keep_result) begin
        cas_next = 1'b1;
      end else begin
        access_end = 1'b1;
        answer     = keep_result;
      end
    end else if (inst_req_q && inst_ack_i) begin
      access_end = 1'b1;
      answer     = keep_result;
      if (op_q == PktCas) begin
        result_d = '{code: NodeOk, side_effect: cas_effect_q, data: cas_data_q};
      end
    end
  end

  assign taken_d = take || (taken_q && !(checking && !link_up_inst) && !refuse && !access_end);

  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      taken_q    <= 1'b0;
      inst_req_q <= 1'b0;
    end else begin
      taken_q <= taken_d;
      if (raise) begin
        inst_req_q <= 1'b1;
      end else if (access_end) begin
        inst_req_q <= 1'b0;
      end
    end
  end

  // Toggles, cleared while the link is down
  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      req_seen_q   <= 1'b0;
      ack_toggle_q <= 1'b0;
    end else if (!link_up_inst) begin
      req_seen_q   <= 1'b0;
      ack_toggle_q <= 1'b0;
    end else begin
      if (take) begin
        req_seen_q <= req_toggle_inst_q;
      end
      if (answer) begin
        ack_toggle_q <= req_seen_q;
      end
    end
  end

  // A ring-side reset during a raised access drops its result
  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      discard_q <= 1'b0;
    end else if (!taken_d) begin
      discard_q <= 1'b0;
    end else if (!link_up_inst && inst_req_q) begin
      discard_q <= 1'b1;
    end
  end

  // Instrument port. The words and the write flag are set up when the
  // request is taken, a cycle ahead of the raise.
  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      inst_write_q <= 1'b0;
      inst_addr_q  <= '0;
      inst_wdata_q <= '0;
      op_q         <= PktRead;
      word1_q      <= '0;
      cas_data_q   <= '0;
      cas_effect_q <= 1'b0;
    end else if (take) begin
      // The request words were written a full synchronizer delay ago
      inst_write_q <= (req_q.op == PktWrite);
      op_q         <= req_q.op;
      inst_addr_q  <= req_q.addr;
      inst_wdata_q <= req_q.word0;
      word1_q      <= req_q.word1;
    end else if (cas_next) begin
      inst_write_q <= 1'b1;
      inst_wdata_q <= word1_q;
      cas_data_q   <= inst_rdata_i;
      cas_effect_q <= inst_side_effect_i;
    end else if (!taken_d) begin
      inst_write_q <= 1'b0;
    end
  end

  assign inst_req_o   = inst_req_q;
  assign inst_write_o = inst_req_q && inst_write_q;
  assign inst_addr_o  = inst_addr_q;
  assign inst_wdata_o = inst_wdata_q;

  // Result words, read by the core side a full synchronizer delay later.
  // Like the request words they keep their value through a reset.
  always_ff @(posedge inst_clk_i) begin
    if (answer) begin
      result_q <= result_d;
    end
  end

  // Link state, as on the core side. This side raises its ready flag first
  // and the core side follows once it has cleared its toggles.
  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      core_cleared_q    <= 1'b0;
      inst_ready_q      <= 1'b0;
      req_toggle_inst_q <= 1'b0;
    end else begin
      core_cleared_q    <= core_cleared_q || !at_inst.core_ready;
      inst_ready_q      <= !core_down_inst;
      req_toggle_inst_q <= at_inst.req_toggle;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Core handshake
  `MPSN_ASSERT_KNOWN(a_req_valid_known, req_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_req_known, req_valid_i |-> !$isunknown(req_i), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_timeout_known, timeout_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_core_out_known, {req_ready_o, rsp_valid_o, stalled_o, inst_reset_o}, clk_i,
                     rst_ni)
  `MPSN_ASSERT(a_rsp_known, rsp_valid_o |-> !$isunknown(rsp_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_req_op_legal, accept |-> (req_i.op != PktSync), clk_i, rst_ni)
  `MPSN_ASSERT(a_rsp_pulse, rsp_valid_o |=> !rsp_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_rsp_code_legal,
      rsp_valid_o |-> rsp_o.code inside {NodeOk, NodeCasMismatch, NodeBridgeTmo, NodeInstReset},
      clk_i, rst_ni)
  `MPSN_ASSERT(a_ready_in_reset, req_ready_o |-> !inst_reset_o, clk_i, rst_ni)

  // One access at a time on the core side
  `MPSN_ASSERT(a_one_in_flight, accept |=> !req_ready_o until rsp_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_req_held, (core_state_q != CoreIdle) && $past(core_state_q != CoreIdle)
                           |-> $stable(req_q) && $stable(req_toggle_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_stall_busy, stalled_o |-> (core_state_q != CoreIdle), clk_i, rst_ni)
  `MPSN_ASSERT(a_rsp_after_req, rsp_valid_o |-> $past(core_state_q != CoreIdle), clk_i, rst_ni)

  // A stopped clock is answered by the ring side only for an access never
  // raised, under a hold, and only once
  `MPSN_ASSERT(a_drain_held, (core_state_q == CoreDrain) |-> hold_q && abort_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_drain_silent, (core_state_q == CoreDrain) |=> !rsp_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_hold_after_abort, $rose(hold_q) |-> $past(abort_q && clock_stopped), clk_i, rst_ni)
  `MPSN_ASSERT(a_hold_until_cleared, !inst_cleared_q |-> hold_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_hold_at_accept, accept |-> !hold_q, clk_i, rst_ni)

  // Instrument port handshake
`ifndef SYNTHESIS
  localparam int unsigned CmdW = 1 + InstRegW + DataW;

  logic [CmdW-1:0] inst_cmd;
  logic [ DataW:0] inst_read_data;
  logic            read_ack;

  assign inst_cmd       = {inst_write_o, inst_addr_o, inst_wdata_o};
  assign inst_read_data = {inst_side_effect_i, inst_rdata_i};
  assign read_ack       = inst_req_o && inst_ack_i && !inst_write_o;
`endif

  `MPSN_ASSERT_KNOWN(a_inst_req_known, inst_req_o, inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_inst_ack_known, inst_req_o |-> !$isunknown(inst_ack_i), inst_clk_i,
               inst_side_rst_n)
  `MPSN_ASSERT(a_inst_cmd_known, inst_req_o |-> !$isunknown(inst_cmd), inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_inst_rdata_known, read_ack |-> !$isunknown(inst_read_data), inst_clk_i,
               inst_side_rst_n)
  `MPSN_ASSERT(a_inst_req_held, inst_req_o && !inst_ack_i |=> inst_req_o && $stable(inst_cmd),
               inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_inst_req_taken, inst_req_o |-> taken_q, inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_inst_req_gap, access_end |=> !inst_req_o ##1 !inst_req_o, inst_clk_i,
               inst_side_rst_n)
  `MPSN_ASSERT(a_cas_write_next,
               cas_next |=> inst_req_o && inst_write_o && (inst_wdata_o == word1_q), inst_clk_i,
               inst_side_rst_n)

  // One answer for each request taken
  `MPSN_ASSERT(a_answer_once, answer |-> (ack_toggle_q != req_seen_q), inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_take_idle, take |-> (ack_toggle_q == req_seen_q), inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_no_raise_after_abort,
               checking && link_up_inst && at_inst.abort_req |=> !inst_req_o, inst_clk_i,
               inst_side_rst_n)
  `MPSN_ASSERT(a_no_raise_in_hold, checking && !raise_ok |=> !inst_req_o, inst_clk_i,
               inst_side_rst_n)

endmodule

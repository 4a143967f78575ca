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

  typedef enum logic [1:0] {
    CoreIdle    = 2'd0,
    CoreWait    = 2'd1,
    CoreConfirm = 2'd2
  } core_state_e;

  typedef enum logic [1:0] {
    InstIdle  = 2'd0,
    InstCheck = 2'd1,
    InstRead  = 2'd2,
    InstWrite = 2'd3
  } inst_state_e;

  typedef struct packed {
    logic req_toggle;
    logic abort_req;
    logic core_ready;
    logic core_rst_n;
  } to_inst_t;

  typedef struct packed {
    logic ack_toggle;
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

  localparam to_core_t ToCoreReset = '{ack_toggle: 1'b0, inst_ready: 1'b1, inst_rst_n: 1'b0};

  // ===========================================================================
  // Reset synchronizers
  // ===========================================================================

  logic inst_side_rst_n;
  logic core_rst_at_inst_n;
  logic inst_rst_at_core_n;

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

  assign to_inst = '{
          req_toggle: req_toggle_q,
          abort_req: abort_q,
          core_ready: core_ready_q,
          core_rst_n: core_rst_at_inst_n
      };

  assign to_core = '{
          ack_toggle: ack_toggle_q,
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
  logic                     rsp_valid_q;
  bridge_rsp_t              rsp_q;
  bridge_rsp_t              result_q;
  bridge_req_t              req_q;

  assign inst_down_core = !at_core.inst_rst_n;
  assign link_up_core   = inst_cleared_q && at_core.inst_ready && !inst_down_core;

  assign req_ready_o    = (core_state_q == CoreIdle) && link_up_core;
  assign accept         = req_valid_i && req_ready_o;
  assign ack_seen       = ack_toggle_core_q == req_toggle_q;
  assign timer_load     = (timeout_i == '0) ? TimerW'(1) : timeout_i;
  assign timer_expired  = (timer_q == TimerW'(1));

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
        end
      end
      CoreConfirm: begin
        core_state_d = CoreIdle;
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
    end else if (core_state_q == CoreConfirm) begin
      abort_q <= 1'b0;
    end else if ((core_state_q == CoreWait) && !ack_seen && !abort_q) begin
      if (timer_expired) begin
        abort_q <= 1'b1;
      end else begin
        timer_q <= timer_q - TimerW'(1);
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
      if ((core_state_q != CoreIdle) && !link_up_core) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '{code: NodeInstReset, side_effect: 1'b0, data: '0};
      end else if (core_state_q == CoreConfirm) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= result_q;
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_o        = rsp_q;
  assign stalled_o    = abort_q;
  assign inst_reset_o = !link_up_core;

  // ===========================================================================
  // Instrument side
  // ===========================================================================

  inst_state_e                inst_state_q;
  inst_state_e                inst_state_d;
  logic                       core_down_inst;
  logic                       core_cleared_q;
  logic                       link_up_inst;
  logic                       req_toggle_inst_q;
  logic                       req_seen_q;
  logic                       new_req;
  logic                       discard_q;
  logic                       keep_result;
  logic                       cas_write;
  logic                       answer;
  pkt_op_e                    op_q;
  word_t                      word1_q;
  word_t                      cas_data_q;
  logic                       cas_effect_q;
  logic                       inst_req_q;
  logic                       inst_write_q;
  logic        [InstRegW-1:0] inst_addr_q;
  word_t                      inst_wdata_q;
  bridge_rsp_t                result_d;

  assign core_down_inst = !at_inst.core_rst_n;
  assign link_up_inst   = core_cleared_q && at_inst.core_ready && !core_down_inst;
  assign new_req        = link_up_inst && (req_toggle_inst_q != req_seen_q);
  assign keep_result    = link_up_inst && !discard_q;
  assign cas_write      = (op_q == PktCas) && (inst_rdata_i == inst_wdata_q);

  // Access sequence
  always_comb begin
    inst_state_d = inst_state_q;
    answer       = 1'b0;
    result_d     = '{code: NodeOk, side_effect: 1'b0, data: '0};
    case (inst_state_q)
      InstIdle: begin
        if (new_req) begin
          inst_state_d = InstCheck;
        end
      end
      // The request waits here one cycle, so an abort cleared before its
      // toggle, or a far reset that moved the toggle, is seen before the raise
      InstCheck: begin
        if (!link_up_inst) begin
          inst_state_d = InstIdle;
        end else if (at_inst.abort_req) begin
          inst_state_d = InstIdle;
          answer       = 1'b1;
          result_d     = '{code: NodeBridgeTmo, side_effect: 1'b0, data: '0};
        end else if (op_q == PktWrite) begin
          inst_state_d = InstWrite;
        end else begin
          inst_state_d = InstRead;
        end
      end
      InstRead: begin
        if (inst_ack_i) begin
          result_d = '{code: NodeOk, side_effect: inst_side_effect_i, data: inst_rdata_i};
          if ((op_q == PktCas) && !cas_write) begin
            result_d.code = NodeCasMismatch;
          end
          if (cas_write && keep_result) begin
            inst_state_d = InstWrite;
          end else begin
            inst_state_d = InstIdle;
            answer       = keep_result;
          end
        end
      end
      InstWrite: begin
        if (inst_ack_i) begin
          inst_state_d = InstIdle;
          answer       = keep_result;
          if (op_q == PktCas) begin
            result_d = '{code: NodeOk, side_effect: cas_effect_q, data: cas_data_q};
          end
        end
      end
    endcase
  end

  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      inst_state_q <= InstIdle;
    end else begin
      inst_state_q <= inst_state_d;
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
      if (new_req && (inst_state_q == InstIdle)) begin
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
    end else if (inst_state_d == InstIdle) begin
      discard_q <= 1'b0;
    end else if (!link_up_inst && inst_req_q) begin
      discard_q <= 1'b1;
    end
  end

  // Instrument port
  always_ff @(posedge inst_clk_i or negedge inst_side_rst_n) begin
    if (!inst_side_rst_n) begin
      inst_req_q   <= 1'b0;
      inst_write_q <= 1'b0;
      inst_addr_q  <= '0;
      inst_wdata_q <= '0;
      op_q         <= PktRead;
      word1_q      <= '0;
      cas_data_q   <= '0;
      cas_effect_q <= 1'b0;
    end else begin
      case (inst_state_q)
        InstIdle: begin
          // The request words were written a full synchronizer delay ago
          if (new_req) begin
            op_q         <= req_q.op;
            inst_addr_q  <= req_q.addr;
            inst_wdata_q <= req_q.word0;
            word1_q      <= req_q.word1;
          end
        end
        InstCheck: begin
          inst_req_q   <= (inst_state_d == InstRead) || (inst_state_d == InstWrite);
          inst_write_q <= (inst_state_d == InstWrite);
        end
        InstRead: begin
          if (inst_ack_i) begin
            inst_req_q   <= (inst_state_d == InstWrite);
            inst_write_q <= (inst_state_d == InstWrite);
            inst_wdata_q <= word1_q;
            cas_data_q   <= inst_rdata_i;
            cas_effect_q <= inst_side_effect_i;
          end
        end
        InstWrite: begin
          if (inst_ack_i) begin
            inst_req_q   <= 1'b0;
            inst_write_q <= 1'b0;
          end
        end
      endcase
    end
  end

  assign inst_req_o   = inst_req_q;
  assign inst_write_o = inst_write_q;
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

  // Instrument port handshake
`ifndef SYNTHESIS
  localparam int unsigned CmdW = 1 + InstRegW + DataW;

  logic [CmdW-1:0] inst_cmd;
  logic [ DataW:0] inst_read_data;
  logic            cas_write_due;
  logic            read_ack;

  assign inst_cmd       = {inst_write_o, inst_addr_o, inst_wdata_o};
  assign inst_read_data = {inst_side_effect_i, inst_rdata_i};
  assign cas_write_due  = (inst_state_q == InstRead) && inst_ack_i && cas_write && keep_result;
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
  `MPSN_ASSERT(a_inst_req_state, inst_req_o == (inst_state_q inside {InstRead, InstWrite}),
               inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_cas_write_next,
               cas_write_due |=> inst_req_o && inst_write_o && (inst_wdata_o == word1_q),
               inst_clk_i, inst_side_rst_n)

  // One answer for each request taken
  `MPSN_ASSERT(a_answer_once, answer |-> (ack_toggle_q != req_seen_q), inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_take_idle, new_req && (inst_state_q == InstIdle) |-> (ack_toggle_q == req_seen_q),
               inst_clk_i, inst_side_rst_n)
  `MPSN_ASSERT(a_no_raise_after_abort,
               (inst_state_q == InstCheck) && link_up_inst && at_inst.abort_req |=> !inst_req_o,
               inst_clk_i, inst_side_rst_n)

endmodule

// =============================================================================
// mpsn_engine_poll.sv : poll contexts, interval and timeout timers
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_poll
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,

    // Poll requests from the host queues
    input  logic      accept_valid_i,
    input  host_req_t accept_req_i,
    output logic      free_o,

    // Reads
    output logic      [NumPolls-1:0] due_o,
    output logic      [NumHosts-1:0] host_active_o,
    output host_req_t [NumPolls-1:0] ctx_o,
    input  logic                     start_valid_i,
    input  poll_t                    start_ctx_i,
    input  logic                     refuse_valid_i,
    input  poll_t                    refuse_ctx_i,
    input  cpl_code_e                refuse_code_i,
    input  logic      [NumPolls-1:0] ret_valid_i,
    input  cpl_code_e [NumPolls-1:0] ret_code_i,
    input  word_t     [NumPolls-1:0] ret_value_i,
    output logic      [NumPolls-1:0] abandon_o,

    // Completion
    output logic      cpl_valid_o,
    output host_cpl_t cpl_o,
    output node_t     cpl_node_o,
    input  logic      cpl_taken_i
);

  typedef enum logic [1:0] {
    PollIdle    = 2'd0,
    PollDue     = 2'd1,
    PollReading = 2'd2,
    PollWaiting = 2'd3
  } poll_state_e;

  poll_state_e [NumPolls-1:0] state_q, state_d;
  host_req_t [NumPolls-1:0] req_q, req_d;
  logic [NumPolls-1:0][TickW-1:0] elapsed_q, elapsed_d;
  logic [NumPolls-1:0][TickW-1:0] pause_q, pause_d;
  logic [NumPolls-1:0] expired_q, expired_d;
  logic [NumPolls-1:0] done_q, done_d;
  cpl_code_e [NumPolls-1:0] code_q, code_d;
  logic [NumPolls-1:0] has_data_q, has_data_d;
  logic [NumPolls-1:0] seen_q, seen_d;
  word_t [NumPolls-1:0] value_q, value_d;

  // ===========================================================================
  // Free context and completion picks
  // ===========================================================================

  logic  [NumPolls-1:0] idle;
  poll_t                free_ctx;
  logic                 cpl_found;
  poll_t                cpl_ctx;

  always_comb begin
    free_ctx  = '0;
    cpl_ctx   = '0;
    cpl_found = 1'b0;
    for (int c = NumPolls - 1; c >= 0; c--) begin
      idle[c] = state_q[c] == PollIdle && !done_q[c];
      if (idle[c]) begin
        free_ctx = poll_t'(c);
      end
      if (done_q[c]) begin
        cpl_ctx   = poll_t'(c);
        cpl_found = 1'b1;
      end
    end
  end

  assign free_o = |idle;

  // ===========================================================================
  // Context update
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    req_d = req_q;
    elapsed_d = elapsed_q;
    pause_d = pause_q;
    expired_d = expired_q;
    done_d = done_q;
    code_d = code_q;
    has_data_d = has_data_q;
    seen_d = seen_q;
    value_d = value_q;

    for (int c = 0; c < NumPolls; c++) begin
      logic finish;
      finish = 1'b0;

      // timeout timer, the first tick past the programmed count fires it
      if (tick_i && state_q[c] != PollIdle) begin
        if (elapsed_q[c] == req_q[c].poll_timeout) begin
          expired_d[c] = 1'b1;
        end else begin
          elapsed_d[c] = elapsed_q[c] + 1'b1;
        end
      end

      // interval timer between reads
      if (state_q[c] == PollWaiting) begin
        if (pause_q[c] >= req_q[c].poll_interval) begin
          state_d[c] = PollDue;
        end else if (tick_i) begin
          pause_d[c] = pause_q[c] + 1'b1;
        end
      end

      if (start_valid_i && start_ctx_i == poll_t'(c)) begin
        state_d[c] = PollReading;
      end

      // read outcome
      if (ret_valid_i[c]) begin
        if (ret_code_i[c] == CplOk) begin
          value_d[c] = ret_value_i[c];
          seen_d[c]  = 1'b1;
          if ((ret_value_i[c] & req_q[c].mask) == (req_q[c].data & req_q[c].mask)) begin
            finish = 1'b1;
            code_d[c] = CplOk;
            has_data_d[c] = 1'b1;
          end else if (expired_q[c]) begin
            finish = 1'b1;
            code_d[c] = CplPollTimeout;
            has_data_d[c] = 1'b1;
          end else begin
            state_d[c] = PollWaiting;
            pause_d[c] = '0;
          end
        end else if (ret_code_i[c] == CplBusy && !expired_q[c]) begin
          // the node still holds an earlier access of the host, read again
          state_d[c] = PollWaiting;
          pause_d[c] = '0;
        end else if (ret_code_i[c] == CplBusy) begin
          finish = 1'b1;
          code_d[c] = CplPollTimeout;
          has_data_d[c] = seen_q[c];
        end else begin
          finish = 1'b1;
          code_d[c] = ret_code_i[c];
          has_data_d[c] = 1'b0;
        end
      end else if (refuse_valid_i && refuse_ctx_i == poll_t'(c)) begin
        finish = 1'b1;
        code_d[c] = refuse_code_i;
        has_data_d[c] = 1'b0;
      end else if (expired_q[c] && state_q[c] != PollIdle) begin
        // A read in flight is abandoned, and its tag goes to quarantine
        finish = 1'b1;
        code_d[c] = CplPollTimeout;
        has_data_d[c] = seen_q[c];
      end

      if (finish) begin
        state_d[c] = PollIdle;
        expired_d[c] = 1'b0;
        done_d[c] = 1'b1;
      end

      if (cpl_taken_i && cpl_ctx == poll_t'(c)) begin
        done_d[c] = 1'b0;
      end

      if (accept_valid_i && free_ctx == poll_t'(c)) begin
        state_d[c] = PollDue;
        req_d[c] = accept_req_i;
        elapsed_d[c] = '0;
        pause_d[c] = '0;
        expired_d[c] = 1'b0;
        seen_d[c] = 1'b0;
        value_d[c] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumPolls{PollIdle}};
      req_q <= '0;
      elapsed_q <= '0;
      pause_q <= '0;
      expired_q <= '0;
      done_q <= '0;
      code_q <= {NumPolls{CplOk}};
      has_data_q <= '0;
      seen_q <= '0;
      value_q <= '0;
    end else begin
      state_q <= state_d;
      req_q <= req_d;
      elapsed_q <= elapsed_d;
      pause_q <= pause_d;
      expired_q <= expired_d;
      done_q <= done_d;
      code_q <= code_d;
      has_data_q <= has_data_d;
      seen_q <= seen_d;
      value_q <= value_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The table drops any outcome of an abandoned read in the same cycle, so
  // the abandon is taken from registers alone.
  always_comb begin
    for (int c = 0; c < NumPolls; c++) begin
      due_o[c] = state_q[c] == PollDue && !expired_q[c];
      abandon_o[c] = expired_q[c] && state_q[c] == PollReading;
    end
  end

  assign ctx_o = req_q;

  always_comb begin
    host_active_o = '0;
    for (int c = 0; c < NumPolls; c++) begin
      if (state_q[c] != PollIdle) begin
        host_active_o[req_q[c].host] = 1'b1;
      end
    end
  end
  assign cpl_valid_o = cpl_found;

  always_comb begin
    cpl_o.host = req_q[cpl_ctx].host;
    cpl_o.ring = req_q[cpl_ctx].ring;
    cpl_o.ticket = req_q[cpl_ctx].ticket;
    cpl_o.code = code_q[cpl_ctx];
    cpl_o.has_data = has_data_q[cpl_ctx];
    cpl_o.data = has_data_q[cpl_ctx] ? value_q[cpl_ctx] : '0;
    cpl_node_o = req_q[cpl_ctx].node;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [NumPolls-1:0] reading_mask;

  always_comb begin
    for (int c = 0; c < NumPolls; c++) begin
      reading_mask[c] = state_q[c] == PollReading;
    end
  end

  `MPSN_ASSERT(a_accept_into_free, accept_valid_i |-> free_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_start_only_due, start_valid_i |-> due_o[start_ctx_i], clk_i, rst_ni)
  `MPSN_ASSERT(a_refuse_only_due, refuse_valid_i |-> due_o[refuse_ctx_i], clk_i, rst_ni)
  `MPSN_ASSERT(a_return_only_reading, (ret_valid_i & ~reading_mask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_taken_only_offered, cpl_taken_i |-> cpl_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_due_known, due_o, clk_i, rst_ni)

endmodule

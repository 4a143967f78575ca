// =============================================================================
// mpsn_recovery.sv : deadlines, quarantine, fail-fast and ring resync
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_recovery
  import mpsn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [   TimeW-1:0] attempt_time_i,
    input  logic         [         3:0] retry_limit_i,
    input  logic         [   TimeW-1:0] quarantine_time_i,
    input  logic         [         3:0] fail_limit_i,
    input  logic         [   TimeW-1:0] down_time_i,
    input  logic                        resync_i,
    input  logic         [NumNodes-1:0] failed_clear_i,
    input  delin_state_e                rx_state_i,
    output logic                        flush_o,
    input  logic                        flush_busy_i,
    input  logic                        alloc_valid_i,
    input  tag_t                        alloc_tag_i,
    input  logic                        end_valid_i,
    input  tag_t                        end_tag_i,
    input  logic                        end_quarantine_i,
    output logic                        deadline_valid_o,
    output tag_t                        deadline_tag_o,
    output logic                        deadline_last_o,
    output logic                        release_valid_o,
    output tag_t                        release_tag_o,
    input  logic                        result_valid_i,
    input  node_t                       result_node_i,
    input  logic                        result_timeout_i,
    output logic         [NumNodes-1:0] failed_o,
    output logic                        ring_up_o,
    output logic                        ring_down_o,
    output logic                        resync_o
);

  // One spare bit keeps every pending time within half the counter range
  localparam int unsigned ClockW = TimeW + 1;
  localparam int unsigned LeftW = 4;
  localparam int unsigned StrikeW = 4;
  localparam logic [StrikeW-1:0] StrikeMax = '1;
  localparam logic [TimeW-1:0] ElapsedMax = '1;
  localparam int unsigned HalfW = 12;
  localparam int unsigned UpperW = ClockW - HalfW;

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The ahead count runs one cycle before the clock, for the due check of
  // the scan read stage
  logic [ClockW-1:0] now_q;
  logic [ClockW-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q   <= '0;
      ahead_q <= ClockW'(1);
    end else begin
      now_q   <= now_q + ClockW'(1);
      ahead_q <= ahead_q + ClockW'(1);
    end
  end

  // ===========================================================================
  // Tag timers
  // ===========================================================================

  // Each tag holds the start and the length of its running period, and the
  // scan adds the two. An allocation or a quarantine stores the clock and the
  // configured time unchanged, so no adder sits between the configuration
  // registers and the timers.
  tag_state_e [NumTags-1:0]             state_q;
  logic       [NumTags-1:0]             last_raised_q;
  logic       [NumTags-1:0][ClockW-1:0] start_q;
  logic       [NumTags-1:0][ TimeW-1:0] period_q;
  logic       [NumTags-1:0][ LeftW-1:0] left_q;
  tag_t                                 scan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
    end else begin
      scan_q <= scan_q + tag_t'(1);
    end
  end

  // Scan stage one reads the tag, stage two compares and updates it. A read
  // whose tag is allocated or ended in the same cycle is dropped, and the
  // tag is seen again on the next turn.
  logic              pick_valid_q;
  tag_t              pick_q;
  logic              pick_waiting_q;
  logic              pick_quarantine_q;
  logic              pick_last_q;
  logic [ClockW-1:0] pick_start_q;
  logic [ TimeW-1:0] pick_period_q;
  logic              pick_due_q;
  logic [ClockW-1:0] scan_gap;
  logic              scan_touched;

  // The due check is made in the read stage against the clock of the
  // compare stage, which keeps the subtraction off the timer enables
  assign scan_gap = ahead_q - start_q[scan_q] - ClockW'(period_q[scan_q]);
  assign scan_touched = (alloc_valid_i && (alloc_tag_i == scan_q))
                     || (end_valid_i && (end_tag_i == scan_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q      <= 1'b0;
      pick_q            <= '0;
      pick_waiting_q    <= 1'b0;
      pick_quarantine_q <= 1'b0;
      pick_last_q       <= 1'b0;
      pick_start_q      <= '0;
      pick_period_q     <= '0;
      pick_due_q        <= 1'b0;
    end else begin
      pick_valid_q      <= !scan_touched;
      pick_q            <= scan_q;
      pick_waiting_q    <= (state_q[scan_q] == TagWaiting) && !last_raised_q[scan_q];
      pick_quarantine_q <= (state_q[scan_q] == TagQuarantine);
      pick_last_q       <= (left_q[scan_q] == '0);
      pick_start_q      <= start_q[scan_q];
      pick_period_q     <= period_q[scan_q];
      pick_due_q        <= !scan_gap[ClockW-1];
    end
  end

  logic [ClockW-1:0] pick_gap;
  logic              pick_touched;
  logic              fire_deadline;
  logic              fire_release;
  logic [ClockW-1:0] next_start;

  // A time is due once the clock has reached it
  assign pick_gap = now_q - pick_start_q - ClockW'(pick_period_q);
  assign pick_touched = (alloc_valid_i && (alloc_tag_i == pick_q))
                     || (end_valid_i && (end_tag_i == pick_q));

  assign fire_deadline = pick_valid_q && pick_waiting_q && pick_due_q && !pick_touched;
  assign fire_release = pick_valid_q && pick_quarantine_q && pick_due_q && !pick_touched;

  // The sum is split in halves with the upper half added for both carries,
  // so the adder stays short on the path into the tag timers
  function automatic logic [ClockW-1:0] split_add(logic [ClockW-1:0] base, logic [TimeW-1:0] span);
    logic [HalfW:0] low;
    logic [UpperW-1:0] high;
    logic [UpperW-1:0] high_carry;
    low = {1'b0, base[HalfW-1:0]} + {1'b0, span[HalfW-1:0]};
    high = base[ClockW-1:HalfW] + UpperW'(span[TimeW-1:HalfW]);
    high_carry = base[ClockW-1:HalfW] + UpperW'(span[TimeW-1:HalfW]) + UpperW'(1);
    return {low[HalfW] ? high_carry : high, low[HalfW-1:0]};
  endfunction

  // A retry starts where the attempt before it fell due
  assign next_start = split_add(pick_start_q, pick_period_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NumTags{TagFree}};
      last_raised_q <= '0;
      start_q       <= '0;
      period_q      <= '0;
      left_q        <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (alloc_valid_i && (alloc_tag_i == tag_t'(t))) begin
          state_q[t]       <= TagWaiting;
          last_raised_q[t] <= 1'b0;
          start_q[t]       <= now_q;
          period_q[t]      <= attempt_time_i;
          left_q[t]        <= retry_limit_i;
        end else if (end_valid_i && (end_tag_i == tag_t'(t))) begin
          if (end_quarantine_i) begin
            state_q[t]  <= TagQuarantine;
            start_q[t]  <= now_q;
            period_q[t] <= quarantine_time_i;
          end else begin
            state_q[t] <= TagFree;
          end
        end else if (fire_deadline && (pick_q == tag_t'(t))) begin
          if (pick_last_q) begin
            last_raised_q[t] <= 1'b1;
          end else begin
            left_q[t]  <= left_q[t] - LeftW'(1);
            start_q[t] <= next_start;
          end
        end else if (fire_release && (pick_q == tag_t'(t))) begin
          state_q[t] <= TagFree;
        end
      end
    end
  end

  logic deadline_valid_q;
  tag_t deadline_tag_q;
  logic deadline_last_q;
  logic release_valid_q;
  tag_t release_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deadline_valid_q <= 1'b0;
      deadline_tag_q   <= '0;
      deadline_last_q  <= 1'b0;
      release_valid_q  <= 1'b0;
      release_tag_q    <= '0;
    end else begin
      deadline_valid_q <= fire_deadline;
      release_valid_q  <= fire_release;
      deadline_tag_q   <= pick_q;
      release_tag_q    <= pick_q;
      deadline_last_q  <= fire_deadline && pick_last_q;
    end
  end

  assign deadline_valid_o = deadline_valid_q;
  assign deadline_tag_o   = deadline_tag_q;
  assign deadline_last_o  = deadline_last_q;
  assign release_valid_o  = release_valid_q;
  assign release_tag_o    = release_tag_q;

  // ===========================================================================
  // Fail-fast
  // ===========================================================================

  logic [NumNodes-1:0][StrikeW-1:0] strikes_q;
  logic [NumNodes-1:0]              failed_q;
  logic [ StrikeW-1:0]              strikes_next;

  assign strikes_next = (strikes_q[result_node_i] == StrikeMax) ? StrikeMax
                      : strikes_q[result_node_i] + StrikeW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strikes_q <= '0;
      failed_q  <= '0;
    end else begin
      for (int n = 0; n < NumNodes; n++) begin
        if (failed_clear_i[n]) begin
          strikes_q[n] <= '0;
          failed_q[n]  <= 1'b0;
        end else if (result_valid_i && (result_node_i == node_t'(n))) begin
          if (result_timeout_i) begin
            strikes_q[n] <= strikes_next;
            if ((fail_limit_i != '0) && (strikes_next >= fail_limit_i)) begin
              failed_q[n] <= 1'b1;
            end
          end else begin
            strikes_q[n] <= '0;
          end
        end
      end
    end
  end

  assign failed_o = failed_q;

  // ===========================================================================
  // Ring resynchronization
  // ===========================================================================

  typedef enum logic [1:0] {
    ResyncReset = 2'd0,
    ResyncStart = 2'd1,
    ResyncWait  = 2'd2,
    ResyncUp    = 2'd3
  } resync_state_e;

  resync_state_e             resync_q;
  resync_state_e             resync_d;
  logic                      down_q;
  logic                      down_d;
  logic          [TimeW-1:0] elapsed_q;
  logic          [TimeW-1:0] elapsed_d;
  logic                      rx_in_sync;

  assign rx_in_sync = (rx_state_i == DelinSync);

  always_comb begin
    resync_d  = resync_q;
    down_d    = down_q;
    elapsed_d = elapsed_q;
    case (resync_q)
      ResyncReset: begin
        resync_d = ResyncStart;
      end
      ResyncStart: begin
        resync_d  = ResyncWait;
        elapsed_d = TimeW'(1);
      end
      ResyncWait: begin
        if (elapsed_q != ElapsedMax) begin
          elapsed_d = elapsed_q + TimeW'(1);
        end
        if (resync_i) begin
          resync_d = ResyncStart;
        end else if (rx_in_sync && !flush_busy_i) begin
          resync_d = ResyncUp;
          down_d   = 1'b0;
        end else if (!rx_in_sync && (elapsed_q >= down_time_i)) begin
          down_d = 1'b1;
        end
      end
      ResyncUp: begin
        if (resync_i || !rx_in_sync) begin
          resync_d = ResyncStart;
        end
      end
      default: begin
        resync_d = ResyncStart;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q  <= ResyncReset;
      down_q    <= 1'b0;
      elapsed_q <= '0;
    end else begin
      resync_q  <= resync_d;
      down_q    <= down_d;
      elapsed_q <= elapsed_d;
    end
  end

  // ===========================================================================
  // Quarantine after reset
  // ===========================================================================

  // An answer to a packet sent before a controller reset can still be on the
  // ring, so no tag is allocated until a quarantine time has passed
  logic [TimeW-1:0] settle_q;
  logic             settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      settle_q  <= settle_q + TimeW'(1);
      settled_q <= settle_q >= quarantine_time_i;
    end
  end

  assign flush_o     = (resync_q == ResyncStart);
  assign ring_up_o   = (resync_q == ResyncUp) && settled_q;
  assign ring_down_o = down_q;
  assign resync_o    = (resync_q != ResyncUp);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_inputs_known, {alloc_valid_i, end_valid_i, result_valid_i, resync_i,
                                   flush_busy_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {deadline_valid_o, release_valid_o, flush_o, ring_up_o,
                                    ring_down_o}, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_alloc_free_tag,
      alloc_valid_i |-> (state_q[alloc_tag_i] == TagFree) || (end_valid_i && (end_tag_i == alloc_tag_i) && !end_quarantine_i),
      clk_i, rst_ni)
  `MPSN_ASSERT(a_end_waiting_tag, end_valid_i |-> state_q[end_tag_i] == TagWaiting, clk_i, rst_ni)
  `MPSN_ASSERT(a_deadline_waiting, deadline_valid_o |-> state_q[deadline_tag_o] == TagWaiting, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_release_once, release_valid_o |-> state_q[release_tag_o] == TagFree, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_event_per_cycle, !(deadline_valid_o && release_valid_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_flush_starts_busy, flush_o |=> flush_busy_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_up_not_down, ring_up_o |-> !ring_down_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_next_sum, next_start == pick_start_q + ClockW'(pick_period_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_ahead_of_clock, ahead_q == now_q + ClockW'(1), clk_i, rst_ni)
  `MPSN_ASSERT(a_due_of_clock, pick_valid_q |-> pick_due_q == !pick_gap[ClockW-1], clk_i, rst_ni)

endmodule

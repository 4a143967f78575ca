// =============================================================================
// mpsn_lsafe_events.sv : Events, interrupt, counters and first-fault record
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_events
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16,
    parameter int unsigned AdcW      = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Register writes, in the access cycle
    input logic [ NumEvents-1:0] events_clear_i,
    input logic [ NumLasers-1:0] fault_events_clear_i,
    input logic [ NumLasers-1:0] warn_events_clear_i,
    input logic                  irq_enable_write_i,
    input logic [NumIrqBits-1:0] irq_enable_i,
    input logic                  fault_count_clear_i,
    input logic                  warn_count_clear_i,
    input logic                  error_count_clear_i,
    input logic                  drop_count_clear_i,

    // Control unit
    input logic     [NumLasers-1:0] fault_enter_i,
    input globals_t                 global_rise_i,
    input logic                     warn_valid_i,
    input laser_t                   warn_laser_i,
    input logic                     first_valid_i,
    input logic                     first_global_i,
    input laser_t                   first_laser_i,
    input cause_e                   first_cause_i,
    input logic                     first_sample_valid_i,
    input logic     [     AdcW-1:0] first_sample_i,

    // Checker
    input logic error_sample_i,
    input logic drop_sample_i,

    // Register views
    output logic     [ NumEvents-1:0] events_o,
    output logic     [NumIrqBits-1:0] irq_enable_o,
    output logic     [NumIrqBits-1:0] irq_pending_o,
    output logic     [ NumLasers-1:0] fault_events_o,
    output logic     [ NumLasers-1:0] warn_events_o,
    output word_t                     first_fault_o,
    output word_t                     first_sample_o,
    output word_t                     first_time_o,
    output word_t                     timestamp_o,
    output counter_t                  fault_count_o,
    output counter_t                  warn_count_o,
    output counter_t                  error_count_o,
    output counter_t                  drop_count_o,

    output logic irq_o
);

  localparam int unsigned TreeDepth = $clog2(NumLasers);
  localparam int unsigned TreeLeaves = 1 << TreeDepth;
  localparam int unsigned EnterW = $clog2(NumLasers + 1);

  function automatic counter_t saturated(counter_t count, counter_t add);
    logic [CounterW:0] sum;
    sum = {1'b0, count} + {1'b0, add};
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // ===========================================================================
  // Timestamp
  // ===========================================================================

  // The candidate arrives two cycles after the cycle that ended with its
  // latching edge, so the record takes the count from two cycles back.
  stamp_t stamp_q;
  stamp_t stamp_last_q;
  stamp_t stamp_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q       <= '0;
      stamp_last_q  <= '0;
      stamp_prior_q <= '0;
    end else begin
      stamp_q       <= stamp_q + 1'b1;
      stamp_last_q  <= stamp_q;
      stamp_prior_q <= stamp_last_q;
    end
  end

  assign timestamp_o = stamp_q;

  // ===========================================================================
  // First-fault record
  // ===========================================================================

  logic                   record_valid_q;
  logic                   record_global_q;
  laser_t                 record_laser_q;
  cause_e                 record_cause_q;
  logic                   record_sample_valid_q;
  logic   [     AdcW-1:0] record_sample_q;
  stamp_t                 record_time_q;
  logic   [NumEvents-1:0] events_q;
  logic                   armed;
  logic                   capture;
  logic                   sample_kept;

  // Clearing FIRST re-arms the record at the edge of the write itself, so
  // a capture at that edge is kept and FIRST stays set.
  assign armed       = !events_q[EventFirst] || events_clear_i[EventFirst];
  assign capture     = first_valid_i && armed;
  assign sample_kept = first_sample_valid_i && !first_global_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q        <= 1'b0;
      record_global_q       <= 1'b0;
      record_laser_q        <= '0;
      record_cause_q        <= CauseOverPower;
      record_sample_valid_q <= 1'b0;
      record_sample_q       <= '0;
      record_time_q         <= '0;
    end else if (capture) begin
      record_valid_q        <= 1'b1;
      record_global_q       <= first_global_i;
      record_laser_q        <= first_global_i ? '0 : first_laser_i;
      record_cause_q        <= first_cause_i;
      record_sample_valid_q <= sample_kept;
      record_sample_q       <= sample_kept ? first_sample_i : '0;
      record_time_q         <= stamp_prior_q;
    end
  end

  always_comb begin
    first_fault_o             = '0;
    first_fault_o[LaserW-1:0] = record_laser_q;
    first_fault_o[8]          = record_global_q;
    first_fault_o[15:12]      = record_cause_q;
    first_fault_o[16]         = record_sample_valid_q;
    first_fault_o[31]         = record_valid_q;
    first_sample_o            = '0;
    first_sample_o[AdcW-1:0]  = record_sample_q;
  end

  assign first_time_o = record_time_q;

  // ===========================================================================
  // Events
  // ===========================================================================

  // A set in the cycle of a clearing write wins
  logic [NumLasers-1:0] fault_events_q;
  logic [NumLasers-1:0] warn_events_q;
  logic [NumLasers-1:0] warn_set;
  logic [NumEvents-1:0] events_set;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      warn_set[n] = warn_valid_i && (warn_laser_i == laser_t'(n));
    end
  end

  always_comb begin
    events_set                 = '0;
    events_set[EventInterlock] = global_rise_i.interlock;
    events_set[EventClock]     = global_rise_i.clock;
    events_set[EventRefClock]  = global_rise_i.ref_clock;
    events_set[EventFirst]     = capture;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q       <= '0;
      fault_events_q <= '0;
      warn_events_q  <= '0;
    end else begin
      events_q       <= (events_q & ~events_clear_i) | events_set;
      fault_events_q <= (fault_events_q & ~fault_events_clear_i) | fault_enter_i;
      warn_events_q  <= (warn_events_q & ~warn_events_clear_i) | warn_set;
    end
  end

  assign events_o       = events_q;
  assign fault_events_o = fault_events_q;
  assign warn_events_o  = warn_events_q;

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [NumIrqBits-1:0] irq_enable_q;
  logic [NumIrqBits-1:0] irq_pending;
  logic                  irq_q;

  always_comb begin
    irq_pending                = '0;
    irq_pending[NumEvents-1:0] = events_q & irq_enable_q[NumEvents-1:0];
    irq_pending[IrqFault]      = irq_enable_q[IrqFault] && (fault_events_q != '0);
    irq_pending[IrqWarn]       = irq_enable_q[IrqWarn] && (warn_events_q != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (irq_enable_write_i) begin
        irq_enable_q <= irq_enable_i;
      end
      irq_q <= (irq_pending != '0);
    end
  end

  assign irq_enable_o  = irq_enable_q;
  assign irq_pending_o = irq_pending;
  assign irq_o         = irq_q;

  // ===========================================================================
  // Lasers entering FAULT
  // ===========================================================================

  // Balanced adder tree registered once, so the count lands two edges after
  // the entry and the adders stay off the counter's own path.
  for (genvar level = 0; level <= TreeDepth; level++) begin : g_tree
    logic [EnterW-1:0] sums[TreeLeaves >> level];

    for (genvar n = 0; n < (TreeLeaves >> level); n++) begin : g_node
      if (level != 0) begin : g_sum
        assign sums[n] = g_tree[level-1].sums[2*n] + g_tree[level-1].sums[2*n+1];
      end else if (n < NumLasers) begin : g_leaf
        assign sums[n] = fault_enter_i[n] ? EnterW'(1) : '0;
      end else begin : g_pad
        assign sums[n] = '0;
      end
    end
  end

  logic [EnterW-1:0] enter_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enter_count_q <= '0;
    end else begin
      enter_count_q <= g_tree[TreeDepth].sums[0];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A clearing write drops the increment of its own cycle
  counter_t fault_count_q;
  counter_t warn_count_q;
  counter_t error_count_q;
  counter_t drop_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_count_q <= '0;
      warn_count_q  <= '0;
      error_count_q <= '0;
      drop_count_q  <= '0;
    end else begin
      if (fault_count_clear_i) begin
        fault_count_q <= '0;
      end else begin
        fault_count_q <= saturated(fault_count_q, CounterW'(enter_count_q));
      end
      if (warn_count_clear_i) begin
        warn_count_q <= '0;
      end else begin
        warn_count_q <= saturated(warn_count_q, CounterW'(warn_valid_i));
      end
      if (error_count_clear_i) begin
        error_count_q <= '0;
      end else begin
        error_count_q <= saturated(error_count_q, CounterW'(error_sample_i));
      end
      if (drop_count_clear_i) begin
        drop_count_q <= '0;
      end else begin
        drop_count_q <= saturated(drop_count_q, CounterW'(drop_sample_i));
      end
    end
  end

  assign fault_count_o = fault_count_q;
  assign warn_count_o  = warn_count_q;
  assign error_count_o = error_count_q;
  assign drop_count_o  = drop_count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)

  // Counters saturate and only a write lowers them
  `MPSN_ASSERT(a_fault_count_no_wrap,
               !fault_count_clear_i |=> fault_count_q >= $past(fault_count_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_warn_count_no_wrap, !warn_count_clear_i |=> warn_count_q >= $past(warn_count_q),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_error_count_no_wrap,
               !error_count_clear_i |=> error_count_q >= $past(error_count_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_drop_count_no_wrap, !drop_count_clear_i |=> drop_count_q >= $past(drop_count_q),
               clk_i, rst_ni)

  // Record and interrupt
  `MPSN_ASSERT(a_capture_sets_first, capture |=> events_q[EventFirst] && record_valid_q, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_record_held, !capture |=> $stable
                              ({record_valid_q, record_global_q, record_laser_q, record_cause_q,
                                record_sample_q, record_time_q}), clk_i, rst_ni)
  `MPSN_ASSERT(a_irq_follows, 1'b1 |=> irq_o == $past(irq_pending != '0), clk_i, rst_ni)
  `MPSN_ASSERT(a_warn_laser, warn_valid_i |-> 32'(warn_laser_i) < NumLasers, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_first_cause,
      first_valid_i |-> (first_cause_i <= CauseRefClock) && (first_global_i == (first_cause_i >= CauseInterlock)),
      clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_pulses_known, {fault_enter_i, global_rise_i, warn_valid_i, first_valid_i,
                                      error_sample_i, drop_sample_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)

endmodule

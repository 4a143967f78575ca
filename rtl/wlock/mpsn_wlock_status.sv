// =============================================================================
// mpsn_wlock_status.sv : Sticky events, lock outputs and interrupt
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_status
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wb_valid_i,
    input  chan_t                     wb_chan_i,
    input  events_t                   wb_events_i,
    input  logic                      wb_locked_i,
    input  logic                      clear_valid_i,
    input  chan_t                     clear_chan_i,
    input  events_t                   clear_bits_i,
    input  events_t                   event_mask_i,
    input  logic    [NumChannels-1:0] irq_enable_i,
    output events_t                   events_o     [NumChannels],
    output logic    [NumChannels-1:0] pending_o,
    output logic    [NumChannels-1:0] locked_o,
    output logic                      irq_o
);

  // ===========================================================================
  // Events and lock state
  // ===========================================================================

  // A bit set at write-back in the cycle of a clearing write stays set
  events_t                   events_q [NumChannels];
  events_t                   events_d [NumChannels];
  logic    [NumChannels-1:0] locked_q;
  logic    [NumChannels-1:0] locked_d;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      events_d[c] = events_q[c];
      locked_d[c] = locked_q[c];
      if (clear_valid_i && (clear_chan_i == chan_t'(c))) begin
        events_d[c] = events_d[c] & ~clear_bits_i;
      end
      if (wb_valid_i && (wb_chan_i == chan_t'(c))) begin
        events_d[c] = events_d[c] | wb_events_i;
        locked_d[c] = wb_locked_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumChannels; c++) begin
        events_q[c] <= '0;
      end
      locked_q <= '0;
    end else begin
      events_q <= events_d;
      locked_q <= locked_d;
    end
  end

  assign events_o = events_q;
  assign locked_o = locked_q;

  // ===========================================================================
  // Pending vector and interrupt
  // ===========================================================================

  logic irq_q;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      pending_o[c] = |(events_q[c] & event_mask_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(pending_o & irq_enable_i);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_channels, NumChannels >= 1 && NumChannels <= MaxChannels)

  `MPSN_ASSERT_KNOWN(a_wb_valid_known, wb_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_wb_known, wb_valid_i ? {wb_chan_i, wb_events_i, wb_locked_i} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_clear_valid_known, clear_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_clear_known, clear_valid_i ? {clear_chan_i, clear_bits_i} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)

  `MPSN_ASSERT(a_wb_channel, wb_valid_i |-> 32'(wb_chan_i) < NumChannels, clk_i, rst_ni)
  `MPSN_ASSERT(a_clear_channel, clear_valid_i |-> 32'(clear_chan_i) < NumChannels, clk_i, rst_ni)
  `MPSN_ASSERT(a_irq_follows, 1'b1 |=> irq_o == $past(|(pending_o & irq_enable_i)), clk_i, rst_ni)

  for (genvar c = 0; c < NumChannels; c++) begin : g_check
    `MPSN_ASSERT(a_set_wins,
                 wb_valid_i && wb_chan_i == chan_t'(c) |=> (events_q[c] & $past(
                     wb_events_i
                 )) == $past(
                     wb_events_i
                 ),
                 clk_i, rst_ni)
  end

endmodule

// =============================================================================
// mpsn_engine_queue.sv : host ring queue with admission window
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_queue
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_valid_i,
    input  host_req_t                  push_i,
    output logic                       push_ready_o,
    output logic      [WindowSize-1:0] win_valid_o,
    output host_req_t [WindowSize-1:0] win_o,
    input  logic                       pop_i,
    input  pos_t                       pop_pos_i
);

  localparam logic [LevelW-1:0] Full = LevelW'(QueueDepth);

  host_req_t [QueueDepth-1:0] entry_q;
  host_req_t [QueueDepth-1:0] entry_d;
  host_req_t [  QueueDepth:0] entry_in;
  logic      [    LevelW-1:0] level_q;
  logic      [    LevelW-1:0] level_d;
  logic                       push;
  logic                       active_q;

  // The flag holds ready low through reset and its first cycle after
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign push_ready_o = active_q && (level_q != Full);
  assign push         = push_valid_i && push_ready_o;

  // ===========================================================================
  // Append and removal
  // ===========================================================================

  // A new entry is placed above the held ones first, and the removal then
  // moves every entry above the popped position down by one. The place of
  // the new entry thus does not wait for the late pop.
  always_comb begin
    entry_in = {host_req_t'('0), entry_q};
    for (int i = 0; i < QueueDepth; i++) begin
      if (push && level_q == LevelW'(i)) begin
        entry_in[i] = push_i;
      end
    end
    for (int i = 0; i < QueueDepth; i++) begin
      entry_d[i] = (pop_i && i >= int'(pop_pos_i)) ? entry_in[i+1] : entry_in[i];
    end
    level_d = level_q + LevelW'(push) - LevelW'(pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      level_q <= '0;
    end else begin
      entry_q <= entry_d;
      level_q <= level_d;
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  always_comb begin
    for (int p = 0; p < WindowSize; p++) begin
      win_valid_o[p] = (level_q > LevelW'(p));
      win_o[p] = entry_q[p];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_level_in_range, level_q <= Full, clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_in_window, pop_i |-> win_valid_o[pop_pos_i], clk_i, rst_ni)
  `MPSN_ASSERT(a_push_held_until_taken,
               push_valid_i && !push_ready_o |=> push_valid_i && $stable(push_i), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_ready_known, push_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_push_known, push_valid_i, clk_i, rst_ni)

endmodule

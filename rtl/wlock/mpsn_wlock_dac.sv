// =============================================================================
// mpsn_wlock_dac.sv : Heater code table and DAC port
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_dac
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    wr_valid_i,
    input  chan_t                   wr_chan_i,
    input  code_t                   wr_code_i,
    output logic                    dac_valid_o,
    input  logic                    dac_ready_i,
    output chan_t                   dac_chan_o,
    output code_t                   dac_code_o,
    output logic  [NumChannels-1:0] busy_o,
    output logic                    waiting_o
);

  localparam chan_t LastChan = ChanW'(NumChannels - 1);

  // ===========================================================================
  // Code table
  // ===========================================================================

  // A code is read only while its pending bit is set, so the codes need no
  // reset
  code_t                   code_q    [NumChannels];
  logic  [NumChannels-1:0] pending_q;
  logic  [NumChannels-1:0] written;
  logic  [NumChannels-1:0] taken;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      written[c] = wr_valid_i && (wr_chan_i == ChanW'(c));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (written[c]) begin
        code_q[c] <= wr_code_i;
      end
    end
  end

  // A write in the cycle that its channel is taken leaves the new code
  // pending behind the one taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= written | (pending_q & ~taken);
    end
  end

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================

  // Channels above the one last taken come first, then the search wraps to
  // channel 0. Both searches run side by side on the masked and the whole
  // pending vector, each a prefix OR of log depth.
  logic  [NumChannels-1:0] after_q;
  logic  [NumChannels-1:0] upper;
  logic  [NumChannels-1:0] pick;
  logic                    any_pending;
  logic                    take;
  logic                    port_valid_q;
  logic                    port_load;
  logic                    skid_valid_q;
  chan_t                   pick_chan;
  code_t                   pick_code;

  // Bit c of the result is set when any bit below c is set
  function automatic logic [NumChannels-1:0] lower_set(logic [NumChannels-1:0] bits);
    logic [NumChannels-1:0] spread;
    spread = NumChannels'({bits, 1'b0});
    for (int span = 1; span < NumChannels; span *= 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  assign upper       = pending_q & after_q;
  assign pick        = (upper != '0) ? (upper & ~lower_set(upper)) : (pending_q & ~lower_set(pending_q));
  assign any_pending = pending_q != '0;

  // The table gives up a code whenever the skid register is free, so the
  // pick and the pending clears see registers only
  assign take  = !skid_valid_q && any_pending;
  assign taken = skid_valid_q ? '0 : pick;

  always_comb begin
    pick_chan = '0;
    pick_code = '0;
    for (int c = 0; c < NumChannels; c++) begin
      pick_chan = pick_chan | (pick[c] ? ChanW'(c) : '0);
      pick_code = pick_code | (pick[c] ? code_q[c] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (take) begin
      after_q <= lower_set(pick);
    end
  end

  // ===========================================================================
  // DAC port
  // ===========================================================================

  // The skid register fills only behind a waiting port register, and
  // dac_ready_i only enables the pair
  chan_t port_chan_q;
  code_t port_code_q;
  chan_t skid_chan_q;
  code_t skid_code_q;

  assign port_load = !port_valid_q || dac_ready_i;

  // Port register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
    end else if (port_load) begin
      port_valid_q <= skid_valid_q || any_pending;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_chan_q <= '0;
      port_code_q <= '0;
    end else if (port_load && skid_valid_q) begin
      port_chan_q <= skid_chan_q;
      port_code_q <= skid_code_q;
    end else if (port_load && any_pending) begin
      port_chan_q <= pick_chan;
      port_code_q <= pick_code;
    end
  end

  // Skid register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (!port_load) begin
      skid_valid_q <= skid_valid_q || any_pending;
    end else begin
      skid_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_chan_q <= '0;
      skid_code_q <= '0;
    end else if (take) begin
      skid_chan_q <= pick_chan;
      skid_code_q <= pick_code;
    end
  end

  assign dac_valid_o = port_valid_q;
  assign dac_chan_o  = port_chan_q;
  assign dac_code_o  = port_code_q;
  assign waiting_o   = port_valid_q && !dac_ready_i;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      busy_o[c] = pending_q[c] || (port_valid_q && (port_chan_q == ChanW'(c))) ||
                  (skid_valid_q && (skid_chan_q == ChanW'(c)));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_channels, (NumChannels >= 1) && (NumChannels <= MaxChannels))

  `MPSN_ASSERT_KNOWN(a_inputs_known, {wr_valid_i, dac_ready_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_write_known, wr_valid_i ? {wr_chan_i, wr_code_i} : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_port_known, dac_valid_o ? {dac_chan_o, dac_code_o} : '0, clk_i, rst_ni)

  `MPSN_ASSERT(a_pick_one, $onehot0(pick) && ((pick != '0) == any_pending), clk_i, rst_ni)
  `MPSN_ASSERT(a_pick_pending, (pick & ~pending_q) == '0, clk_i, rst_ni)
  if (NumChannels < MaxChannels) begin : g_range
    `MPSN_ASSERT(a_port_range, dac_valid_o |-> dac_chan_o <= LastChan, clk_i, rst_ni)
    `MPSN_ASSERT(a_write_range, wr_valid_i |-> wr_chan_i <= LastChan, clk_i, rst_ni)
  end

  // Port handshake
  `MPSN_ASSERT(a_valid_held, waiting_o |=> dac_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_data_stable, waiting_o |=> $stable({dac_chan_o, dac_code_o}), clk_i, rst_ni)
  `MPSN_ASSERT(a_skid_behind_port, skid_valid_q |-> port_valid_q, clk_i, rst_ni)

  // An idle port takes a pending code at once, and a transfer is followed
  // by the next code while one is pending or in the skid register
  `MPSN_ASSERT(a_idle_loads, !dac_valid_o && any_pending |=> dac_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_back_to_back, dac_valid_o && dac_ready_i && (skid_valid_q || any_pending) |=>
               dac_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Codes taken from the table and not yet transferred
  logic [1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + 2'(take) - 2'(dac_valid_o && dac_ready_i);
    end
  end

  `MPSN_ASSERT(a_in_flight, (in_flight_q <= 2'd2) &&
               (in_flight_q == 2'(port_valid_q) + 2'(skid_valid_q)), clk_i, rst_ni)
`endif

endmodule

// =============================================================================
// mpsn_lsafe_trip.sv : Trip line and interlock pulse catchers
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_trip #(
    parameter int unsigned NumLasers = 16
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [NumLasers-1:0] trip_ni,
    input  logic                 interlock_ok_i,
    input  logic [NumLasers-1:0] trip_clear_i,
    input  logic                 interlock_clear_i,
    output logic [NumLasers-1:0] trip_caught_o,
    output logic                 interlock_caught_o,
    output logic [NumLasers-1:0] trip_seen_o,
    output logic                 interlock_seen_o
);

  // ===========================================================================
  // Trip lines
  // ===========================================================================

  for (genvar laser = 0; laser < NumLasers; laser++) begin : g_trip
    mpsn_cdc_catch #(
        .Stages(2)
    ) u_catch (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .set_ni  (trip_ni[laser]),
        .clear_i (trip_clear_i[laser]),
        .caught_o(trip_caught_o[laser]),
        .seen_o  (trip_seen_o[laser])
    );
  end

  // ===========================================================================
  // Interlock
  // ===========================================================================

  // The interlock is high while closed, so the port itself is the set
  mpsn_cdc_catch #(
      .Stages(2)
  ) u_interlock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .set_ni  (interlock_ok_i),
      .clear_i (interlock_clear_i),
      .caught_o(interlock_caught_o),
      .seen_o  (interlock_seen_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= 64)

  `MPSN_ASSERT_KNOWN(a_clear_known, {trip_clear_i, interlock_clear_i}, clk_i, rst_ni)
  `MPSN_ASSERT(a_trip_clear_seen, (trip_clear_i & ~trip_seen_o) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_interlock_clear_seen, interlock_clear_i |-> interlock_seen_o, clk_i, rst_ni)

endmodule

// =============================================================================
// mpsn_cover_lsafe_trip.sv : Cover points of the trip line catchers
// =============================================================================

module mpsn_cover_lsafe_trip #(
    parameter int unsigned NumLasers = 16
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NumLasers-1:0] trip_n,
    input logic [NumLasers-1:0] caught
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Pulse widths
  // ===========================================================================

  // The clock period and each pulse width are taken from the simulation
  // time of the edges, because a pulse shorter than a period may fall
  // between two clock edges and never be sampled.
  realtime              edge_time;
  realtime              period;
  realtime              fall_time [NumLasers];
  logic [NumLasers-1:0] trip_last;
  int unsigned          shorts;
  int unsigned          shorts_q;

  initial begin
    edge_time = 0.0;
    period    = 0.0;
    trip_last = '1;
    shorts    = 0;
    for (int n = 0; n < NumLasers; n++) begin
      fall_time[n] = 0.0;
    end
  end

  always @(posedge clk_i) begin
    period    <= $realtime - edge_time;
    edge_time <= $realtime;
  end

  // A short pulse counts when its catcher is still set as the line rises
  always @(trip_n) begin
    for (int n = 0; n < NumLasers; n++) begin
      if (trip_last[n] && !trip_n[n]) begin
        fall_time[n] = $realtime;
      end
      if (!trip_last[n] && trip_n[n] && caught[n] && period > 0.0 &&
          ($realtime - fall_time[n]) < period) begin
        shorts++;
      end
    end
    trip_last = trip_n;
  end

  always @(posedge clk_i) begin
    shorts_q <= shorts;
  end

  c_lsafe_trip_sub_period :
  cover property (shorts != shorts_q);

endmodule

bind mpsn_lsafe_trip mpsn_cover_lsafe_trip #(
    .NumLasers(NumLasers)
) u_cover_lsafe_trip (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .trip_n(trip_ni),
    .caught(trip_caught_o)
);

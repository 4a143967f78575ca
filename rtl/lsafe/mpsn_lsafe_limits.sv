// =============================================================================
// mpsn_lsafe_limits.sv : Laser limit store with parity scan
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_limits
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers = 16,
    parameter int unsigned AdcW      = 12
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   write_i,
    input  laser_t                 write_laser_i,
    input  limit_e                 write_sel_i,
    input  logic   [     AdcW-1:0] write_value_i,
    input  logic                   inject_i,
    input  laser_t                 inject_laser_i,
    input  limit_e                 inject_sel_i,
    input  laser_t                 check_laser_i,
    output logic   [     AdcW-1:0] check_limits_o[NumLimits],
    input  laser_t                 host_laser_i,
    output logic   [     AdcW-1:0] host_limits_o [NumLimits],
    output logic   [NumLasers-1:0] limits_ok_o,
    output logic   [NumLasers-1:0] parity_bad_o
);

  localparam laser_t LastLaser = laser_t'(NumLasers - 1);

  // Even parity, so a limit and its parity bit XOR to zero
  typedef struct packed {
    logic [AdcW-1:0] value;
    logic            parity;
  } entry_t;

  typedef entry_t entries_t[NumLimits];

  localparam entry_t EntryReset = '{value: '1, parity: ^{AdcW{1'b1}}};

  function automatic logic in_range(laser_t laser);
    return 32'(laser) < NumLasers;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  entry_t store_q[NumLasers][NumLimits];
  entry_t store_d[NumLasers][NumLimits];

  always_comb begin
    store_d = store_q;
    for (int n = 0; n < NumLasers; n++) begin
      for (int k = 0; k < NumLimits; k++) begin
        if (write_i && write_laser_i == laser_t'(n) && write_sel_i == limit_e'(k)) begin
          store_d[n][k].value  = write_value_i;
          store_d[n][k].parity = ^write_value_i;
        end
        if (inject_i && inject_laser_i == laser_t'(n) && inject_sel_i == limit_e'(k)) begin
          store_d[n][k].parity = ~store_d[n][k].parity;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        for (int k = 0; k < NumLimits; k++) begin
          store_q[n][k] <= EntryReset;
        end
      end
    end else begin
      store_q <= store_d;
    end
  end

  // ===========================================================================
  // Parity scan and write check
  // ===========================================================================

  laser_t scan_q;
  laser_t scan_d;
  logic   recheck_q;
  laser_t recheck_laser_q;

  assign scan_d = (scan_q == LastLaser) ? '0 : scan_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q          <= '0;
      recheck_q       <= 1'b0;
      recheck_laser_q <= '0;
    end else begin
      scan_q    <= scan_d;
      recheck_q <= write_i;
      if (write_i) begin
        recheck_laser_q <= write_laser_i;
      end
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  // Each port is an AND-OR mux on a decoded laser number, so a number at or
  // above NumLasers reads zero
  logic     [NumLasers-1:0] check_pick;
  logic     [NumLasers-1:0] host_pick;
  logic     [NumLasers-1:0] scan_pick;
  logic     [NumLasers-1:0] recheck_pick;
  entries_t                 check_entries;
  entries_t                 host_entries;
  entries_t                 scan_entries;
  entries_t                 recheck_entries;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      check_pick[n]   = check_laser_i == laser_t'(n);
      host_pick[n]    = host_laser_i == laser_t'(n);
      scan_pick[n]    = scan_q == laser_t'(n);
      recheck_pick[n] = recheck_q && recheck_laser_q == laser_t'(n);
    end
  end

  always_comb begin
    for (int k = 0; k < NumLimits; k++) begin
      check_entries[k]   = '0;
      host_entries[k]    = '0;
      scan_entries[k]    = '0;
      recheck_entries[k] = '0;
      for (int n = 0; n < NumLasers; n++) begin
        check_entries[k] |= store_q[n][k] & {$bits(entry_t) {check_pick[n]}};
        host_entries[k] |= store_q[n][k] & {$bits(entry_t) {host_pick[n]}};
        scan_entries[k] |= store_q[n][k] & {$bits(entry_t) {scan_pick[n]}};
        recheck_entries[k] |= store_q[n][k] & {$bits(entry_t) {recheck_pick[n]}};
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumLimits; k++) begin
      check_limits_o[k] = check_entries[k].value;
      host_limits_o[k]  = host_entries[k].value;
    end
  end

  function automatic logic consistent(entries_t entries);
    return (entries[LimitLow].value < entries[LimitWarn].value)
        && (entries[LimitWarn].value <= entries[LimitTrip].value);
  endfunction

  function automatic logic parity_failing(entries_t entries);
    logic failing;
    failing = 1'b0;
    for (int k = 0; k < NumLimits; k++) begin
      failing |= ^entries[k];
    end
    return failing;
  endfunction

  // ===========================================================================
  // Laser flags
  // ===========================================================================

  // The scan registers its laser's flags at the edge that ends its read and
  // applies them at the next edge. A write check one edge after a write uses
  // the limits as they stand and wins over a scan of the same laser, whose
  // read may predate the write.
  logic                   scanned_q;
  laser_t                 scanned_laser_q;
  logic                   scanned_ok_q;
  logic                   scanned_bad_q;
  logic   [NumLasers-1:0] scanned_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanned_q       <= 1'b0;
      scanned_laser_q <= '0;
      scanned_ok_q    <= 1'b0;
      scanned_bad_q   <= 1'b0;
    end else begin
      scanned_q       <= 1'b1;
      scanned_laser_q <= scan_q;
      scanned_ok_q    <= consistent(scan_entries);
      scanned_bad_q   <= parity_failing(scan_entries);
    end
  end

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      scanned_pick[n] = scanned_q && scanned_laser_q == laser_t'(n);
    end
  end

  logic [NumLasers-1:0] limits_ok_q;
  logic [NumLasers-1:0] limits_ok_d;
  logic [NumLasers-1:0] parity_bad_q;
  logic [NumLasers-1:0] parity_bad_d;

  always_comb begin
    limits_ok_d  = limits_ok_q;
    parity_bad_d = parity_bad_q;
    for (int n = 0; n < NumLasers; n++) begin
      if (scanned_pick[n]) begin
        limits_ok_d[n]  = scanned_ok_q;
        parity_bad_d[n] = scanned_bad_q;
      end
      if (recheck_pick[n]) begin
        limits_ok_d[n]  = consistent(recheck_entries);
        parity_bad_d[n] = parity_failing(recheck_entries);
      end
    end
  end

  // The reset limits are equal, so they read as not consistent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limits_ok_q  <= '0;
      parity_bad_q <= '0;
    end else begin
      limits_ok_q  <= limits_ok_d;
      parity_bad_q <= parity_bad_d;
    end
  end

  assign limits_ok_o  = limits_ok_q;
  assign parity_bad_o = parity_bad_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)

`ifndef SYNTHESIS
  // Limits whose parity bit an odd number of INJECT commands flipped since their last write
  logic [NumLimits-1:0] flipped_q[NumLasers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumLasers; n++) begin
        flipped_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NumLasers; n++) begin
        for (int k = 0; k < NumLimits; k++) begin
          if (write_i && write_laser_i == laser_t'(n) && write_sel_i == limit_e'(k)) begin
            flipped_q[n][k] <= 1'b0;
          end
          if (inject_i && inject_laser_i == laser_t'(n) && inject_sel_i == limit_e'(k)) begin
            flipped_q[n][k] <= ~flipped_q[n][k];
          end
        end
      end
    end
  end

  // Flags of every laser as its stored limits stand, and as registered
  logic [NumLasers-1:0][1:0] flags_now;
  logic [NumLasers-1:0][1:0] flags_out;
  logic [NumLasers-1:0]      visited;

  always_comb begin
    for (int n = 0; n < NumLasers; n++) begin
      flags_now[n] = {parity_failing(store_q[n]), consistent(store_q[n])};
      flags_out[n] = {parity_bad_q[n], limits_ok_q[n]};
    end
  end

  assign visited = scanned_pick | recheck_pick;
`endif

  `MPSN_ASSERT_KNOWN(a_write_known, write_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_inject_known, inject_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_write_fields_known,
                     write_i ? {write_laser_i, write_sel_i, write_value_i} : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_inject_fields_known, inject_i ? {inject_laser_i, inject_sel_i} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_flags_known, {limits_ok_o, parity_bad_o}, clk_i, rst_ni)

  `MPSN_ASSERT(a_write_in_range, write_i |-> in_range(write_laser_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_inject_in_range, inject_i |-> in_range(inject_laser_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_one_access, !(write_i && inject_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_scan_in_range, in_range(scan_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_recheck_in_range, recheck_q |-> in_range(recheck_laser_q), clk_i, rst_ni)

  for (genvar n = 0; n < NumLasers; n++) begin : g_check
    for (genvar k = 0; k < NumLimits; k++) begin : g_limit
      `MPSN_ASSERT(a_parity_after_write,
                   write_i && write_laser_i == laser_t'(n) && write_sel_i == limit_e'(k) |=>
                   !(^store_q[n][k]),
                   clk_i, rst_ni)
      `MPSN_ASSERT(a_parity_unless_injected, (^store_q[n][k]) == flipped_q[n][k], clk_i, rst_ni)
    end
    `MPSN_ASSERT(a_flags_rechecked, recheck_pick[n] |=> flags_out[n] == $past(flags_now[n]), clk_i,
                 rst_ni)
    `MPSN_ASSERT(a_flags_scanned,
                 scanned_pick[n] && !recheck_pick[n] |=> flags_out[n] == $past(flags_now[n], 2),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_flags_held, !visited[n] |=> $stable(flags_out[n]), clk_i, rst_ni)
  end

endmodule

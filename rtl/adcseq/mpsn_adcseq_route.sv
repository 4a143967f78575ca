// =============================================================================
// mpsn_adcseq_route.sv : Route entries with parity and read ports
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_route
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned NumLasers   = 16,
    parameter int unsigned MuxW        = 5
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         wr_i,
    input  src_t         wr_src_i,
    input  route_t       wr_data_i,
    input  logic         wr_flip_i,
    input  chan_t        lock_chan_i,
    output route_entry_t lock_entry_o,
    input  kind_e        scan_kind_i,
    input  laser_t       scan_laser_i,
    output route_entry_t scan_entry_o,
    input  src_t         host_src_i,
    output route_entry_t host_entry_o
);

  localparam int unsigned SrcNumW = SrcW - 2;
  localparam int unsigned Slots = 1 << SrcNumW;
  localparam mux_t MuxMask = mux_t'((1 << MuxW) - 1);

  // ===========================================================================
  // Entry written
  // ===========================================================================

  src_kind_e                  wr_kind;
  logic         [SrcNumW-1:0] wr_number;
  route_entry_t               wr_entry;

  assign wr_kind   = src_kind_e'(wr_src_i[SrcW-1:SrcNumW]);
  assign wr_number = wr_src_i[SrcNumW-1:0];

  always_comb begin
    wr_entry           = '0;
    wr_entry.route     = wr_data_i;
    wr_entry.route.mux = wr_data_i.mux & MuxMask;
    wr_entry.parity    = (^wr_entry.route) ^ wr_flip_i;
  end

  // ===========================================================================
  // Entries of the present sources
  // ===========================================================================

  // Absent sources read as zero from padded views, so no read passes the
  // end of an entry array
  route_entry_t lock_view   [Slots];
  route_entry_t power_view  [Slots];
  route_entry_t current_view[Slots];

  for (genvar c = 0; c < Slots; c++) begin : g_lock
    if (c < NumChannels) begin : g_entry
      route_entry_t entry_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          entry_q <= '0;
        end else if (wr_i && (wr_kind == SrcLock) && (wr_number == SrcNumW'(c))) begin
          entry_q <= wr_entry;
        end
      end

      assign lock_view[c] = entry_q;
    end else begin : g_absent
      assign lock_view[c] = '0;
    end
  end

  for (genvar l = 0; l < Slots; l++) begin : g_laser
    if (l < NumLasers) begin : g_entry
      route_entry_t power_q;
      route_entry_t current_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          power_q   <= '0;
          current_q <= '0;
        end else if (wr_i && (wr_number == SrcNumW'(l))) begin
          if (wr_kind == SrcPower) begin
            power_q <= wr_entry;
          end
          if (wr_kind == SrcCurrent) begin
            current_q <= wr_entry;
          end
        end
      end

      assign power_view[l]   = power_q;
      assign current_view[l] = current_q;
    end else begin : g_absent
      assign power_view[l]   = '0;
      assign current_view[l] = '0;
    end
  end

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic [SrcNumW-1:0] host_number;

  assign host_number = host_src_i[SrcNumW-1:0];
  assign lock_entry_o = lock_view[lock_chan_i];
  assign scan_entry_o = (scan_kind_i == KindCurrent) ? current_view[scan_laser_i] :
      power_view[scan_laser_i];

  always_comb begin
    case (src_kind_e'(host_src_i[SrcW-1:SrcNumW]))
      SrcLock:    host_entry_o = lock_view[host_number];
      SrcPower:   host_entry_o = power_view[host_number];
      SrcCurrent: host_entry_o = current_view[host_number];
      default:    host_entry_o = '0;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_mux_width, MuxW >= 1 && MuxW <= MaxMuxW)
  `MPSN_ASSERT_INIT(c_source_width, SrcNumW == ChanW && SrcNumW == LaserW)

  logic wr_present;
  assign wr_present = (wr_kind == SrcLock) ? (32'(wr_number) < NumChannels) :
      (wr_kind != SrcSpare) && (32'(wr_number) < NumLasers);

  `MPSN_ASSERT(a_write_present, wr_i |-> wr_present, clk_i, rst_ni)
  `MPSN_ASSERT(a_lock_mux_width, (lock_entry_o.route.mux & ~MuxMask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_scan_mux_width, (scan_entry_o.route.mux & ~MuxMask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_mux_width, (host_entry_o.route.mux & ~MuxMask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_absent_zero, 32'(lock_chan_i) >= NumChannels |-> lock_entry_o == '0, clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_write_known, wr_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_write_fields_known, wr_i ? {wr_src_i, wr_data_i, wr_flip_i} : '0, clk_i,
                     rst_ni)

endmodule

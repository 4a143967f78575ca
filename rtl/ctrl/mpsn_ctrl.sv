// =============================================================================
// mpsn_ctrl.sv : Marengo-PSN controller top
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_ctrl
  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
#(
    parameter bit TapEnable   = 1'b1,
    parameter bit SeqEnable   = 1'b1,
    parameter bit BcastEnable = 1'b1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [        31:0] paddr_i,
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  word_t                pwdata_i,
    input  logic  [         3:0] pstrb_i,
    input  logic  [         2:0] pprot_i,
    output word_t                prdata_o,
    output logic                 pready_o,
    output logic                 pslverr_o,
    input  logic                 tck_i,
    input  logic                 trst_ni,
    input  logic                 tms_i,
    input  logic                 tdi_i,
    output logic                 tdo_o,
    output logic                 tdo_en_o,
    output byte_t [NumRings-1:0] ring_tx_data_o,
    input  byte_t [NumRings-1:0] ring_rx_data_i,
    output logic                 irq_o
);

  localparam bit TapPresent = TapEnable;
  localparam bit SeqPresent = SeqEnable;

  // ===========================================================================
  // Core reset
  // ===========================================================================

  logic rst_n;

  mpsn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // APB slave
  // ===========================================================================

  csr_index_t                              csr_addr;
  logic                                    csr_write;
  word_t                                   csr_wdata;
  logic                                    csr_read;
  word_t                                   csr_rdata;
  logic       [NumHosts-1:0]               host_req_valid;
  host_req_t  [NumHosts-1:0]               host_req;
  logic       [NumHosts-1:0]               host_req_ready;
  logic       [NumHosts-1:0][NumRings-1:0] host_ring_ready;
  logic       [NumHosts-1:0]               host_cpl_valid;
  host_cpl_t  [NumHosts-1:0]               host_cpl;
  logic       [NumHosts-1:0]               host_cpl_ready;

  mpsn_apb_slave u_apb_slave (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .paddr_i    (paddr_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .csr_addr_o (csr_addr),
      .csr_write_o(csr_write),
      .csr_wdata_o(csr_wdata),
      .csr_read_o (csr_read),
      .csr_rdata_i(csr_rdata),
      .req_valid_o(host_req_valid[HostApb]),
      .req_o      (host_req[HostApb]),
      .req_ready_i(host_ring_ready[HostApb]),
      .cpl_valid_i(host_cpl_valid[HostApb]),
      .cpl_i      (host_cpl[HostApb]),
      .cpl_ready_o(host_cpl_ready[HostApb])
  );

  // ===========================================================================
  // TAP
  // ===========================================================================

  logic                tap_host_reset;
  logic [NumHosts-1:0] host_reset;

  if (TapEnable) begin : g_tap
    mpsn_tap u_tap (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .tck_i       (tck_i),
        .trst_ni     (trst_ni),
        .tms_i       (tms_i),
        .tdi_i       (tdi_i),
        .tdo_o       (tdo_o),
        .tdo_en_o    (tdo_en_o),
        .req_valid_o (host_req_valid[HostTap]),
        .req_o       (host_req[HostTap]),
        .req_ready_i (host_ring_ready[HostTap]),
        .cpl_valid_i (host_cpl_valid[HostTap]),
        .cpl_i       (host_cpl[HostTap]),
        .cpl_ready_o (host_cpl_ready[HostTap]),
        .host_reset_o(tap_host_reset)
    );
  end else begin : g_no_tap
    logic unused_jtag;

    assign unused_jtag             = ^{tck_i, trst_ni, tms_i, tdi_i};
    assign tdo_o                   = 1'b0;
    assign tdo_en_o                = 1'b0;
    assign host_req_valid[HostTap] = 1'b0;
    assign host_req[HostTap]       = '0;
    assign host_cpl_ready[HostTap] = 1'b1;
    assign tap_host_reset          = 1'b0;

    `MPSN_ASSERT(a_no_tap_completion, !host_cpl_valid[HostTap], clk_i, rst_ni)
  end

  // The APB port is reset with the core, so only the TAP resets alone
  always_comb begin
    host_reset          = '0;
    host_reset[HostTap] = tap_host_reset;
  end

  // APB protection and the per-host ready of the router have nothing behind
  // them until the sequencer is built.
  logic unused_inputs;

  assign unused_inputs = ^{pprot_i, host_req_ready, SeqEnable};

  // ===========================================================================
  // Command-list sequencer
  // ===========================================================================

  word_t seq_rdata;
  logic  seq_done;

  if (SeqEnable) begin : g_seq
    mpsn_seq u_seq (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .csr_addr_i (csr_addr),
        .csr_write_i(csr_write),
        .csr_wdata_i(csr_wdata),
        .csr_read_i (csr_read),
        .csr_rdata_o(seq_rdata),
        .req_valid_o(host_req_valid[HostSeq]),
        .req_o      (host_req[HostSeq]),
        .req_ready_i(host_req_ready[HostSeq]),
        .cpl_valid_i(host_cpl_valid[HostSeq]),
        .cpl_i      (host_cpl[HostSeq]),
        .cpl_ready_o(host_cpl_ready[HostSeq]),
        .done_o     (seq_done)
    );
  end else begin : g_no_seq
    assign seq_rdata               = '0;
    assign seq_done                = 1'b0;
    assign host_req_valid[HostSeq] = 1'b0;
    assign host_req[HostSeq]       = '0;
    assign host_cpl_ready[HostSeq] = 1'b1;

    `MPSN_ASSERT(a_no_seq_completion, !host_cpl_valid[HostSeq], clk_i, rst_ni)
  end

  // ===========================================================================
  // Registers and timebase
  // ===========================================================================

  ring_status_t [NumRings-1:0]               ring_status;
  ring_events_t [NumRings-1:0]               ring_events;
  ring_cfg_t    [NumRings-1:0]               ring_cfg;
  logic         [NumRings-1:0]               resync;
  logic         [NumRings-1:0][NumNodes-1:0] failed_clear;
  logic         [TickDivW-1:0]               tick_div;
  logic                                      tick;
  logic                                      fault_pop;
  word_t                                     fault_head;
  logic                                      fault_overflow_read;
  counter_t                                  fault_overflow;
  logic                                      fault_written;
  logic                                      fault_lost;

  mpsn_csr #(
      .TapPresent  (TapPresent),
      .SeqPresent  (SeqPresent),
      .BcastPresent(BcastEnable)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .csr_addr_i    (csr_addr),
      .csr_write_i   (csr_write),
      .csr_wdata_i   (csr_wdata),
      .csr_read_i    (csr_read),
      .csr_rdata_o   (csr_rdata),
      .ring_status_i (ring_status),
      .ring_events_i (ring_events),
      .ring_cfg_o    (ring_cfg),
      .resync_o      (resync),
      .failed_clear_o(failed_clear),
      .tick_div_o    (tick_div),
      .irq_o         (irq_o),
      .seq_rdata_i   (seq_rdata),
      .seq_done_i    (seq_done),
      .fault_pop_o   (fault_pop),
      .fault_head_i  (fault_head),
      .lost_read_o   (fault_overflow_read),
      .lost_count_i  (fault_overflow),
      .record_irq_i  (fault_written),
      .lost_irq_i    (fault_lost)
  );

  mpsn_timebase u_timebase (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .tick_div_i(tick_div),
      .tick_o    (tick)
  );

  // ===========================================================================
  // Host router
  // ===========================================================================

  logic      [NumRings-1:0][NumHosts-1:0] ring_req_valid;
  host_req_t [NumRings-1:0][NumHosts-1:0] ring_req;
  logic      [NumRings-1:0][NumHosts-1:0] ring_req_ready;
  logic      [NumRings-1:0]               ring_cpl_valid;
  host_cpl_t [NumRings-1:0]               ring_cpl;
  logic      [NumRings-1:0]               ring_cpl_ready;

  mpsn_host_router u_host_router (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .host_req_valid_i (host_req_valid),
      .host_req_i       (host_req),
      .host_req_ready_o (host_req_ready),
      .host_ring_ready_o(host_ring_ready),
      .ring_req_valid_o (ring_req_valid),
      .ring_req_o       (ring_req),
      .ring_req_ready_i (ring_req_ready),
      .ring_cpl_valid_i (ring_cpl_valid),
      .ring_cpl_i       (ring_cpl),
      .ring_cpl_ready_o (ring_cpl_ready),
      .host_cpl_valid_o (host_cpl_valid),
      .host_cpl_o       (host_cpl),
      .host_cpl_ready_i (host_cpl_ready)
  );

  // ===========================================================================
  // Ring controllers
  // ===========================================================================

  mpsn_fault_pkg::ring_fault_t [NumRings-1:0] ring_fault;

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    mpsn_ring_ctrl #(
        .BcastEnable(BcastEnable)
    ) u_ring_ctrl (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_i         (ring_cfg[r]),
        .tick_i        (tick),
        .resync_i      (resync[r]),
        .failed_clear_i(failed_clear[r]),
        .host_reset_i  (host_reset),
        .req_valid_i   (ring_req_valid[r]),
        .req_i         (ring_req[r]),
        .req_ready_o   (ring_req_ready[r]),
        .cpl_valid_o   (ring_cpl_valid[r]),
        .cpl_o         (ring_cpl[r]),
        .cpl_ready_i   (ring_cpl_ready[r]),
        .status_o      (ring_status[r]),
        .events_o      (ring_events[r]),
        .fault_o       (ring_fault[r]),
        .tx_data_o     (ring_tx_data_o[r]),
        .rx_data_i     (ring_rx_data_i[r])
    );
  end

  // ===========================================================================
  // Error log
  // ===========================================================================

  mpsn_error_log u_error_log (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .fault_i        (ring_fault),
      .pop_i          (fault_pop),
      .head_o         (fault_head),
      .overflow_read_i(fault_overflow_read),
      .overflow_o     (fault_overflow),
      .written_o      (fault_written),
      .lost_o         (fault_lost)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Checked from the second edge of a reset, because a simulation that starts
  // from a random state with the reset already low gives the asynchronous
  // reset no edge to act on. The tracker is simulation-only.
`ifndef SYNTHESIS
  logic reset_held_q;

  initial reset_held_q = 1'b0;

  always @(posedge clk_i) begin
    reset_held_q <= !rst_ni;
  end

  `MPSN_ASSERT(a_ready_low_in_reset, !rst_ni && reset_held_q |-> !pready_o, clk_i, 1'b1)
`endif
  `MPSN_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_tx_known, ring_tx_data_o, clk_i, rst_ni)

endmodule

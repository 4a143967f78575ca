// =============================================================================
// mpsn_wlock.sv : Wavelength-lock controller top
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned AdcW        = 12
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [   ApbAddrW-1:0] paddr_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  word_t                      pwdata_i,
    input  logic     [            3:0] pstrb_i,
    input  logic     [            2:0] pprot_i,
    output word_t                      prdata_o,
    output logic                       pready_o,
    output logic                       pslverr_o,
    output logic                       adc_req_valid_o,
    input  logic                       adc_req_ready_i,
    output chan_t                      adc_req_chan_o,
    output adc_tag_t                   adc_req_tag_o,
    input  logic                       adc_rsp_valid_i,
    input  adc_tag_t                   adc_rsp_tag_i,
    input  logic     [       AdcW-1:0] adc_rsp_data_i,
    input  logic                       adc_rsp_error_i,
    output logic                       dac_valid_o,
    input  logic                       dac_ready_i,
    output chan_t                      dac_chan_o,
    output code_t                      dac_code_o,
    input  logic                       hold_i,
    output logic     [NumChannels-1:0] locked_o,
    output logic                       irq_o
);

  // ===========================================================================
  // Reset and hold synchronizers
  // ===========================================================================

  logic rst_n;
  logic hold;

  mpsn_rst_sync #(
      .Stages(2)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_hold_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (hold_i),
      .q_o   (hold)
  );

  // ===========================================================================
  // Unit signals
  // ===========================================================================

  // Registers
  logic                           run;
  logic         [      SlotW-1:0] slot_cycles;
  logic         [   TimeoutW-1:0] adc_timeout;
  profile_t     [NumProfiles-1:0] profiles;
  logic                           host_valid;
  host_op_t                       host_op;
  logic                           ev_clear_valid;
  chan_t                          ev_clear_chan;
  events_t                        ev_clear_bits;
  logic         [NumChannels-1:0] irq_enable;
  events_t                        irq_event_mask;

  // Scheduler
  logic                           ev_valid;
  event_t                         ev;
  sched_count_t                   counts;

  // Engine
  logic                           ev_ready;
  logic                           host_ready;
  logic                           host_done;
  word_t                          host_rdata;
  logic                           init_done;
  logic         [NumChannels-1:0] inflight;
  logic                           cmd_admit;
  chan_t                          cmd_chan;
  logic                           wb_valid;
  chan_t                          wb_chan;
  class_e                         wb_class;
  logic                           wb_token_release;
  logic                           wb_code_valid;
  code_t                          wb_code;
  events_t                        wb_events;
  logic                           wb_locked;

  // Code table
  logic         [NumChannels-1:0] dac_busy;
  logic                           dac_waiting;

  // Status
  events_t                        events           [NumChannels];
  logic         [NumChannels-1:0] pending;

  // ===========================================================================
  // Register block
  // ===========================================================================

  mpsn_wlock_regs #(
      .NumChannels(NumChannels),
      .AdcW       (AdcW)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .run_o           (run),
      .slot_cycles_o   (slot_cycles),
      .adc_timeout_o   (adc_timeout),
      .profiles_o      (profiles),
      .host_valid_o    (host_valid),
      .host_op_o       (host_op),
      .host_ready_i    (host_ready),
      .host_done_i     (host_done),
      .host_rdata_i    (host_rdata),
      .init_done_i     (init_done),
      .counts_i        (counts),
      .hold_i          (hold),
      .dac_waiting_i   (dac_waiting),
      .ev_clear_valid_o(ev_clear_valid),
      .ev_clear_chan_o (ev_clear_chan),
      .ev_clear_bits_o (ev_clear_bits),
      .events_i        (events),
      .pending_i       (pending),
      .locked_i        (locked_o),
      .irq_enable_o    (irq_enable),
      .irq_event_mask_o(irq_event_mask)
  );

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  mpsn_wlock_sched #(
      .NumChannels(NumChannels),
      .AdcW       (AdcW)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .run_i             (run),
      .slot_cycles_i     (slot_cycles),
      .adc_timeout_i     (adc_timeout),
      .hold_i            (hold),
      .adc_req_valid_o   (adc_req_valid_o),
      .adc_req_ready_i   (adc_req_ready_i),
      .adc_req_chan_o    (adc_req_chan_o),
      .adc_req_tag_o     (adc_req_tag_o),
      .adc_rsp_valid_i   (adc_rsp_valid_i),
      .adc_rsp_tag_i     (adc_rsp_tag_i),
      .adc_rsp_data_i    (adc_rsp_data_i),
      .adc_rsp_error_i   (adc_rsp_error_i),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .ev_ready_i        (ev_ready),
      .inflight_i        (inflight),
      .cmd_admit_i       (cmd_admit),
      .cmd_chan_i        (cmd_chan),
      .wb_valid_i        (wb_valid),
      .wb_chan_i         (wb_chan),
      .wb_class_i        (wb_class),
      .wb_token_release_i(wb_token_release),
      .dac_busy_i        (dac_busy),
      .counts_o          (counts)
  );

  // ===========================================================================
  // Engine
  // ===========================================================================

  mpsn_wlock_engine #(
      .NumChannels(NumChannels)
  ) u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_ready_o        (ev_ready),
      .host_valid_i      (host_valid),
      .host_op_i         (host_op),
      .host_ready_o      (host_ready),
      .host_done_o       (host_done),
      .host_rdata_o      (host_rdata),
      .profiles_i        (profiles),
      .init_done_o       (init_done),
      .inflight_o        (inflight),
      .cmd_admit_o       (cmd_admit),
      .cmd_chan_o        (cmd_chan),
      .wb_valid_o        (wb_valid),
      .wb_chan_o         (wb_chan),
      .wb_class_o        (wb_class),
      .wb_token_release_o(wb_token_release),
      .wb_code_valid_o   (wb_code_valid),
      .wb_code_o         (wb_code),
      .wb_events_o       (wb_events),
      .wb_locked_o       (wb_locked)
  );

  // ===========================================================================
  // Code table
  // ===========================================================================

  mpsn_wlock_dac #(
      .NumChannels(NumChannels)
  ) u_dac (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .wr_valid_i (wb_code_valid),
      .wr_chan_i  (wb_chan),
      .wr_code_i  (wb_code),
      .dac_valid_o(dac_valid_o),
      .dac_ready_i(dac_ready_i),
      .dac_chan_o (dac_chan_o),
      .dac_code_o (dac_code_o),
      .busy_o     (dac_busy),
      .waiting_o  (dac_waiting)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  mpsn_wlock_status #(
      .NumChannels(NumChannels)
  ) u_status (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .wb_valid_i   (wb_valid),
      .wb_chan_i    (wb_chan),
      .wb_events_i  (wb_events),
      .wb_locked_i  (wb_locked),
      .clear_valid_i(ev_clear_valid),
      .clear_chan_i (ev_clear_chan),
      .clear_bits_i (ev_clear_bits),
      .event_mask_i (irq_event_mask),
      .irq_enable_i (irq_enable),
      .events_o     (events),
      .pending_o    (pending),
      .locked_o     (locked_o),
      .irq_o        (irq_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)

  `MPSN_ASSERT_KNOWN(a_apb_known, {pready_o, pslverr_o}, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_adc_req_known, adc_req_valid_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_dac_known, dac_valid_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_irq_known, {irq_o, locked_o}, clk_i, rst_n)
  `MPSN_ASSERT(a_adc_req_held, adc_req_valid_o && !adc_req_ready_i |=> adc_req_valid_o && $stable
                               ({adc_req_chan_o, adc_req_tag_o}), clk_i, rst_n)
  `MPSN_ASSERT(a_dac_held, dac_valid_o && !dac_ready_i |=> dac_valid_o && $stable
                           ({dac_chan_o, dac_code_o}), clk_i, rst_n)
  `MPSN_ASSERT(a_adc_req_channel, adc_req_valid_o |-> 32'(adc_req_chan_o) < NumChannels, clk_i,
               rst_n)
  `MPSN_ASSERT(a_dac_channel, dac_valid_o |-> 32'(dac_chan_o) < NumChannels, clk_i, rst_n)
  `MPSN_ASSERT(a_tag_channel,
               adc_req_valid_o |-> adc_req_tag_o[TagW-1:CountTagW] == adc_req_chan_o, clk_i, rst_n)

endmodule

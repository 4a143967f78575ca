// =============================================================================
// mpsn_adcseq.sv : Monitor-converter sequencer top
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 4,
    parameter int unsigned MuxW        = 5,
    parameter int unsigned NumChannels = 32,
    parameter int unsigned NumLasers   = 16,
    parameter int unsigned AdcW        = 12,
    parameter int unsigned LockDepth   = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic     [       ApbAddrW-1:0]   paddr_i,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  word_t                            pwdata_i,
    input  logic     [                3:0]   pstrb_i,
    input  logic     [                2:0]   pprot_i,
    output word_t                            prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    input  logic                             lock_req_valid_i,
    output logic                             lock_req_ready_o,
    input  chan_t                            lock_req_chan_i,
    input  tag_t                             lock_req_tag_i,
    output logic                             lock_rsp_valid_o,
    output tag_t                             lock_rsp_tag_o,
    output logic     [           AdcW-1:0]   lock_rsp_data_o,
    output logic                             lock_rsp_error_o,
    output logic                             safe_valid_o,
    output laser_t                           safe_laser_o,
    output logic                             safe_kind_o,
    output logic     [           AdcW-1:0]   safe_data_o,
    output logic                             safe_error_o,
    output logic     [        NumConv-1:0][MuxW-1:0] conv_sel_o,
    output logic     [        NumConv-1:0]   conv_start_o,
    output logic     [        NumConv-1:0]   conv_abort_o,
    input  logic     [        NumConv-1:0]   conv_eoc_i,
    input  logic     [        NumConv-1:0][AdcW-1:0] conv_data_i,
    output logic                             irq_o
);

  localparam int unsigned NumSources = NumConv + 2;
  localparam int unsigned LockSource = NumConv;
  localparam int unsigned ScanSource = NumConv + 1;

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================

  logic rst_n;

  mpsn_rst_sync #(
      .Stages(3)
  ) u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Unit signals
  // ===========================================================================

  // Registers
  logic                    run;
  logic                    scan_run;
  scan_len_t               scan_length;
  period_t                 scan_period;
  cycles_t                 settle;
  cycles_t                 conv_min      [NumConv];
  cycles_t                 conv_max      [NumConv];
  fail_t                   fail_limit;
  share_t                  lock_share;
  logic      [NumConv-1:0] restart;
  logic                    route_wr;
  src_t                    route_wr_src;
  route_t                  route_wr_data;
  logic                    route_wr_flip;
  src_t                    route_host_src;
  route_entry_t            route_host_entry;
  logic                    list_wr;
  scan_idx_t               list_wr_index;
  scan_entry_t             list_wr_data;
  scan_idx_t               list_rd_index;
  scan_entry_t             list_rd_data;
  logic                    cal_host_rd;
  logic                    cal_host_wr;
  logic      [SrcW-1:0]    cal_host_index;
  cal_t                    cal_host_wdata;
  logic                    cal_host_flip;
  logic                    cal_host_rd_valid;
  cal_entry_t              cal_host_rd_data;
  logic                    cal_init;

  // Route table
  chan_t                   route_lock_chan;
  route_entry_t            route_lock_entry;
  kind_e                   route_scan_kind;
  laser_t                  route_scan_laser;
  route_entry_t            route_scan_entry;

  // Lock intake
  logic      [NumConv-1:0] lock_job_valid;
  job_t                    lock_job      [NumConv];
  logic      [NumConv-1:0] lock_job_pop;
  logic                    lock_parity;
  logic                    lock_idle;

  // Scan
  logic      [NumConv-1:0] slot_valid;
  job_t                    slot_job      [NumConv];
  logic      [NumConv-1:0] slot_pop;
  logic                    scan_overrun;
  logic                    scan_parity;
  logic                    scan_active;
  logic                    scan_idle;

  // Converter controllers and error registers, in pick order
  logic      [NumSources-1:0] result_valid;
  result_t                    result      [NumSources];
  logic      [NumSources-1:0] result_pop;
  logic      [   NumConv-1:0] conv_timeout;
  logic      [   NumConv-1:0] conv_spurious;
  logic      [   NumConv-1:0] conv_failed_enter;
  logic      [   NumConv-1:0] conv_failed;
  logic      [   NumConv-1:0] conv_busy;

  // Result pipeline
  logic                    cal_parity;
  logic                    cal_clamp;
  logic                    cal_lock_error;
  logic                    cal_scan_error;
  logic                    cal_idle;

  logic                    idle;

  assign idle = lock_idle && scan_idle && cal_idle && (conv_busy == '0);

  // ===========================================================================
  // Register block
  // ===========================================================================

  mpsn_adcseq_regs #(
      .NumConv    (NumConv),
      .MuxW       (MuxW),
      .NumChannels(NumChannels),
      .NumLasers  (NumLasers),
      .AdcW       (AdcW),
      .LockDepth  (LockDepth)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .run_o              (run),
      .scan_run_o         (scan_run),
      .scan_length_o      (scan_length),
      .scan_period_o      (scan_period),
      .settle_o           (settle),
      .conv_min_o         (conv_min),
      .conv_max_o         (conv_max),
      .fail_limit_o       (fail_limit),
      .lock_share_o       (lock_share),
      .restart_o          (restart),
      .route_wr_o         (route_wr),
      .route_wr_src_o     (route_wr_src),
      .route_wr_data_o    (route_wr_data),
      .route_wr_flip_o    (route_wr_flip),
      .route_rd_src_o     (route_host_src),
      .route_rd_entry_i   (route_host_entry),
      .list_wr_o          (list_wr),
      .list_wr_index_o    (list_wr_index),
      .list_wr_data_o     (list_wr_data),
      .list_rd_index_o    (list_rd_index),
      .list_rd_data_i     (list_rd_data),
      .cal_rd_o           (cal_host_rd),
      .cal_wr_o           (cal_host_wr),
      .cal_index_o        (cal_host_index),
      .cal_wdata_o        (cal_host_wdata),
      .cal_flip_o         (cal_host_flip),
      .cal_rd_valid_i     (cal_host_rd_valid),
      .cal_rd_data_i      (cal_host_rd_data),
      .cal_init_i         (cal_init),
      .idle_i             (idle),
      .scan_active_i      (scan_active),
      .conv_busy_i        (conv_busy),
      .conv_failed_i      (conv_failed),
      .conv_timeout_i     (conv_timeout),
      .conv_spurious_i    (conv_spurious),
      .conv_failed_enter_i(conv_failed_enter),
      .overrun_i          (scan_overrun),
      .lock_parity_i      (lock_parity),
      .scan_parity_i      (scan_parity),
      .cal_parity_i       (cal_parity),
      .lock_error_i       (cal_lock_error),
      .scan_error_i       (cal_scan_error),
      .clamp_i            (cal_clamp),
      .irq_o              (irq_o)
  );

  // ===========================================================================
  // Route table
  // ===========================================================================

  mpsn_adcseq_route #(
      .NumChannels(NumChannels),
      .NumLasers  (NumLasers),
      .MuxW       (MuxW)
  ) u_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .wr_i        (route_wr),
      .wr_src_i    (route_wr_src),
      .wr_data_i   (route_wr_data),
      .wr_flip_i   (route_wr_flip),
      .lock_chan_i (route_lock_chan),
      .lock_entry_o(route_lock_entry),
      .scan_kind_i (route_scan_kind),
      .scan_laser_i(route_scan_laser),
      .scan_entry_o(route_scan_entry),
      .host_src_i  (route_host_src),
      .host_entry_o(route_host_entry)
  );

  // ===========================================================================
  // Lock intake
  // ===========================================================================

  mpsn_adcseq_lock #(
      .NumConv    (NumConv),
      .NumChannels(NumChannels),
      .LockDepth  (LockDepth)
  ) u_lock (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .run_i        (run),
      .req_valid_i  (lock_req_valid_i),
      .req_ready_o  (lock_req_ready_o),
      .req_chan_i   (lock_req_chan_i),
      .req_tag_i    (lock_req_tag_i),
      .route_chan_o (route_lock_chan),
      .route_entry_i(route_lock_entry),
      .job_valid_o  (lock_job_valid),
      .job_o        (lock_job),
      .job_pop_i    (lock_job_pop),
      .err_valid_o  (result_valid[LockSource]),
      .err_o        (result[LockSource]),
      .err_pop_i    (result_pop[LockSource]),
      .parity_o     (lock_parity),
      .idle_o       (lock_idle)
  );

  // ===========================================================================
  // Scan
  // ===========================================================================

  mpsn_adcseq_scan #(
      .NumConv  (NumConv),
      .NumLasers(NumLasers)
  ) u_scan (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .run_i          (run),
      .scan_run_i     (scan_run),
      .length_i       (scan_length),
      .period_i       (scan_period),
      .list_wr_i      (list_wr),
      .list_wr_index_i(list_wr_index),
      .list_wr_data_i (list_wr_data),
      .list_rd_index_i(list_rd_index),
      .list_rd_data_o (list_rd_data),
      .route_change_i (route_wr),
      .route_kind_o   (route_scan_kind),
      .route_laser_o  (route_scan_laser),
      .route_entry_i  (route_scan_entry),
      .slot_valid_o   (slot_valid),
      .slot_job_o     (slot_job),
      .slot_pop_i     (slot_pop),
      .err_valid_o    (result_valid[ScanSource]),
      .err_o          (result[ScanSource]),
      .err_pop_i      (result_pop[ScanSource]),
      .overrun_o      (scan_overrun),
      .parity_o       (scan_parity),
      .active_o       (scan_active),
      .idle_o         (scan_idle)
  );

  // ===========================================================================
  // Converter controllers
  // ===========================================================================

  for (genvar k = 0; k < NumConv; k++) begin : g_conv
    mpsn_adcseq_conv #(
        .MuxW(MuxW),
        .AdcW(AdcW)
    ) u_conv (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .settle_i      (settle),
        .conv_min_i    (conv_min[k]),
        .conv_max_i    (conv_max[k]),
        .fail_limit_i  (fail_limit),
        .lock_share_i  (lock_share),
        .restart_i     (restart[k]),
        .safe_valid_i  (slot_valid[k]),
        .safe_job_i    (slot_job[k]),
        .safe_pop_o    (slot_pop[k]),
        .lock_valid_i  (lock_job_valid[k]),
        .lock_job_i    (lock_job[k]),
        .lock_pop_o    (lock_job_pop[k]),
        .sel_o         (conv_sel_o[k]),
        .start_o       (conv_start_o[k]),
        .abort_o       (conv_abort_o[k]),
        .eoc_i         (conv_eoc_i[k]),
        .data_i        (conv_data_i[k]),
        .res_valid_o   (result_valid[k]),
        .res_o         (result[k]),
        .res_pop_i     (result_pop[k]),
        .timeout_o     (conv_timeout[k]),
        .spurious_o    (conv_spurious[k]),
        .failed_enter_o(conv_failed_enter[k]),
        .failed_o      (conv_failed[k]),
        .busy_o        (conv_busy[k])
    );
  end

  // ===========================================================================
  // Result pipeline
  // ===========================================================================

  mpsn_adcseq_cal #(
      .NumConv(NumConv),
      .AdcW   (AdcW)
  ) u_cal (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .res_valid_i      (result_valid),
      .res_i            (result),
      .res_pop_o        (result_pop),
      .host_rd_i        (cal_host_rd),
      .host_wr_i        (cal_host_wr),
      .host_index_i     (cal_host_index),
      .host_wdata_i     (cal_host_wdata),
      .host_flip_i      (cal_host_flip),
      .host_rd_valid_o  (cal_host_rd_valid),
      .host_rd_data_o   (cal_host_rd_data),
      .init_o           (cal_init),
      .lock_rsp_valid_o (lock_rsp_valid_o),
      .lock_rsp_tag_o   (lock_rsp_tag_o),
      .lock_rsp_data_o  (lock_rsp_data_o),
      .lock_rsp_error_o (lock_rsp_error_o),
      .safe_valid_o     (safe_valid_o),
      .safe_laser_o     (safe_laser_o),
      .safe_kind_o      (safe_kind_o),
      .safe_data_o      (safe_data_o),
      .safe_error_o     (safe_error_o),
      .parity_o         (cal_parity),
      .clamp_o          (cal_clamp),
      .lock_error_o     (cal_lock_error),
      .scan_error_o     (cal_scan_error),
      .idle_o           (cal_idle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_conv, NumConv >= 1 && NumConv <= MaxConv)
  `MPSN_ASSERT_INIT(c_mux_width, MuxW >= 1 && MuxW <= MaxMuxW)
  `MPSN_ASSERT_INIT(c_num_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)
  `MPSN_ASSERT_INIT(c_lock_depth, LockDepth >= 2 && LockDepth <= 64)

  `MPSN_ASSERT_KNOWN(a_lock_ready_known, lock_req_ready_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_rsp_valid_known, lock_rsp_valid_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_safe_valid_known, safe_valid_o, clk_i, rst_n)
  `MPSN_ASSERT_KNOWN(a_conv_control_known, {conv_start_o, conv_abort_o}, clk_i, rst_n)
  `MPSN_ASSERT(a_one_port_a_cycle, !(lock_rsp_valid_o && safe_valid_o), clk_i, rst_n)
  `MPSN_ASSERT(a_no_ready_in_reset, !rst_n |-> !lock_req_ready_o, clk_i, 1'b1)

endmodule

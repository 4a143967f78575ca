// =============================================================================
// mpsn_cover_adcseq_regs.sv : Cover points of the sequencer registers
// =============================================================================

module mpsn_cover_adcseq_regs
  import mpsn_adcseq_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 access,
    input logic                 pready,
    input logic                 pslverr,
    input logic                 capture,
    input logic                 write,
    input logic                 run,
    input logic                 scan_run,
    input logic                 err_unaligned,
    input logic                 err_unmapped,
    input logic                 err_absent_conv,
    input logic                 err_absent_route,
    input logic                 err_read_only,
    input logic                 err_strobe,
    input logic                 err_running,
    input logic                 err_scan,
    input logic                 err_length,
    input logic                 err_init_cal,
    input logic                 err_init_run,
    input logic                 refused,
    input logic                 config_write,
    input logic                 length_write,
    input logic                 cal_rd,
    input logic                 cal_rd_valid,
    input logic                 route_wr,
    input logic                 route_flip,
    input logic                 cal_wr,
    input logic                 cal_flip,
    input logic                 restart,
    input logic                 irq,
    input logic                 count_saturated,
    input logic                 count_clear_cause,
    input logic                 count_causes_added,
    input logic [NumEvents-1:0] events_set,
    input logic [NumEvents-1:0] events_clear
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  localparam int unsigned WaitW = 4;

  logic             up_q;
  logic [WaitW-1:0] cal_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q       <= 1'b0;
      cal_wait_q <= '0;
    end else begin
      up_q <= 1'b1;
      if (!cal_rd) begin
        cal_wait_q <= '0;
      end else if (cal_wait_q != '1) begin
        cal_wait_q <= cal_wait_q + 1'b1;
      end
    end
  end

  // Each refusal reason of the register map, at the capture that decides it
  c_adcseq_err_unaligned :
  cover property (capture && err_unaligned);
  c_adcseq_err_unmapped :
  cover property (capture && err_unmapped && !err_unaligned);
  c_adcseq_err_absent_conv :
  cover property (capture && err_absent_conv && !err_unaligned);
  c_adcseq_err_absent_route :
  cover property (capture && err_absent_route && !err_unaligned);
  c_adcseq_err_read_only :
  cover property (capture && err_read_only && !err_strobe);
  c_adcseq_err_strobe :
  cover property (capture && err_strobe && !err_unmapped && !err_read_only);
  c_adcseq_err_running :
  cover property (capture && err_running && !err_strobe);
  c_adcseq_err_scan_running :
  cover property (capture && err_scan && !err_strobe);
  c_adcseq_err_scan_length :
  cover property (capture && err_length && !err_scan && !err_strobe);
  c_adcseq_err_init_cal :
  cover property (capture && err_init_cal && !err_unaligned);
  c_adcseq_err_init_run :
  cover property (capture && err_init_run && !err_strobe);

  // Configuration refused while running and accepted while stopped
  c_adcseq_config_refused_run :
  cover property (capture && write && config_write && run && err_running && !err_strobe);
  c_adcseq_config_written :
  cover property (capture && write && config_write && !refused);
  c_adcseq_length_scan_stopped :
  cover property (capture && length_write && run && !scan_run && !refused);

  // Calibration reads
  c_adcseq_cal_read_waits :
  cover property (cal_rd && cal_rd_valid && cal_wait_q > WaitW'(1));
  c_adcseq_cal_read_answered :
  cover property (access && pready && !write && !pslverr && $past(cal_rd_valid));

  // Writes with the parity inverted, and restarts
  c_adcseq_route_flip_write :
  cover property (route_wr && route_flip);
  c_adcseq_cal_flip_write :
  cover property (cal_wr && cal_flip);
  c_adcseq_regs_conv_restart :
  cover property (restart);

  // Events, interrupt and counters
  c_adcseq_event_set_and_clear :
  cover property ((events_set & events_clear) != '0);
  c_adcseq_irq_raised :
  cover property (irq && !$past(irq));
  c_adcseq_counter_saturated :
  cover property (count_saturated);
  c_adcseq_counter_clear_cause :
  cover property (count_clear_cause);
  c_adcseq_counter_causes_added :
  cover property (count_causes_added);

  // An access whose setup phase fell in reset
  c_adcseq_setup_in_reset :
  cover property (up_q && access && pready && $past(!up_q));

endmodule

module mpsn_cover_adcseq_route
  import mpsn_adcseq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic mux_masked,
    input logic lock_parity_bad,
    input logic scan_parity_bad
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A write with MUX bits at or above MuxW
  c_adcseq_route_mux_masked :
  cover property (mux_masked);

  // An entry with bad parity on the lock and scan ports
  c_adcseq_route_lock_parity_bad :
  cover property (lock_parity_bad);
  c_adcseq_route_scan_parity_bad :
  cover property (scan_parity_bad);

endmodule

bind mpsn_adcseq_regs mpsn_cover_adcseq_regs u_cover_adcseq_regs (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .access(psel_i && penable_i),
    .pready(pready_o),
    .pslverr(pslverr_o),
    .capture(capture),
    .write(pwrite_i),
    .run(run_q),
    .scan_run(scan_run_q),
    .err_unaligned(err_unaligned),
    .err_unmapped(err_unmapped),
    .err_absent_conv(absent_conv),
    .err_absent_route(absent_route),
    .err_read_only(err_read_only),
    .err_strobe(err_strobe),
    .err_running(err_running),
    .err_scan(err_scan),
    .err_length(err_length),
    .err_init_cal(cal_init_i && sel == SelCal),
    .err_init_run(cal_init_i && pwrite_i && sel == SelCtrl && pwdata_i[0]),
    .refused(refused),
    .config_write      (pwrite_i && idle_guarded && sel inside {SelSettle, SelFailLimit,
                                                                SelLockShare, SelConvMin,
                                                                SelConvMax}),
    .length_write(pwrite_i && sel == SelScanLength),
    .cal_rd(cal_rd_o),
    .cal_rd_valid(cal_rd_valid_i),
    .route_wr(route_wr_o),
    .route_flip(route_wr_flip_o),
    .cal_wr(cal_wr_o),
    .cal_flip(cal_flip_o),
    .restart(restart_o != '0),
    .irq(irq_o),
    .count_saturated   (g_count[0].total[CounterW] || g_count[1].total[CounterW] ||
                        g_count[2].total[CounterW] || g_count[3].total[CounterW] ||
                        g_count[4].total[CounterW] || g_count[5].total[CounterW] ||
                        g_count[6].total[CounterW]),
    .count_clear_cause ((count_clear & {count_inc[6] != '0, count_inc[5] != '0,
                                        count_inc[4] != '0, count_inc[3] != '0,
                                        count_inc[2] != '0, count_inc[1] != '0,
                                        count_inc[0] != '0}) != '0),
    .count_causes_added(count_inc[0] > 1 || count_inc[1] > 1 || count_inc[3] > 1),
    .events_set(events_set),
    .events_clear(events_clear)
);

bind mpsn_adcseq_route mpsn_cover_adcseq_route u_cover_adcseq_route (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .mux_masked     (wr_i && (wr_data_i.mux & ~MuxMask) != '0),
    .lock_parity_bad(^lock_entry_o),
    .scan_parity_bad(^scan_entry_o)
);

// =============================================================================
// mpsn_cover_adcseq_cal.sv : Cover points of the result pipeline
// =============================================================================

module mpsn_cover_adcseq_cal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 4,
    parameter int unsigned AdcW    = 12
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NumConv+1:0] res_valid,
    input logic [NumConv+1:0] res_pop,
    input logic               pipe_read,
    input logic               host_rd,
    input logic               host_take,
    input logic               host_done,
    input logic               parity,
    input logic               clamp,
    input logic               lock_valid,
    input logic [   AdcW-1:0] lock_data,
    input logic               safe_valid,
    input logic [   AdcW-1:0] safe_data,
    input logic               lock_error,
    input logic               scan_error
);

  localparam int unsigned NumSources = NumConv + 2;
  localparam int unsigned LockSource = NumConv;
  localparam int unsigned ScanSource = NumConv + 1;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic [NumSources-1:0] picked_q;
  logic [           4:0] run_q;
  logic                  host_waited_q;
  logic [      AdcW-1:0] data;

  assign data = lock_valid ? lock_data : safe_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q      <= '0;
      run_q         <= '0;
      host_waited_q <= 1'b0;
    end else begin
      picked_q      <= picked_q | res_pop;
      run_q         <= (res_pop == '0) ? '0 : ((run_q == '1) ? run_q : run_q + 1'b1);
      host_waited_q <= host_rd && !host_take && !host_done;
    end
  end

  // Every input picked since reset, and each error queue
  c_adcseq_cal_pick_every_input :
  cover property ((picked_q | res_pop) == '1);
  c_adcseq_cal_pick_lock_queue :
  cover property (res_pop[LockSource]);
  c_adcseq_cal_pick_scan_queue :
  cover property (res_pop[ScanSource]);

  // A pick with every input waiting
  c_adcseq_cal_pick_all_waiting :
  cover property (res_valid == '1 && res_pop != '0);

  // A host read held back by a pipeline read, and one taken at once
  c_adcseq_cal_host_read_waits :
  cover property (host_rd && pipe_read && !host_done);
  c_adcseq_cal_host_read_free :
  cover property (host_take && !host_waited_q);

  // Parity error and both clamps
  c_adcseq_cal_parity_error :
  cover property (parity);
  c_adcseq_cal_clamp_zero :
  cover property (clamp && data == '0);
  c_adcseq_cal_clamp_full :
  cover property (clamp && data == '1);

  // Error results on both ports
  c_adcseq_cal_lock_error :
  cover property (lock_valid && lock_error);
  c_adcseq_cal_scan_error :
  cover property (safe_valid && scan_error);

  // One result a cycle for NumConv + 2 cycles in a row
  c_adcseq_cal_full_rate :
  cover property (32'(run_q) + 32'(res_pop != '0) >= NumSources);

endmodule

bind mpsn_adcseq_cal mpsn_cover_adcseq_cal #(
    .NumConv(NumConv),
    .AdcW   (AdcW)
) u_cover_adcseq_cal (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .res_valid (res_valid_i),
    .res_pop   (res_pop_o),
    .pipe_read (pipe_read),
    .host_rd   (host_rd_i),
    .host_take (host_take),
    .host_done (host_done_q),
    .parity    (parity_o),
    .clamp     (clamp_o),
    .lock_valid(lock_rsp_valid_o),
    .lock_data (lock_rsp_data_o),
    .safe_valid(safe_valid_o),
    .safe_data (safe_data_o),
    .lock_error(lock_error_o),
    .scan_error(scan_error_o)
);

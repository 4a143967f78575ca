// =============================================================================
// mpsn_adcseq_cal_m82_miter.sv : Equivalence miter of mutant row M82
// =============================================================================

module mpsn_adcseq_cal_m82_miter
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 2,
    parameter int unsigned AdcW    = 10
) (
    input logic                  clk_i,
    input logic    [NumConv+1:0] res_valid_i,
    input result_t [NumConv+1:0] res_i,
    input logic                  host_rd_i,
    input logic                  host_wr_i,
    input logic    [   SrcW-1:0] host_index_i,
    input cal_t                  host_wdata_i,
    input logic                  host_flip_i
);

  localparam int unsigned NumSources = NumConv + 2;

  typedef struct packed {
    logic [NumSources-1:0] res_pop;
    logic                  host_rd_valid;
    cal_entry_t            host_rd_data;
    logic                  init;
    logic                  lock_valid;
    tag_t                  lock_tag;
    logic [AdcW-1:0]       lock_data;
    logic                  lock_error;
    logic                  safe_valid;
    laser_t                safe_laser;
    logic                  safe_kind;
    logic [AdcW-1:0]       safe_data;
    logic                  safe_error;
    logic                  parity;
    logic                  clamp;
    logic                  lock_error_event;
    logic                  scan_error_event;
    logic                  idle;
  } outputs_t;

  // Reset in the first cycle only. The flag is true in the initial state
  // alone, so an induction step never starts in reset.
  logic first_cycle;
  logic rst_n;

  mpsn_first_cycle u_first (.first_o(first_cycle));

  assign rst_n = !first_cycle;

  result_t results[NumSources];

  always_comb begin
    for (int k = 0; k < NumSources; k++) begin
      results[k] = res_i[k];
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  outputs_t original;
  outputs_t mutant;

  mpsn_adcseq_cal #(
      .NumConv(NumConv),
      .AdcW   (AdcW)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .res_valid_i     (res_valid_i),
      .res_i           (results),
      .res_pop_o       (original.res_pop),
      .host_rd_i       (host_rd_i),
      .host_wr_i       (host_wr_i),
      .host_index_i    (host_index_i),
      .host_wdata_i    (host_wdata_i),
      .host_flip_i     (host_flip_i),
      .host_rd_valid_o (original.host_rd_valid),
      .host_rd_data_o  (original.host_rd_data),
      .init_o          (original.init),
      .lock_rsp_valid_o(original.lock_valid),
      .lock_rsp_tag_o  (original.lock_tag),
      .lock_rsp_data_o (original.lock_data),
      .lock_rsp_error_o(original.lock_error),
      .safe_valid_o    (original.safe_valid),
      .safe_laser_o    (original.safe_laser),
      .safe_kind_o     (original.safe_kind),
      .safe_data_o     (original.safe_data),
      .safe_error_o    (original.safe_error),
      .parity_o        (original.parity),
      .clamp_o         (original.clamp),
      .lock_error_o    (original.lock_error_event),
      .scan_error_o    (original.scan_error_event),
      .idle_o          (original.idle)
  );

  mpsn_adcseq_cal_m82 #(
      .NumConv(NumConv),
      .AdcW   (AdcW)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .res_valid_i     (res_valid_i),
      .res_i           (results),
      .res_pop_o       (mutant.res_pop),
      .host_rd_i       (host_rd_i),
      .host_wr_i       (host_wr_i),
      .host_index_i    (host_index_i),
      .host_wdata_i    (host_wdata_i),
      .host_flip_i     (host_flip_i),
      .host_rd_valid_o (mutant.host_rd_valid),
      .host_rd_data_o  (mutant.host_rd_data),
      .init_o          (mutant.init),
      .lock_rsp_valid_o(mutant.lock_valid),
      .lock_rsp_tag_o  (mutant.lock_tag),
      .lock_rsp_data_o (mutant.lock_data),
      .lock_rsp_error_o(mutant.lock_error),
      .safe_valid_o    (mutant.safe_valid),
      .safe_laser_o    (mutant.safe_laser),
      .safe_kind_o     (mutant.safe_kind),
      .safe_data_o     (mutant.safe_data),
      .safe_error_o    (mutant.safe_error),
      .parity_o        (mutant.parity),
      .clamp_o         (mutant.clamp),
      .lock_error_o    (mutant.lock_error_event),
      .scan_error_o    (mutant.scan_error_event),
      .idle_o          (mutant.idle)
  );

  // ===========================================================================
  // Start state
  // ===========================================================================

  // The table RAM has no reset, so both copies start from the same unknown
  // contents rather than from two independent ones
  always_comb begin
    if (first_cycle) begin
      assume (u_original.u_table.g_array.rd_data_q == u_mutant.u_table.g_array.rd_data_q);
    end
  end

  for (genvar a = 0; a < CalDepth; a++) begin : g_start
    always_comb begin
      if (first_cycle) begin
        assume (u_original.u_table.g_array.mem_q[a] == u_mutant.u_table.g_array.mem_q[a]);
      end
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================

  always_comb begin
    p_outputs_equal : assert (original == mutant);
  end

  // ===========================================================================
  // Helper lemmas
  // ===========================================================================

  // Every register is the same in both copies, except the product, which
  // is the same whenever stage 5 holds a good result
  always_comb begin
    l_same :
    assert (u_original.above_last_q == u_mutant.above_last_q &&
            u_original.init_q == u_mutant.init_q &&
            u_original.init_index_q == u_mutant.init_index_q &&
            u_original.host_done_q == u_mutant.host_done_q &&
            u_original.s1_valid_q == u_mutant.s1_valid_q &&
            u_original.s1_error_q == u_mutant.s1_error_q &&
            u_original.s1_who_q == u_mutant.s1_who_q &&
            u_original.s1_mean_q == u_mutant.s1_mean_q &&
            u_original.s2_valid_q == u_mutant.s2_valid_q &&
            u_original.s2_error_q == u_mutant.s2_error_q &&
            u_original.s2_who_q == u_mutant.s2_who_q &&
            u_original.s2_mean_q == u_mutant.s2_mean_q &&
            u_original.s2_entry_q == u_mutant.s2_entry_q &&
            u_original.s3_valid_q == u_mutant.s3_valid_q &&
            u_original.s3_error_q == u_mutant.s3_error_q &&
            u_original.s3_who_q == u_mutant.s3_who_q &&
            u_original.s3_difference_q == u_mutant.s3_difference_q &&
            u_original.s3_gain_q == u_mutant.s3_gain_q &&
            u_original.parity_q == u_mutant.parity_q &&
            u_original.s4_valid_q == u_mutant.s4_valid_q &&
            u_original.s4_error_q == u_mutant.s4_error_q &&
            u_original.s4_who_q == u_mutant.s4_who_q &&
            u_original.s4_low_q == u_mutant.s4_low_q &&
            u_original.s4_high_q == u_mutant.s4_high_q &&
            u_original.s5_valid_q == u_mutant.s5_valid_q &&
            u_original.s5_error_q == u_mutant.s5_error_q &&
            u_original.s5_who_q == u_mutant.s5_who_q &&
            u_original.lock_valid_q == u_mutant.lock_valid_q &&
            u_original.lock_tag_q == u_mutant.lock_tag_q &&
            u_original.lock_data_q == u_mutant.lock_data_q &&
            u_original.lock_flag_q == u_mutant.lock_flag_q &&
            u_original.safe_valid_q == u_mutant.safe_valid_q &&
            u_original.safe_laser_q == u_mutant.safe_laser_q &&
            u_original.safe_kind_q == u_mutant.safe_kind_q &&
            u_original.safe_data_q == u_mutant.safe_data_q &&
            u_original.safe_flag_q == u_mutant.safe_flag_q &&
            u_original.clamp_q == u_mutant.clamp_q &&
            u_original.u_table.g_array.rd_data_q == u_mutant.u_table.g_array.rd_data_q);
    l_product :
    assert (!u_original.s5_valid_q || u_original.s5_error_q ||
            u_original.s5_product_q == u_mutant.s5_product_q);
  end

  for (genvar a = 0; a < CalDepth; a++) begin : g_table_lemma
    always_comb begin
      l_table : assert (u_original.u_table.g_array.mem_q[a] == u_mutant.u_table.g_array.mem_q[a]);
    end
  end

endmodule

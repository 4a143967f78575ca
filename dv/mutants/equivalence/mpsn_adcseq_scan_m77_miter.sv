// =============================================================================
// mpsn_adcseq_scan_m77_miter.sv : Equivalence miter of mutant row M77
// =============================================================================

module mpsn_adcseq_scan_m77_miter
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv    = 2,
    parameter int unsigned NumLasers  = 2,
    parameter bit          ClassProof = 1'b0
) (
    input logic                              clk_i,
    input logic                              run_i,
    input logic                              scan_run_i,
    input scan_len_t                         length_i,
    input period_t                           period_i,
    input logic                              list_wr_i,
    input scan_idx_t                         list_wr_index_i,
    input scan_entry_t                       list_wr_data_i,
    input scan_idx_t                         list_rd_index_i,
    input logic                              route_change_i,
    input route_entry_t [1:0][NumLasers-1:0] route_data_i,
    input logic         [NumConv-1:0]        slot_pop_i,
    input logic                              err_pop_i,
    input scan_idx_t                         watched_i
);

  localparam int unsigned SweepW = ScanIdxW + 1;
  localparam logic [SweepW-1:0] SweepDone = SweepW'(ScanDepth);

  // Verdict codes of the unit's classifier
  localparam logic [2:0] VerdictJob      = 3'd0;
  localparam logic [2:0] VerdictLaser    = 3'd1;
  localparam logic [2:0] VerdictParity   = 3'd2;
  localparam logic [2:0] VerdictDisabled = 3'd3;
  localparam logic [2:0] VerdictAbsent   = 3'd4;

  typedef struct packed {
    scan_entry_t               list_rd_data;
    logic        [NumConv-1:0] slot_valid;
    job_t        [NumConv-1:0] slot_job;
    logic                      err_valid;
    result_t                   err;
    logic                      overrun;
    logic                      parity;
    logic                      active;
    logic                      idle;
  } outputs_t;

  typedef struct packed {
    logic [2:0] verdict;
    conv_id_t   conv;
    mux_t       mux;
    avg_t       avg;
  } class_t;

  // Reset in the first cycle only. The flag is true in the initial state
  // alone, so an induction step never starts in reset.
  logic first_cycle;
  logic rst_n;

  mpsn_first_cycle u_first (.first_o(first_cycle));

  assign rst_n = !first_cycle;

  // ===========================================================================
  // Route table
  // ===========================================================================

  // One table serves both units. It starts with any contents and takes new
  // contents only in cycles that signal a route change. Absent lasers read
  // as zero, as in the route table unit.
  route_entry_t [1:0][NumLasers-1:0] table_q;

  always_ff @(posedge clk_i) begin
    if (route_change_i) begin
      table_q <= route_data_i;
    end
  end

  function automatic route_entry_t route_of(kind_e kind, laser_t laser);
    if (32'(laser) < NumLasers) begin
      return table_q[kind][laser];
    end
    return '0;
  endfunction

  // Class of a list entry from the table as it stands
  function automatic class_t class_of(scan_entry_t entry);
    route_entry_t route;
    class_t       result;
    route       = route_of(entry.kind, entry.laser);
    result.conv = route.route.conv;
    result.mux  = route.route.mux;
    result.avg  = route.route.avg;
    if (32'(entry.laser) >= NumLasers) begin
      result.verdict = VerdictLaser;
    end else if (^route) begin
      result.verdict = VerdictParity;
    end else if (!route.route.enable) begin
      result.verdict = VerdictDisabled;
    end else if (32'(route.route.conv) >= NumConv) begin
      result.verdict = VerdictAbsent;
    end else begin
      result.verdict = VerdictJob;
    end
    return result;
  endfunction

  // ===========================================================================
  // Units
  // ===========================================================================

  outputs_t original;
  outputs_t mutant;
  kind_e    original_kind;
  kind_e    mutant_kind;
  laser_t   original_laser;
  laser_t   mutant_laser;
  job_t     original_jobs[NumConv];
  job_t     mutant_jobs  [NumConv];

  mpsn_adcseq_scan #(
      .NumConv  (NumConv),
      .NumLasers(NumLasers)
  ) u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .run_i          (run_i),
      .scan_run_i     (scan_run_i),
      .length_i       (length_i),
      .period_i       (period_i),
      .list_wr_i      (list_wr_i),
      .list_wr_index_i(list_wr_index_i),
      .list_wr_data_i (list_wr_data_i),
      .list_rd_index_i(list_rd_index_i),
      .list_rd_data_o (original.list_rd_data),
      .route_change_i (route_change_i),
      .route_kind_o   (original_kind),
      .route_laser_o  (original_laser),
      .route_entry_i  (route_of(original_kind, original_laser)),
      .slot_valid_o   (original.slot_valid),
      .slot_job_o     (original_jobs),
      .slot_pop_i     (slot_pop_i),
      .err_valid_o    (original.err_valid),
      .err_o          (original.err),
      .err_pop_i      (err_pop_i),
      .overrun_o      (original.overrun),
      .parity_o       (original.parity),
      .active_o       (original.active),
      .idle_o         (original.idle)
  );

  mpsn_adcseq_scan_m77 #(
      .NumConv  (NumConv),
      .NumLasers(NumLasers)
  ) u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .run_i          (run_i),
      .scan_run_i     (scan_run_i),
      .length_i       (length_i),
      .period_i       (period_i),
      .list_wr_i      (list_wr_i),
      .list_wr_index_i(list_wr_index_i),
      .list_wr_data_i (list_wr_data_i),
      .list_rd_index_i(list_rd_index_i),
      .list_rd_data_o (mutant.list_rd_data),
      .route_change_i (route_change_i),
      .route_kind_o   (mutant_kind),
      .route_laser_o  (mutant_laser),
      .route_entry_i  (route_of(mutant_kind, mutant_laser)),
      .slot_valid_o   (mutant.slot_valid),
      .slot_job_o     (mutant_jobs),
      .slot_pop_i     (slot_pop_i),
      .err_valid_o    (mutant.err_valid),
      .err_o          (mutant.err),
      .err_pop_i      (err_pop_i),
      .overrun_o      (mutant.overrun),
      .parity_o       (mutant.parity),
      .active_o       (mutant.active),
      .idle_o         (mutant.idle)
  );

  always_comb begin
    for (int k = 0; k < NumConv; k++) begin
      original.slot_job[k] = original_jobs[k];
      mutant.slot_job[k]   = mutant_jobs[k];
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The register block writes the list and the route table only while RUN
  // is 0. The slot jobs and the error queue storage have no reset, so both
  // copies start from the same unknown contents.
  always_comb begin
    if (first_cycle) begin
      assume (u_original.slot_job_q == u_mutant.slot_job_q);
    end
    if (list_wr_i || route_change_i) begin
      assume (!run_i);
    end
  end

  for (genvar e = 0; e < ErrDepth; e++) begin : g_start
    always_comb begin
      if (first_cycle) begin
        assume (u_original.u_error_queue.mem_q[e] == u_mutant.u_error_queue.mem_q[e]);
      end
    end
  end

  // ===========================================================================
  // Class proof
  // ===========================================================================

  // Each copy's class of an entry is stated once its walk has classified the
  // entry since the last table write, which holds for the last sweep_count_q
  // entries behind its probe. One entry, picked by the solver and held, is
  // watched, so the step covers every entry without stating all 128.
  if (ClassProof) begin : g_class_proof
    scan_idx_t watched_q;
    logic      original_done;
    logic      mutant_done;

    always_ff @(posedge clk_i) begin
      watched_q <= watched_i;
    end

    assign original_done = SweepW'(scan_idx_t'(u_original.probe_index_q - 1'b1 - watched_i)) <
        u_original.sweep_count_q;
    assign mutant_done = SweepW'(scan_idx_t'(watched_i - u_mutant.probe_index_q - 1'b1)) <
        u_mutant.sweep_count_q;

    always_comb begin
      if (!first_cycle) begin
        assume (watched_i == watched_q);
      end

      l_original_probe :
      assert (!u_original.probe_valid_q ||
              (u_original.walk_q == u_original.probe_index_q + 1'b1 &&
               u_original.probe_q == u_original.list_q[u_original.probe_index_q]));
      l_mutant_probe :
      assert (!u_mutant.probe_valid_q ||
              (u_mutant.walk_q == u_mutant.probe_index_q - 1'b1 &&
               u_mutant.probe_q == u_mutant.list_q[u_mutant.probe_index_q]));
      l_original_sweep :
      assert (u_original.sweep_count_q <= SweepDone &&
              (u_original.sweep_count_q == '0 || u_original.sweep_count_q == SweepDone ||
               u_original.probe_valid_q));
      l_mutant_sweep :
      assert (u_mutant.sweep_count_q <= SweepDone &&
              (u_mutant.sweep_count_q == '0 || u_mutant.sweep_count_q == SweepDone ||
               u_mutant.probe_valid_q));
      l_original_class :
      assert (!original_done ||
              u_original.class_q[watched_i] == class_of(u_original.list_q[watched_i]));
      l_mutant_class :
      assert (!mutant_done || u_mutant.class_q[watched_i] == class_of(u_mutant.list_q[watched_i]));
    end
  end

  // ===========================================================================
  // Output proof
  // ===========================================================================

  // Every register other than the walk, the probe and the classes is the
  // same in both copies, and a pass runs only with every class current. The
  // class proof gives the classes of both copies once their sweeps are done,
  // and the assumption below is what follows from it for equal lists.
  if (!ClassProof) begin : g_output_proof
    logic [SweepW-1:0] sweep;

    assign sweep = u_original.sweep_count_q;

    always_comb begin
      if (u_original.sweep_count_q == SweepDone && u_mutant.sweep_count_q == SweepDone &&
          u_original.list_q == u_mutant.list_q) begin
        assume (u_original.class_q == u_mutant.class_q);
      end

      p_outputs_equal : assert (original == mutant);

      l_same :
      assert (u_original.list_q == u_mutant.list_q &&
              u_original.sweep_count_q == u_mutant.sweep_count_q &&
              u_original.probe_valid_q == u_mutant.probe_valid_q &&
              u_original.started_q == u_mutant.started_q &&
              u_original.pass_q == u_mutant.pass_q &&
              u_original.late_q == u_mutant.late_q &&
              u_original.wait_q == u_mutant.wait_q &&
              u_original.todo_q == u_mutant.todo_q &&
              u_original.slot_valid_q == u_mutant.slot_valid_q &&
              u_original.slot_job_q == u_mutant.slot_job_q &&
              u_original.overrun_q == u_mutant.overrun_q &&
              u_original.parity_q == u_mutant.parity_q &&
              u_original.u_error_queue.wr_ptr_q == u_mutant.u_error_queue.wr_ptr_q &&
              u_original.u_error_queue.rd_ptr_q == u_mutant.u_error_queue.rd_ptr_q &&
              u_original.u_error_queue.level_q == u_mutant.u_error_queue.level_q);
      l_sweep : assert (sweep <= SweepDone && (u_original.todo_q == '0 || sweep == SweepDone));
    end

    for (genvar e = 0; e < ErrDepth; e++) begin : g_queue
      always_comb begin
        l_queue : assert (u_original.u_error_queue.mem_q[e] == u_mutant.u_error_queue.mem_q[e]);
      end
    end
  end

endmodule

// =============================================================================
// mpsn_adcseq_scan_formal.sv : Scan dispatch exactly-once proof harness
// =============================================================================

module mpsn_adcseq_scan_formal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv   = 2,
    parameter int unsigned NumLasers = 2,
    parameter int unsigned MaxLength = 4,
    parameter int unsigned IndexW    = $clog2(MaxLength),
    parameter int unsigned LengthW   = $clog2(MaxLength + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       run_i,
    input logic                       scan_run_i,
    input logic         [LengthW-1:0] length_i,
    input period_t                    period_i,
    input logic                       list_wr_i,
    input logic         [ IndexW-1:0] list_wr_index_i,
    input scan_entry_t                list_wr_data_i,
    input logic                       route_wr_i,
    input kind_e                      route_wr_kind_i,
    input laser_t                     route_wr_laser_i,
    input route_entry_t               route_wr_entry_i,
    input logic         [NumConv-1:0] slot_pop_i,
    input logic                       err_pop_i
);

  localparam int unsigned ErrLevelW = $clog2(ErrDepth + 1);
  localparam int unsigned SettleCycles = 130;

  typedef logic [MaxLength-1:0] entry_set_t;
  typedef logic [IndexW-1:0] index_t;

  // ===========================================================================
  // Unit
  // ===========================================================================

  scan_len_t                  length;
  period_t                    period;
  scan_idx_t                  list_wr_index;
  scan_entry_t                list_rd_data;
  kind_e                      route_kind;
  laser_t                     route_laser;
  route_entry_t               route_entry;
  logic         [NumConv-1:0] slot_valid;
  job_t                       slot_job      [NumConv];
  logic                       err_valid;
  result_t                    err;
  logic                       overrun;
  logic                       parity;
  logic                       active;
  logic                       idle;

  assign length        = scan_len_t'(length_i);
  assign period        = period_i;
  assign list_wr_index = scan_idx_t'(list_wr_index_i);

  mpsn_adcseq_scan #(
      .NumConv  (NumConv),
      .NumLasers(NumLasers)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .scan_run_i     (scan_run_i),
      .length_i       (length),
      .period_i       (period),
      .list_wr_i      (list_wr_i),
      .list_wr_index_i(list_wr_index),
      .list_wr_data_i (list_wr_data_i),
      .list_rd_index_i('0),
      .list_rd_data_o (list_rd_data),
      .route_change_i (route_wr_i),
      .route_kind_o   (route_kind),
      .route_laser_o  (route_laser),
      .route_entry_i  (route_entry),
      .slot_valid_o   (slot_valid),
      .slot_job_o     (slot_job),
      .slot_pop_i     (slot_pop_i),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .err_pop_i      (err_pop_i),
      .overrun_o      (overrun),
      .parity_o       (parity),
      .active_o       (active),
      .idle_o         (idle)
  );

  // ===========================================================================
  // Route table
  // ===========================================================================

  // Entries of absent lasers read as zero, as in the route table unit
  route_entry_t route_q[2][NumLasers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int l = 0; l < NumLasers; l++) begin
          route_q[kind][l] <= '0;
        end
      end
    end else if (route_wr_i && 32'(route_wr_laser_i) < NumLasers) begin
      route_q[route_wr_kind_i][route_wr_laser_i] <= route_wr_entry_i;
    end
  end

  assign route_entry = (32'(route_laser) < NumLasers) ? route_q[route_kind][route_laser] : '0;

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The register block writes the list and the route table only while RUN
  // is 0 and the block is idle, keeps the length within the harness range
  // and holds the length and period while the scan runs. Converters and the
  // pipeline pop only what is offered.
  logic      started_q = 1'b0;
  logic      running;
  logic      running_q;
  scan_len_t length_q;
  period_t   period_q;

  assign running = run_i && scan_run_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    running_q <= running && rst_ni;
    length_q  <= length;
    period_q  <= period;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (list_wr_i || route_wr_i) begin
      assume (!run_i && idle);
    end
    assume (32'(length_i) <= MaxLength);
    if (running) begin
      assume (period_i != '0);
    end
    if (running && running_q) begin
      assume (length == length_q && period == period_q);
    end
    assume ((slot_pop_i & ~slot_valid) == '0);
    if (err_pop_i) begin
      assume (err_valid);
    end
  end

  // ===========================================================================
  // Reference classes
  // ===========================================================================

  // An entry is an error for an absent laser or an unusable route, and
  // otherwise a job of its route's converter
  scan_entry_t                                shadow_q     [MaxLength];
  logic        [MaxLength-1:0]                error_class;
  logic        [  NumConv-1:0][MaxLength-1:0] conv_class;
  logic        [MaxLength-1:0]                parity_class;
  job_t                                       entry_job    [MaxLength];
  result_t                                    entry_error  [MaxLength];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MaxLength; i++) begin
        shadow_q[i] <= '0;
      end
    end else if (list_wr_i) begin
      shadow_q[list_wr_index_i] <= list_wr_data_i;
    end
  end

  always_comb begin
    for (int i = 0; i < MaxLength; i++) begin
      automatic scan_entry_t entry = shadow_q[i];
      automatic logic present = 32'(entry.laser) < NumLasers;
      automatic route_entry_t table_entry = present ? route_q[entry.kind][entry.laser] : '0;
      automatic
      logic
      usable = !(^table_entry) && table_entry.route.enable && 32'(table_entry.route.conv) < NumConv;
      automatic who_t who;
      automatic src_t src;

      who.client      = ClientSafety;
      who.id          = {1'b0, entry.kind, entry.laser};
      src             = {(entry.kind == KindCurrent) ? SrcCurrent : SrcPower, entry.laser};

      error_class[i]  = !present || !usable;
      parity_class[i] = present && (^table_entry);
      for (int k = 0; k < NumConv; k++) begin
        conv_class[k][i] = present && usable && table_entry.route.conv == conv_id_t'(k);
      end

      entry_job[i].who     = who;
      entry_job[i].src     = src;
      entry_job[i].mux     = table_entry.route.mux;
      entry_job[i].avg     = table_entry.route.avg;

      entry_error[i]       = '0;
      entry_error[i].who   = who;
      entry_error[i].src   = src;
      entry_error[i].error = 1'b1;
    end
  end

  // ===========================================================================
  // Reference passes
  // ===========================================================================

  // Cycles since the last table write, where leaving reset counts as one
  logic [7:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 8'd1;
    end else if (list_wr_i || route_wr_i) begin
      settled_q <= 8'd1;
    end else if (32'(settled_q) < SettleCycles) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  function automatic index_t first_of(entry_set_t bits);
    index_t index;
    index = '0;
    for (int i = MaxLength - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = index_t'(i);
      end
    end
    return index;
  endfunction

  logic                       pass_started_q;
  logic                       pass_q;
  logic                       late_q;
  period_t                    wait_q;
  entry_set_t                 todo_q;
  logic       [  NumConv-1:0] slot_valid_q;
  index_t                     slot_index_q   [ NumConv];
  index_t                     error_q        [ErrDepth];
  logic       [ErrLevelW-1:0] error_level_q;
  logic                       overrun_q;
  logic                       parity_q;

  logic                       busy;
  logic                       live;
  logic                       due;
  logic                       start;
  logic                       late;
  entry_set_t                 length_mask;
  logic       [  NumConv-1:0] load;
  index_t                     load_index     [ NumConv];
  logic                       push;
  index_t                     push_index;
  logic                       error_pop;
  entry_set_t                 dispatched;

  assign busy = todo_q != '0 || slot_valid_q != '0;
  assign live = pass_q && busy;
  assign due = wait_q == '0;
  assign start = running && 32'(settled_q) >= SettleCycles && (!pass_started_q || (due && !live));
  assign late = running && due && live && !late_q;
  assign error_pop = err_pop_i && error_level_q != '0;

  always_comb begin
    for (int i = 0; i < MaxLength; i++) begin
      length_mask[i] = 32'(length) > i;
    end
    dispatched = '0;
    for (int k = 0; k < NumConv; k++) begin
      load[k] = running && (todo_q & conv_class[k]) != '0 && (!slot_valid_q[k] || slot_pop_i[k]);
      load_index[k] = first_of(todo_q & conv_class[k]);
      if (load[k]) begin
        dispatched[load_index[k]] = 1'b1;
      end
    end
    push       = running && (todo_q & error_class) != '0 && 32'(error_level_q) != ErrDepth;
    push_index = first_of(todo_q & error_class);
    if (push) begin
      dispatched[push_index] = 1'b1;
    end
  end

  index_t                 error_next       [ErrDepth];
  logic   [ErrLevelW-1:0] error_level_next;

  always_comb begin
    error_level_next = error_level_q;
    for (int e = 0; e < ErrDepth; e++) begin
      error_next[e] = error_q[e];
    end
    if (error_pop) begin
      for (int e = 0; e + 1 < ErrDepth; e++) begin
        error_next[e] = error_q[e+1];
      end
      error_level_next = error_level_q - 1'b1;
    end
    if (push) begin
      for (int e = 0; e < ErrDepth; e++) begin
        if (32'(error_level_next) == e) begin
          error_next[e] = push_index;
        end
      end
      error_level_next = error_level_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_started_q <= 1'b0;
      pass_q         <= 1'b0;
      late_q         <= 1'b0;
      wait_q         <= '0;
      todo_q         <= '0;
      slot_valid_q   <= '0;
      error_level_q  <= '0;
      overrun_q      <= 1'b0;
      parity_q       <= 1'b0;
      for (int k = 0; k < NumConv; k++) begin
        slot_index_q[k] <= '0;
      end
      for (int e = 0; e < ErrDepth; e++) begin
        error_q[e] <= '0;
      end
    end else begin
      // Pass
      if (!running) begin
        pass_started_q <= 1'b0;
        pass_q         <= 1'b0;
        late_q         <= 1'b0;
        todo_q         <= '0;
      end else if (start) begin
        pass_started_q <= 1'b1;
        pass_q         <= 1'b1;
        late_q         <= 1'b0;
        todo_q         <= length_mask;
      end else begin
        if (!busy) begin
          pass_q <= 1'b0;
        end
        if (late) begin
          late_q <= 1'b1;
        end
        todo_q <= todo_q & ~dispatched;
      end
      if (start) begin
        wait_q <= period_i - 1'b1;
      end else if (!due) begin
        wait_q <= wait_q - 1'b1;
      end

      // Slots and error queue
      for (int k = 0; k < NumConv; k++) begin
        slot_valid_q[k] <= (slot_valid_q[k] && !slot_pop_i[k]) || load[k];
        if (load[k]) begin
          slot_index_q[k] <= load_index[k];
        end
      end
      error_q       <= error_next;
      error_level_q <= error_level_next;

      overrun_q     <= late;
      parity_q      <= push && parity_class[push_index];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni) begin
      // Passes start as specified and never overlap
      p_start : assert (u_dut.start == start);
      p_pass_alone : assert (!u_dut.start || !live);

      // Error entries in list order, each once
      p_error_valid : assert (err_valid == (error_level_q != '0));
      p_error_head : assert (!err_valid || err == entry_error[error_q[0]]);

      p_overrun : assert (overrun == overrun_q);
      p_parity : assert (parity == parity_q);
      p_active : assert (active == live);
      p_idle : assert (idle == (slot_valid_q == '0 && error_level_q == '0));
    end
  end

  for (genvar k = 0; k < NumConv; k++) begin : g_slot
    always_comb begin
      if (started_q && rst_ni) begin
        // Each converter's entries enter its slot in list order, each once,
        // and stay until the converter takes them
        p_slot_valid : assert (slot_valid[k] == slot_valid_q[k]);
        p_slot_job : assert (!slot_valid[k] || slot_job[k] == entry_job[slot_index_q[k]]);
      end
    end
  end

  // ===========================================================================
  // Helper lemmas
  // ===========================================================================

  // These tie the unit's registers to the reference, so that the induction
  // step needs no long history. The classes of an entry are stated only once
  // the walk has classified it since the last table write, which is the case
  // for the last sweep_count_q entries before the probe.
  localparam int unsigned ErrPtrW = $clog2(ErrDepth);

  // The unit's encoding of a bad-parity class, which only a lemma reads
  localparam logic [2:0] VerdictParity = 3'd2;

  always_comb begin
    if (started_q && rst_ni) begin
      l_settled :
      assert (settled_q != '0 && 32'(settled_q) <= SettleCycles &&
              u_dut.sweep_count_q == ((settled_q == 8'd1) ? 8'd0 : settled_q - 8'd2) &&
              (settled_q != 8'd1 || !u_dut.probe_valid_q) &&
              (settled_q == 8'd1 || 32'(settled_q) >= SettleCycles || u_dut.probe_valid_q));
      l_current :
      assert (!(pass_started_q || slot_valid_q != '0 || error_level_q != '0) ||
              32'(settled_q) == SettleCycles);
      l_probe :
      assert (!u_dut.probe_valid_q || (u_dut.probe_q == u_dut.list_q[u_dut.probe_index_q] &&
                                       u_dut.walk_q == u_dut.probe_index_q + 1'b1));
      l_pass :
      assert (u_dut.todo_q == ScanDepth'(todo_q) && u_dut.started_q == pass_started_q &&
              u_dut.pass_q == pass_q && u_dut.late_q == late_q &&
              u_dut.wait_q == wait_q && u_dut.slot_valid_q == slot_valid_q &&
              (!pass_q || pass_started_q) && (todo_q == '0 || pass_q));
      l_error_level :
      assert (32'(error_level_q) <= ErrDepth && u_dut.u_error_queue.level_q == error_level_q &&
              u_dut.u_error_queue.wr_ptr_q ==
              ErrPtrW'(u_dut.u_error_queue.rd_ptr_q + error_level_q));
    end
  end

  for (genvar i = 0; i < ScanDepth; i++) begin : g_list_lemma
    always_comb begin
      if (started_q && rst_ni) begin
        l_list : assert (u_dut.list_q[i] == ((i < MaxLength) ? shadow_q[i%MaxLength] : '0));
      end
    end
  end

  for (genvar i = 0; i < MaxLength; i++) begin : g_class_lemma
    logic classified;

    assign classified = 8'(scan_idx_t'(u_dut.probe_index_q - 1'b1 - scan_idx_t'(i))) <
        u_dut.sweep_count_q;

    always_comb begin
      if (started_q && rst_ni && classified) begin
        l_class :
        assert (u_dut.error_match[i] == error_class[i] &&
                (error_class[i] || u_dut.entry_job[i] == entry_job[i]) &&
                (!error_class[i] ||
                 (u_dut.class_q[i].verdict == VerdictParity) == parity_class[i]));
      end
    end

    for (genvar k = 0; k < NumConv; k++) begin : g_conv
      always_comb begin
        if (started_q && rst_ni && classified) begin
          l_conv_class : assert (u_dut.conv_match[k][i] == conv_class[k][i]);
        end
      end
    end
  end

  for (genvar e = 0; e < ErrDepth; e++) begin : g_error_lemma
    logic [ErrPtrW-1:0] at;

    assign at = ErrPtrW'(u_dut.u_error_queue.rd_ptr_q + ErrPtrW'(e));

    always_comb begin
      if (started_q && rst_ni && e < error_level_q) begin
        l_error_entry : assert (u_dut.u_error_queue.mem_q[at] == entry_error[error_q[e]]);
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A pass with both slots and the error queue used, a late pass and its
  // follower, a stop in mid-pass and a parity error
  logic [NumConv-1:0] used_q;
  logic               error_used_q;
  logic               overrun_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q         <= '0;
      error_used_q   <= 1'b0;
      overrun_seen_q <= 1'b0;
    end else begin
      used_q       <= start ? '0 : used_q | load;
      error_used_q <= start ? 1'b0 : error_used_q || push;
      if (late) begin
        overrun_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_full_pass :
      cover (pass_q && !busy && used_q == '1 && error_used_q && 32'(length) == MaxLength);
      v_late_follow : cover (start && pass_started_q && overrun_seen_q);
      v_stop : cover (!running && running_q && todo_q != '0);
      v_parity : cover (parity_q);
      v_error_full : cover (32'(error_level_q) == ErrDepth && (todo_q & error_class) != '0);
    end
  end

endmodule

// =============================================================================
// mpsn_adcseq_scan.sv : Scan list, pass timer and safety dispatch
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_scan
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv   = 4,
    parameter int unsigned NumLasers = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       run_i,
    input  logic                       scan_run_i,
    input  scan_len_t                  length_i,
    input  period_t                    period_i,
    input  logic                       list_wr_i,
    input  scan_idx_t                  list_wr_index_i,
    input  scan_entry_t                list_wr_data_i,
    input  scan_idx_t                  list_rd_index_i,
    output scan_entry_t                list_rd_data_o,
    input  logic                       route_change_i,
    output kind_e                      route_kind_o,
    output laser_t                     route_laser_o,
    input  route_entry_t               route_entry_i,
    output logic         [NumConv-1:0] slot_valid_o,
    output job_t                       slot_job_o     [NumConv],
    input  logic         [NumConv-1:0] slot_pop_i,
    output logic                       err_valid_o,
    output result_t                    err_o,
    input  logic                       err_pop_i,
    output logic                       overrun_o,
    output logic                       parity_o,
    output logic                       active_o,
    output logic                       idle_o
);

  localparam int unsigned SweepW = ScanIdxW + 1;
  localparam int unsigned ErrLevelW = $clog2(ErrDepth + 1);
  localparam logic [SweepW-1:0] SweepDone = SweepW'(ScanDepth);
  localparam logic [MaxConv-1:0] ConvPresent = {MaxConv{1'b1}} >> (MaxConv - NumConv);
  localparam logic [MaxLasers-1:0] LaserPresent = {MaxLasers{1'b1}} >> (MaxLasers - NumLasers);

  typedef logic [ScanDepth-1:0] entry_set_t;

  // Where an entry goes, checked in this order
  typedef enum logic [2:0] {
    ClassJob      = 3'd0,
    ClassLaser    = 3'd1,
    ClassParity   = 3'd2,
    ClassDisabled = 3'd3,
    ClassAbsent   = 3'd4
  } class_e;

  typedef struct packed {
    class_e   verdict;
    conv_id_t conv;
    mux_t     mux;
    avg_t     avg;
  } entry_class_t;

  // One-hot of the lowest set bit
  function automatic entry_set_t lowest(entry_set_t bits);
    entry_set_t below;
    below = {bits[ScanDepth-2:0], 1'b0};
    for (int span = 1; span < ScanDepth; span *= 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic src_t source_of(scan_entry_t entry);
    src_kind_e kind;
    kind = (entry.kind == KindCurrent) ? SrcCurrent : SrcPower;
    return {kind, entry.laser};
  endfunction

  function automatic who_t safety_who(scan_entry_t entry);
    who_t who;
    who.client = ClientSafety;
    who.id     = {1'b0, entry.kind, entry.laser};
    return who;
  endfunction

  // ===========================================================================
  // Scan list
  // ===========================================================================

  scan_entry_t [ScanDepth-1:0] list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
    end else if (list_wr_i) begin
      list_q[list_wr_index_i] <= list_wr_data_i;
    end
  end

  assign list_rd_data_o = list_q[list_rd_index_i];

  // ===========================================================================
  // Classifier
  // ===========================================================================

  // The walk reads one list entry a cycle into the probe, and the route of
  // the probe's source a cycle later. A probe read in the cycle of a list or
  // route write is not counted, so the classes are current only after every
  // entry has been classified from the tables as they stand.
  logic        [SweepW-1:0] sweep_count_q;
  scan_idx_t                walk_q;
  logic                     probe_valid_q;
  scan_idx_t                probe_index_q;
  scan_entry_t              probe_q;
  logic                     table_write;
  logic                     current;

  assign table_write = list_wr_i || route_change_i;
  assign current     = sweep_count_q == SweepDone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_count_q <= '0;
      walk_q        <= '0;
      probe_valid_q <= 1'b0;
      probe_index_q <= '0;
      probe_q       <= '0;
    end else begin
      probe_valid_q <= !current && !table_write;
      if (!current) begin
        walk_q        <= walk_q + ScanIdxW'(1);
        probe_index_q <= walk_q;
        probe_q       <= list_q[walk_q];
      end
      if (table_write) begin
        sweep_count_q <= '0;
      end else if (probe_valid_q && !current) begin
        sweep_count_q <= sweep_count_q + SweepW'(1);
      end
    end
  end

  assign route_kind_o  = probe_q.kind;
  assign route_laser_o = probe_q.laser;

  entry_class_t probe_class;

  always_comb begin
    probe_class      = '0;
    probe_class.conv = route_entry_i.route.conv;
    probe_class.mux  = route_entry_i.route.mux;
    probe_class.avg  = route_entry_i.route.avg;
    if (!LaserPresent[probe_q.laser]) begin
      probe_class.verdict = ClassLaser;
    end else if (^route_entry_i) begin
      probe_class.verdict = ClassParity;
    end else if (!route_entry_i.route.enable) begin
      probe_class.verdict = ClassDisabled;
    end else if (!ConvPresent[route_entry_i.route.conv]) begin
      probe_class.verdict = ClassAbsent;
    end else begin
      probe_class.verdict = ClassJob;
    end
  end

  entry_class_t [ScanDepth-1:0] class_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q <= '0;
    end else if (probe_valid_q) begin
      class_q[probe_index_q] <= probe_class;
    end
  end

  // Entry views
  entry_set_t               error_match;
  entry_set_t [NumConv-1:0] conv_match;
  job_t                     entry_job   [ScanDepth];

  always_comb begin
    for (int i = 0; i < ScanDepth; i++) begin
      error_match[i]   = class_q[i].verdict != ClassJob;
      entry_job[i].who = safety_who(list_q[i]);
      entry_job[i].src = source_of(list_q[i]);
      entry_job[i].mux = class_q[i].mux;
      entry_job[i].avg = class_q[i].avg;
      for (int k = 0; k < NumConv; k++) begin
        conv_match[k][i] = (class_q[i].verdict == ClassJob) && (class_q[i].conv == ConvIdW'(k));
      end
    end
  end

  // ===========================================================================
  // Pass control
  // ===========================================================================

  // The wait counts down from the start of a pass, and the next pass is due
  // once it reaches zero. A pass is live from its start until every entry
  // has left the list and every slot has been emptied. The end is seen from
  // the registers a cycle after the last dispatch or pop, which is also the
  // first cycle in which the next pass can start.
  logic                     running;
  logic                     started_q;
  logic                     pass_q;
  logic                     late_q;
  period_t                  wait_q;
  logic                     due;
  logic                     want_start;
  logic                     start;
  logic                     overrun;
  logic                     busy;
  logic                     live;
  logic                     pass_end;
  entry_set_t               todo_q;
  entry_set_t               todo_next;
  entry_set_t               length_mask;
  logic       [NumConv-1:0] slot_valid_q;
  logic       [NumConv-1:0] slot_next;

  assign running    = run_i && scan_run_i;
  assign due        = wait_q == '0;
  assign busy       = (todo_q != '0) || (slot_valid_q != '0);
  assign live       = pass_q && busy;
  assign want_start = running && (!started_q || (due && !live));
  assign start      = want_start && current;
  assign overrun    = running && started_q && due && live && !late_q;
  assign pass_end   = running && pass_q && !busy;

  always_comb begin
    for (int i = 0; i < ScanDepth; i++) begin
      length_mask[i] = ScanLenW'(i) < length_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      pass_q    <= 1'b0;
      late_q    <= 1'b0;
      wait_q    <= '0;
      todo_q    <= '0;
    end else begin
      if (!running) begin
        started_q <= 1'b0;
        pass_q    <= 1'b0;
        late_q    <= 1'b0;
        todo_q    <= '0;
      end else if (start) begin
        started_q <= 1'b1;
        pass_q    <= 1'b1;
        late_q    <= 1'b0;
        todo_q    <= length_mask;
      end else begin
        if (pass_end) begin
          pass_q <= 1'b0;
        end
        if (overrun) begin
          late_q <= 1'b1;
        end
        todo_q <= todo_next;
      end

      if (start) begin
        wait_q <= period_i - PeriodW'(1);
      end else if (!due) begin
        wait_q <= wait_q - PeriodW'(1);
      end
    end
  end

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  // Each converter takes the lowest entry of its own that the pass has not
  // dispatched, so no converter waits on another's slot. Error entries go
  // the same way into the error queue.
  entry_set_t  [       NumConv-1:0] conv_first;
  logic        [       NumConv-1:0] conv_has;
  logic        [       NumConv-1:0] slot_free;
  logic        [       NumConv-1:0] load;
  job_t                             pick_job      [NumConv];
  entry_set_t                       error_first;
  logic                             error_has;
  logic                             err_ready;
  logic                             err_push;
  scan_entry_t                      error_entry;
  logic        [$bits(class_e)-1:0] error_bits;
  class_e                           error_verdict;
  entry_set_t                       clear;

  always_comb begin
    clear = '0;
    for (int k = 0; k < NumConv; k++) begin
      conv_first[k] = lowest(todo_q & conv_match[k]);
      conv_has[k]   = (todo_q & conv_match[k]) != '0;
      slot_free[k]  = !slot_valid_q[k] || slot_pop_i[k];
      load[k]       = running && conv_has[k] && slot_free[k];
      clear         = clear | (load[k] ? conv_first[k] : '0);
    end
    error_first = lowest(todo_q & error_match);
    error_has   = (todo_q & error_match) != '0;
    err_push    = running && error_has && err_ready;
    clear       = clear | (err_push ? error_first : '0);
    todo_next   = todo_q & ~clear;
  end

  always_comb begin
    error_entry = '0;
    error_bits  = '0;
    for (int k = 0; k < NumConv; k++) begin
      pick_job[k] = '0;
    end
    for (int i = 0; i < ScanDepth; i++) begin
      for (int k = 0; k < NumConv; k++) begin
        pick_job[k] = pick_job[k] | (conv_first[k][i] ? entry_job[i] : '0);
      end
      error_entry = error_entry | (error_first[i] ? list_q[i] : '0);
      error_bits  = error_bits | (error_first[i] ? class_q[i].verdict : ClassJob);
    end
  end

  assign error_verdict = class_e'(error_bits);

  // ===========================================================================
  // Safety slots
  // ===========================================================================

  job_t [NumConv-1:0] slot_job_q;

  assign slot_next = (slot_valid_q & ~slot_pop_i) | load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_next;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumConv; k++) begin
      if (load[k]) begin
        slot_job_q[k] <= pick_job[k];
      end
    end
  end

  assign slot_valid_o = slot_valid_q;

  for (genvar k = 0; k < NumConv; k++) begin : g_slot_job
    assign slot_job_o[k] = slot_job_q[k];
  end

  // ===========================================================================
  // Error queue
  // ===========================================================================

  result_t                 err_in;
  logic    [ErrLevelW-1:0] err_level;

  always_comb begin
    err_in       = '0;
    err_in.who   = safety_who(error_entry);
    err_in.src   = source_of(error_entry);
    err_in.error = 1'b1;
  end

  mpsn_fifo #(
      .Width($bits(result_t)),
      .Depth(ErrDepth)
  ) u_error_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (err_push),
      .in_ready_o (err_ready),
      .in_data_i  (err_in),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_pop_i),
      .out_data_o (err_o),
      .level_o    (err_level)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  logic overrun_q;
  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overrun_q <= 1'b0;
      parity_q  <= 1'b0;
    end else begin
      overrun_q <= overrun;
      parity_q  <= err_push && (error_verdict == ClassParity);
    end
  end

  assign overrun_o = overrun_q;
  assign parity_o  = parity_q;
  assign active_o  = live;
  assign idle_o    = (slot_valid_q == '0) && (err_level == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic absent_job;

  always_comb begin
    absent_job = 1'b0;
    for (int i = 0; i < ScanDepth; i++) begin
      if (class_q[i].verdict == ClassJob && !ConvPresent[class_q[i].conv]) begin
        absent_job = 1'b1;
      end
    end
  end

  `MPSN_ASSERT_INIT(c_num_conv, NumConv >= 1 && NumConv <= MaxConv)
  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)

  `MPSN_ASSERT_KNOWN(a_inputs_known, {run_i, scan_run_i, list_wr_i, route_change_i, slot_pop_i,
                                      err_pop_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {slot_valid_o, err_valid_o, overrun_o, parity_o, active_o,
                                       idle_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_settings_known, running ? {length_i, period_i} : '0, clk_i, rst_ni)

  // Handshakes
  `MPSN_ASSERT(a_slot_pop_valid, (slot_pop_i & ~slot_valid_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_err_pop_valid, err_pop_i |-> err_valid_o, clk_i, rst_ni)
  for (genvar k = 0; k < NumConv; k++) begin : g_slot_checks
    `MPSN_ASSERT_KNOWN(a_slot_job_known, slot_valid_o[k] ? slot_job_q[k] : '0, clk_i, rst_ni)
    `MPSN_ASSERT(a_slot_held,
                 slot_valid_o[k] && !slot_pop_i[k] |=> slot_valid_o[k] && $stable(slot_job_q[k]),
                 clk_i, rst_ni)
    `MPSN_ASSERT(a_slot_kept, load[k] |-> !slot_valid_q[k] || slot_pop_i[k], clk_i, rst_ni)
    `MPSN_ASSERT(a_pick_one_hot, $onehot0(conv_first[k]), clk_i, rst_ni)
  end

  // Passes never overlap, and start and dispatch only from current classes
  `MPSN_ASSERT(a_start_alone, start |-> !live && (todo_q == '0), clk_i, rst_ni)
  `MPSN_ASSERT(a_start_current, start |-> current, clk_i, rst_ni)
  `MPSN_ASSERT(a_dispatch_current, (load != '0) || err_push |-> current, clk_i, rst_ni)
  `MPSN_ASSERT(a_todo_in_pass, (todo_q != '0) |-> pass_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_todo_in_length, running |-> (todo_q & ~length_mask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_overrun_in_pass, overrun |-> live && !start, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_one_hot, $onehot0(error_first), clk_i, rst_ni)
  `MPSN_ASSERT(a_jobs_present, !absent_job, clk_i, rst_ni)
  `MPSN_ASSERT(a_sweep_bound, sweep_count_q <= SweepDone, clk_i, rst_ni)

  // Every entry of the pass is dispatched once, to the class it belongs to
  `MPSN_ASSERT(a_clear_pending, (clear & ~todo_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_not_slot, (clear & error_match) == (err_push ? error_first : '0), clk_i,
               rst_ni)

  // Interface rules of the neighbours
  `MPSN_ASSERT(a_tables_still, run_i |-> !list_wr_i && !route_change_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_length_range, length_i <= ScanLenW'(ScanDepth), clk_i, rst_ni)
  `MPSN_ASSERT(a_period_range, running |-> period_i != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_settings_still, running && $past(running) |-> $stable({length_i, period_i}),
               clk_i, rst_ni)

endmodule

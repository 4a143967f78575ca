// =============================================================================
// mpsn_adcseq_scan_props_tb.sv : Scan dispatch properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_scan_props_harness
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv   = 4,
    parameter int unsigned NumLasers = 16,
    parameter int unsigned Cycles    = 60000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned NumProps = 10;
  localparam int unsigned SettleCycles = 130;
  localparam int unsigned Drain = 600;

  typedef logic [ScanDepth-1:0] entry_set_t;

  logic                       rst_n;
  logic                       run;
  logic                       scan_run;
  scan_len_t                  length;
  period_t                    period;
  logic                       list_wr;
  scan_idx_t                  list_wr_index;
  scan_entry_t                list_wr_data;
  scan_idx_t                  list_rd_index;
  scan_entry_t                list_rd_data;
  logic                       route_wr;
  kind_e                      route_kind;
  laser_t                     route_laser;
  route_entry_t               route_entry;
  logic         [NumConv-1:0] slot_valid;
  job_t                       slot_job      [NumConv];
  logic         [NumConv-1:0] slot_pop;
  logic                       err_valid;
  result_t                    err;
  logic                       err_pop;
  logic                       overrun;
  logic                       parity;
  logic                       active;
  logic                       idle;

  mpsn_adcseq_scan #(
      .NumConv  (NumConv),
      .NumLasers(NumLasers)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .run_i          (run),
      .scan_run_i     (scan_run),
      .length_i       (length),
      .period_i       (period),
      .list_wr_i      (list_wr),
      .list_wr_index_i(list_wr_index),
      .list_wr_data_i (list_wr_data),
      .list_rd_index_i(list_rd_index),
      .list_rd_data_o (list_rd_data),
      .route_change_i (route_wr),
      .route_kind_o   (route_kind),
      .route_laser_o  (route_laser),
      .route_entry_i  (route_entry),
      .slot_valid_o   (slot_valid),
      .slot_job_o     (slot_job),
      .slot_pop_i     (slot_pop),
      .err_valid_o    (err_valid),
      .err_o          (err),
      .err_pop_i      (err_pop),
      .overrun_o      (overrun),
      .parity_o       (parity),
      .active_o       (active),
      .idle_o         (idle)
  );

  // ===========================================================================
  // Route table
  // ===========================================================================

  route_entry_t route_q[2][NumLasers];

  assign route_entry = (32'(route_laser) < NumLasers) ? route_q[route_kind][route_laser] : '0;

  // ===========================================================================
  // Reference
  // ===========================================================================

  scan_entry_t shadow       [ScanDepth];
  entry_set_t  error_class;
  entry_set_t  parity_class;
  entry_set_t  conv_class   [  NumConv];
  job_t        entry_job    [ScanDepth];
  result_t     entry_error  [ScanDepth];

  always_comb begin
    for (int i = 0; i < ScanDepth; i++) begin
      automatic scan_entry_t entry = shadow[i];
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

  function automatic int unsigned first_of(entry_set_t bits);
    for (int i = 0; i < ScanDepth; i++) begin
      if (bits[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  int unsigned               settled;
  logic                      pass_started;
  logic                      pass;
  logic                      late_seen;
  int unsigned               wait_count;
  entry_set_t                todo;
  logic        [NumConv-1:0] ref_slot_valid;
  int unsigned               slot_index     [ NumConv];
  int unsigned               error_index    [ErrDepth];
  int unsigned               error_level;
  logic                      overrun_expect;
  logic                      parity_expect;

  logic                      running;
  logic                      busy;
  logic                      live;
  logic                      due;
  logic                      start;
  logic                      late;
  logic        [NumConv-1:0] load;
  int unsigned               load_index     [ NumConv];
  logic                      push;
  int unsigned               push_index;
  logic                      error_head_ok;
  logic                      slots_ok;

  assign running = run && scan_run;

  always_comb begin
    busy  = todo != '0 || ref_slot_valid != '0;
    live  = pass && busy;
    due   = wait_count == 0;
    start = running && settled >= SettleCycles && (!pass_started || (due && !live));
    late  = running && due && live && !late_seen;
    for (int k = 0; k < NumConv; k++) begin
      load[k] = running && (todo & conv_class[k]) != '0 && (!ref_slot_valid[k] || slot_pop[k]);
      load_index[k] = first_of(todo & conv_class[k]);
    end
    push          = running && (todo & error_class) != '0 && error_level != ErrDepth;
    push_index    = first_of(todo & error_class);

    error_head_ok = error_level != 0 && err == entry_error[error_index[0]];
    slots_ok      = 1'b1;
    for (int k = 0; k < NumConv; k++) begin
      if (slot_valid[k] && slot_job[k] != entry_job[slot_index[k]]) begin
        slots_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_start, u_dut.start == start, clk_i, rst_n)
  `MPSN_ASSERT(p_pass_alone, u_dut.start |-> !live, clk_i, rst_n)
  `MPSN_ASSERT(p_error_valid, err_valid == (error_level != 0), clk_i, rst_n)
  `MPSN_ASSERT(p_error_head, err_valid |-> error_head_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_overrun, overrun == overrun_expect, clk_i, rst_n)
  `MPSN_ASSERT(p_parity, parity == parity_expect, clk_i, rst_n)
  `MPSN_ASSERT(p_active, active == live, clk_i, rst_n)
  `MPSN_ASSERT(p_idle, idle == (ref_slot_valid == '0 && error_level == 0), clk_i, rst_n)
  `MPSN_ASSERT(p_slot_valid, slot_valid == ref_slot_valid, clk_i, rst_n)
  `MPSN_ASSERT(p_slot_job, slot_valid != '0 |-> slots_ok, clk_i, rst_n)

  int unsigned attempts[NumProps];
  string names[NumProps] = '{
      "p_start",
      "p_pass_alone",
      "p_error_valid",
      "p_error_head",
      "p_overrun",
      "p_parity",
      "p_active",
      "p_idle",
      "p_slot_valid",
      "p_slot_job"
  };

  // ===========================================================================
  // Reference update
  // ===========================================================================

  // Sampled at the edge, so every value is the one of the cycle that ends
  kind_e route_kind_write;
  laser_t route_laser_write;
  route_entry_t route_write_entry;
  logic rst_q;
  int unsigned passes;
  int unsigned overruns;
  int unsigned stops;
  int unsigned parity_errors;
  int unsigned jobs_taken;
  int unsigned errors_taken;

  task automatic clear_reference();
    settled        = 1;
    pass_started   = 1'b0;
    pass           = 1'b0;
    late_seen      = 1'b0;
    wait_count     = 0;
    todo           = '0;
    ref_slot_valid = '0;
    error_level    = 0;
    overrun_expect = 1'b0;
    parity_expect  = 1'b0;
    for (int i = 0; i < ScanDepth; i++) begin
      shadow[i] = '0;
    end
    for (int kind = 0; kind < 2; kind++) begin
      for (int l = 0; l < NumLasers; l++) begin
        route_q[kind][l] = '0;
      end
    end
  endtask

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    if (!rst_n) begin
      clear_reference();
    end else begin
      automatic logic                      do_start = start;
      automatic logic                      do_late = late;
      automatic logic                      do_busy = busy;
      automatic logic        [NumConv-1:0] do_load = load;
      automatic logic                      do_push = push;
      automatic int unsigned               do_push_index = push_index;
      automatic entry_set_t                dispatched = '0;
      automatic int unsigned               do_load_index              [NumConv] = load_index;

      if (rst_q) begin
        attempts[0]++;
        attempts[1] += 32'(u_dut.start);
        attempts[2]++;
        attempts[3] += 32'(err_valid);
        attempts[4]++;
        attempts[5]++;
        attempts[6]++;
        attempts[7]++;
        attempts[8]++;
        attempts[9] += 32'(slot_valid != '0);
      end
      stops += 32'(!running && todo != '0);
      parity_errors += 32'(parity);
      errors_taken += 32'(err_pop);
      for (int k = 0; k < NumConv; k++) begin
        jobs_taken += 32'(slot_pop[k]);
      end

      // Dispatch
      for (int k = 0; k < NumConv; k++) begin
        if (do_load[k]) begin
          dispatched[do_load_index[k]] = 1'b1;
        end
      end
      if (do_push) begin
        dispatched[do_push_index] = 1'b1;
      end

      // Pass
      if (!running) begin
        pass_started = 1'b0;
        pass         = 1'b0;
        late_seen    = 1'b0;
        todo         = '0;
      end else if (do_start) begin
        pass_started = 1'b1;
        pass         = 1'b1;
        late_seen    = 1'b0;
        for (int i = 0; i < ScanDepth; i++) begin
          todo[i] = i < 32'(length);
        end
        passes++;
      end else begin
        if (!do_busy) begin
          pass = 1'b0;
        end
        if (do_late) begin
          late_seen = 1'b1;
          overruns++;
        end
        todo = todo & ~dispatched;
      end
      if (do_start) begin
        wait_count = 32'(period) - 1;
      end else if (wait_count != 0) begin
        wait_count--;
      end
      overrun_expect = do_late;
      parity_expect  = do_push && parity_class[do_push_index];

      // Slots and error queue
      for (int k = 0; k < NumConv; k++) begin
        if (do_load[k]) begin
          slot_index[k] = do_load_index[k];
        end
        ref_slot_valid[k] = (ref_slot_valid[k] && !slot_pop[k]) || do_load[k];
      end
      if (err_pop && error_level != 0) begin
        for (int e = 1; e < ErrDepth; e++) begin
          error_index[e-1] = error_index[e];
        end
        error_level--;
      end
      if (do_push) begin
        error_index[error_level] = do_push_index;
        error_level++;
      end

      // Tables
      if (list_wr || route_wr) begin
        settled = 1;
      end else if (settled < SettleCycles) begin
        settled++;
      end
      if (list_wr) begin
        shadow[list_wr_index] = list_wr_data;
      end
      if (route_wr && 32'(route_laser_write) < NumLasers) begin
        route_q[route_kind_write][route_laser_write] = route_write_entry;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // A session writes the tables and settings while the unit is stopped and
  // idle, then runs the scan, and ends with a stop at a random cycle. The
  // converters take their slots after a conversion time of their own, and
  // the pipeline takes the error queue at a rate of its own.
  int unsigned convert_left[NumConv];
  int unsigned pop_rate;
  logic        stop;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  // Most writes name one of a few lasers, so that the list meets the routes
  // just written
  localparam int unsigned NumHot = (NumLasers < 4) ? NumLasers : 4;

  function automatic laser_t pick_laser();
    if (chance(700)) begin
      return laser_t'($urandom_range(NumHot - 1));
    end
    return chance(800) ? laser_t'($urandom_range(NumLasers - 1)) : laser_t'($urandom);
  endfunction

  function automatic route_entry_t pick_route();
    route_entry_t entry;
    entry.route.enable = !chance(80);
    entry.route.conv   = conv_id_t'(chance(60) ? $urandom_range(7) : $urandom_range(NumConv - 1));
    entry.route.mux    = mux_t'($urandom);
    entry.route.avg    = avg_t'($urandom);
    entry.parity       = (^entry.route) ^ chance(120);
    return entry;
  endfunction

  function automatic scan_entry_t pick_entry();
    scan_entry_t entry;
    entry.kind  = kind_e'($urandom_range(1));
    entry.laser = pick_laser();
    return entry;
  endfunction

  // Pops of the edge to come, after the conversion time of each slot
  task automatic drive_pops();
    for (int k = 0; k < NumConv; k++) begin
      slot_pop[k] = 1'b0;
      if (slot_valid[k]) begin
        if (convert_left[k] == 0) begin
          slot_pop[k]     = 1'b1;
          convert_left[k] = stop ? 0 : (chance(300) ? 0 : $urandom_range(40, 1));
        end else begin
          convert_left[k]--;
        end
      end
    end
    err_pop = err_valid && (stop || chance(pop_rate));
  endtask

  task automatic cycle();
    @(negedge clk_i);
    list_wr  = 1'b0;
    route_wr = 1'b0;
    drive_pops();
  endtask

  task automatic configure();
    int unsigned writes;
    run      = 1'b0;
    scan_run = chance(500);
    while (!idle) begin
      cycle();
    end
    writes = $urandom_range(8, 1);
    for (int w = 0; w < writes; w++) begin
      cycle();
      route_wr          = 1'b1;
      route_kind_write  = kind_e'($urandom_range(1));
      route_laser_write = pick_laser();
      route_write_entry = pick_route();
    end
    writes = chance(200) ? ScanDepth : $urandom_range(12, 1);
    for (int w = 0; w < writes; w++) begin
      cycle();
      list_wr = 1'b1;
      list_wr_index = (writes == ScanDepth) ? scan_idx_t'(w) :
          scan_idx_t'(chance(700) ? $urandom_range(7) : $urandom);
      list_wr_data = pick_entry();
    end
    case ($urandom_range(
        9
    ))
      0: length = '0;
      1: length = scan_len_t'(ScanDepth);
      2, 3, 4: length = scan_len_t'($urandom_range(8, 1));
      default: length = scan_len_t'($urandom_range(ScanDepth));
    endcase
    case ($urandom_range(
        4
    ))
      0: period = period_t'($urandom_range(3, 1));
      1: period = period_t'($urandom_range(60, 4));
      default: period = period_t'($urandom_range(1200, 100));
    endcase
    pop_rate = chance(300) ? 30 : 600;
    cycle();
  endtask

  task automatic session();
    int unsigned left;
    if (chance(700)) begin
      configure();
    end
    run      = 1'b1;
    scan_run = 1'b1;
    left     = $urandom_range(4000, 50);
    for (int c = 0; c < left && !stop; c++) begin
      cycle();
    end

    // A stop clears one of the two, and sometimes the scan starts again at
    // once without new settings
    if (chance(500)) begin
      run = 1'b0;
    end else begin
      scan_run = 1'b0;
    end
    left = $urandom_range(20, 1);
    for (int c = 0; c < left; c++) begin
      cycle();
    end
  endtask

  logic reset_due;

  initial begin
    done_o            = 1'b0;
    ok_o              = 1'b0;
    rst_n             = 1'b0;
    run               = 1'b0;
    scan_run          = 1'b0;
    length            = '0;
    period            = period_t'(100);
    list_wr           = 1'b0;
    list_wr_index     = '0;
    list_wr_data      = '0;
    list_rd_index     = '0;
    route_wr          = 1'b0;
    route_kind_write  = KindPower;
    route_laser_write = '0;
    route_write_entry = '0;
    slot_pop          = '0;
    err_pop           = 1'b0;
    pop_rate          = 600;
    stop              = 1'b0;
    passes            = 0;
    overruns          = 0;
    stops             = 0;
    parity_errors     = 0;
    jobs_taken        = 0;
    errors_taken      = 0;
    for (int k = 0; k < NumConv; k++) begin
      convert_left[k] = 0;
    end
    for (int p = 0; p < NumProps; p++) begin
      attempts[p] = 0;
    end
    clear_reference();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    fork
      begin
        while (!stop) begin
          session();
        end
        run      = 1'b0;
        scan_run = 1'b0;
        repeat (Drain) cycle();
      end
      begin
        // Cycle count, with a reset in mid-run now and then
        for (int step = 0; step < Cycles; step++) begin
          @(posedge clk_i);
          if (step > 1000 && step < Cycles - 1000 && chance(1) && chance(50)) begin
            @(negedge clk_i);
            rst_n = 1'b0;
            repeat ($urandom_range(3, 1)) @(negedge clk_i);
            rst_n = 1'b1;
          end
        end
        stop = 1'b1;
      end
    join

    ok_o = idle && !active && passes > 10 && overruns > 0 && stops > 0 &&
        parity_errors > 0 && jobs_taken > 0 && errors_taken > 0;
    $display("scan props, %0d converters, %0d lasers: %0d passes, %0d late, %0d stopped cycles,",
             NumConv, NumLasers, passes, overruns, stops);
    $display("  %0d jobs and %0d errors taken, %0d parity errors", jobs_taken, errors_taken,
             parity_errors);
    for (int p = 0; p < NumProps; p++) begin
      $display("  %s: %0d attempts with the antecedent true", names[p], attempts[p]);
      if (attempts[p] == 0) begin
        ok_o = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_adcseq_scan_props_tb;

  logic       clk;
  logic [3:0] done;
  logic [3:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_adcseq_scan_props_harness #(
      .NumConv  (4),
      .NumLasers(16)
  ) u_default (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_adcseq_scan_props_harness #(
      .NumConv  (2),
      .NumLasers(2)
  ) u_proof (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  mpsn_adcseq_scan_props_harness #(
      .NumConv  (8),
      .NumLasers(64)
  ) u_large (
      .clk_i (clk),
      .done_o(done[2]),
      .ok_o  (ok[2])
  );

  mpsn_adcseq_scan_props_harness #(
      .NumConv  (1),
      .NumLasers(1)
  ) u_small (
      .clk_i (clk),
      .done_o(done[3]),
      .ok_o  (ok[3])
  );

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&ok) begin
      $display("TEST PASSED");
    end else begin
      $display("a property was never attempted, a case was never met or a pass was left");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

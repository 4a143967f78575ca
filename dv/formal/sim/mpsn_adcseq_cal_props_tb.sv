// =============================================================================
// mpsn_adcseq_cal_props_tb.sv : Result pipeline properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_cal_props_harness
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 4,
    parameter int unsigned AdcW    = 12,
    parameter int unsigned Cycles  = 40000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned NumSources = NumConv + 2;
  localparam int unsigned LockSource = NumConv;
  localparam int unsigned ScanSource = NumConv + 1;
  localparam int unsigned IdW = $bits(scan_entry_t);
  localparam int unsigned NumIds = 1 << IdW;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned Budget = 7;
  localparam int unsigned WaitMax = NumConv + 1;
  localparam int unsigned ConvGap = 20;
  localparam int unsigned NumHot = 16;
  localparam int unsigned NumProps = 15;

  logic                        rst_n;
  logic       [NumSources-1:0] res_valid;
  result_t                     res              [NumSources];
  logic       [NumSources-1:0] res_pop;
  logic                        host_rd;
  logic                        host_wr;
  logic       [      SrcW-1:0] host_index;
  cal_t                        host_wdata;
  logic                        host_flip;
  logic                        host_rd_valid;
  cal_entry_t                  host_rd_data;
  logic                        init;
  logic                        lock_valid;
  tag_t                        lock_tag;
  logic       [      AdcW-1:0] lock_data;
  logic                        lock_error;
  logic                        safe_valid;
  laser_t                      safe_laser;
  logic                        safe_kind;
  logic       [      AdcW-1:0] safe_data;
  logic                        safe_error;
  logic                        parity;
  logic                        clamp;
  logic                        lock_error_event;
  logic                        scan_error_event;
  logic                        idle;

  mpsn_adcseq_cal #(
      .NumConv(NumConv),
      .AdcW   (AdcW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .res_valid_i     (res_valid),
      .res_i           (res),
      .res_pop_o       (res_pop),
      .host_rd_i       (host_rd),
      .host_wr_i       (host_wr),
      .host_index_i    (host_index),
      .host_wdata_i    (host_wdata),
      .host_flip_i     (host_flip),
      .host_rd_valid_o (host_rd_valid),
      .host_rd_data_o  (host_rd_data),
      .init_o          (init),
      .lock_rsp_valid_o(lock_valid),
      .lock_rsp_tag_o  (lock_tag),
      .lock_rsp_data_o (lock_data),
      .lock_rsp_error_o(lock_error),
      .safe_valid_o    (safe_valid),
      .safe_laser_o    (safe_laser),
      .safe_kind_o     (safe_kind),
      .safe_data_o     (safe_data),
      .safe_error_o    (safe_error),
      .parity_o        (parity),
      .clamp_o         (clamp),
      .lock_error_o    (lock_error_event),
      .scan_error_o    (scan_error_event),
      .idle_o          (idle)
  );

  // ===========================================================================
  // Reference calibration
  // ===========================================================================

  // Written from the formula with integer division, so it shares no
  // arithmetic with the pipeline
  function automatic logic [AdcW-1:0] calibrate(sample_t mean, cal_t cal, output logic clamped);
    longint difference;
    longint product;
    longint numerator;
    longint quotient;
    longint full;
    difference = longint'(mean) - longint'($signed(cal.offset));
    product    = difference * longint'(cal.gain);
    numerator  = product + 8192;
    quotient   = numerator / 16384;
    if (numerator < 0 && quotient * 16384 != numerator) begin
      quotient = quotient - 1;
    end
    full    = (longint'(1) << AdcW) - 1;
    clamped = quotient < 0 || quotient > full;
    if (quotient < 0) begin
      return '0;
    end
    if (quotient > full) begin
      return AdcW'(full);
    end
    return AdcW'(quotient);
  endfunction

  function automatic logic even_parity(cal_entry_t entry);
    int ones = 0;
    for (int b = 0; b < $bits(cal_entry_t); b++) begin
      ones += 32'(entry[b]);
    end
    return ones % 2 == 0;
  endfunction

  cal_entry_t shadow[CalDepth];

  task automatic shadow_reset();
    for (int s = 0; s < CalDepth; s++) begin
      shadow[s].cal.offset = '0;
      shadow[s].cal.gain   = 16'h4000;
      shadow[s].parity     = 1'b1;
    end
  endtask

  // ===========================================================================
  // Results in flight
  // ===========================================================================

  typedef struct {
    logic            live;
    client_e         client;
    tag_t            id;
    int unsigned     pop_cycle;
    logic            in_error;
    logic            exp_error;
    logic [AdcW-1:0] exp_data;
  } flight_t;

  flight_t                      flight          [    NumIds];
  logic        [    NumIds-1:0] id_busy;
  int unsigned                  cycle;
  int unsigned                  live_count;
  int unsigned                  wait_count      [NumSources];
  int unsigned                  host_wait;
  int unsigned                  since_good      [   NumConv];
  logic                         pace_ok;
  logic        [NumSources-1:0] pop_seen;
  logic                         host_answered;
  int unsigned                  parity_exp;
  int unsigned                  parity_seen;
  int unsigned                  clamp_exp;
  int unsigned                  clamp_seen;
  int unsigned                  lock_err_exp;
  int unsigned                  lock_err_seen;
  int unsigned                  scan_err_exp;
  int unsigned                  scan_err_seen;
  int unsigned                  good_samples;
  int unsigned                  parity_samples;

  // Checks of the current cycle against the results in flight
  logic        [       IdW-1:0] lock_key;
  logic        [       IdW-1:0] safe_key;
  logic                         leave;
  logic                         leave_known;
  logic                         leave_port;
  logic                         leave_tag;
  logic                         leave_in_error;
  logic                         leave_error_ok;
  logic                         leave_sample_ok;
  logic                         leave_good;
  logic                         budget_ok;
  logic                         wait_ok;
  logic                         any_waiting;
  flight_t                      leaving;

  assign lock_key = lock_tag[IdW-1:0];
  assign safe_key = {safe_kind, safe_laser};
  assign leave    = lock_valid || safe_valid;

  always_comb begin
    leaving = lock_valid ? flight[lock_key] : flight[safe_key];
    leave_known = leaving.live;
    leave_port = lock_valid ? leaving.client == ClientLock : leaving.client == ClientSafety;
    leave_tag = !lock_valid || lock_tag == leaving.id;
    leave_in_error = leave && leaving.live && leaving.in_error;
    leave_error_ok = lock_valid ? lock_error && lock_data == '0 : safe_error && safe_data == '0;
    leave_good = leave && leaving.live && !leaving.in_error;
    leave_sample_ok = lock_valid ?
        lock_error == leaving.exp_error && lock_data == leaving.exp_data :
        safe_error == leaving.exp_error && safe_data == leaving.exp_data;
    budget_ok = 1'b1;
    for (int i = 0; i < NumIds; i++) begin
      if (flight[i].live && cycle - flight[i].pop_cycle > Budget) begin
        budget_ok = 1'b0;
      end
    end
    wait_ok     = 1'b1;
    any_waiting = res_valid != '0;
    for (int k = 0; k < NumSources; k++) begin
      if (wait_count[k] > WaitMax) begin
        wait_ok = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_pop_legal, $onehot0(res_pop) && (res_pop & ~res_valid) == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_work, res_valid != '0 |-> res_pop != '0, clk_i, rst_n)
  `MPSN_ASSERT(p_wait_bound, wait_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_once, leave |-> leave_known, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_budget, budget_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_port, leave && leave_known |-> leave_port, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_tag, lock_valid && leave_known |-> leave_tag, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_error, leave_in_error |-> leave_error_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_one_port, !(lock_valid && safe_valid), clk_i, rst_n)
  `MPSN_ASSERT(p_no_phantom, leave |-> live_count != 0, clk_i, rst_n)
  `MPSN_ASSERT(p_idle, idle == (live_count == 0), clk_i, rst_n)
  `MPSN_ASSERT(p_host_answer, host_rd_valid |-> host_rd && host_wait != 0, clk_i, rst_n)
  `MPSN_ASSERT(p_host_bound, host_rd && pace_ok |-> host_wait <= WaitMax, clk_i, rst_n)
  `MPSN_ASSERT(p_sample, leave_good |-> leave_sample_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_host_data, host_rd_valid |-> host_rd_data == shadow[host_index], clk_i, rst_n)

  int unsigned attempts[NumProps];
  string names[NumProps] = '{
      "p_pop_legal",
      "p_work",
      "p_wait_bound",
      "p_mark_once",
      "p_mark_budget",
      "p_mark_port",
      "p_mark_tag",
      "p_mark_error",
      "p_one_port",
      "p_no_phantom",
      "p_idle",
      "p_host_answer",
      "p_host_bound",
      "p_sample",
      "p_host_data"
  };

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // Sampled at the edge, so every value is the one of the cycle that ends
  logic rst_q;

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    pop_seen      = rst_n ? res_pop : '0;
    host_answered = rst_n && host_rd_valid;
    if (!rst_n) begin
      for (int i = 0; i < NumIds; i++) begin
        flight[i].live = 1'b0;
      end
      id_busy       = '0;
      live_count    = 0;
      host_wait     = 0;
      pace_ok       = 1'b1;
      parity_exp    = 0;
      parity_seen   = 0;
      clamp_exp     = 0;
      clamp_seen    = 0;
      lock_err_exp  = 0;
      lock_err_seen = 0;
      scan_err_exp  = 0;
      scan_err_seen = 0;
      for (int k = 0; k < NumSources; k++) begin
        wait_count[k] = 0;
      end
      for (int k = 0; k < NumConv; k++) begin
        since_good[k] = ConvGap;
      end
    end else begin
      if (rst_q) begin
        attempts[0] += 32'(any_waiting);
        attempts[1] += 32'(any_waiting);
        attempts[2] += 32'(any_waiting);
        attempts[3] += 32'(leave);
        attempts[4] += 32'(live_count != 0);
        attempts[5] += 32'(leave && leave_known);
        attempts[6] += 32'(lock_valid && leave_known);
        attempts[7] += 32'(leave_in_error);
        attempts[8] += 32'(leave);
        attempts[9] += 32'(leave);
        attempts[10] += 32'(live_count != 0);
        attempts[11] += 32'(host_rd_valid);
        attempts[12] += 32'(host_rd && pace_ok);
        attempts[13] += 32'(leave_good);
        attempts[14] += 32'(host_rd_valid);
      end

      // Events
      parity_seen += 32'(parity);
      clamp_seen += 32'(clamp);
      lock_err_seen += 32'(lock_error_event);
      scan_err_seen += 32'(scan_error_event);
      lock_err_exp += 32'(lock_valid && lock_error);
      scan_err_exp += 32'(safe_valid && safe_error);

      // Leaving results
      if (leave && leave_known) begin
        if (leave_good && !leaving.exp_error) begin
          good_samples++;
        end
        flight[lock_valid?lock_key : safe_key].live = 1'b0;
        id_busy[lock_valid?lock_key : safe_key] = 1'b0;
        live_count--;
      end

      // Popped results
      for (int k = 0; k < NumSources; k++) begin
        if (res_pop[k]) begin
          automatic logic [IdW-1:0] key = res[k].who.id[IdW-1:0];
          automatic cal_entry_t entry = shadow[res[k].src];
          automatic logic clamped;
          flight[key].live      = 1'b1;
          flight[key].client    = res[k].who.client;
          flight[key].id        = res[k].who.id;
          flight[key].pop_cycle = cycle;
          flight[key].in_error  = res[k].error;
          flight[key].exp_error = res[k].error || !even_parity(entry);
          flight[key].exp_data  = '0;
          live_count++;
          if (!res[k].error && !even_parity(entry)) begin
            parity_exp++;
            parity_samples++;
          end
          if (!flight[key].exp_error) begin
            flight[key].exp_data = calibrate(res[k].mean, entry.cal, clamped);
            clamp_exp += 32'(clamped);
          end
          if (k < NumConv && !res[k].error) begin
            if (since_good[k] < NumConv + 1) begin
              pace_ok = 1'b0;
            end
            since_good[k] = 0;
          end
        end
      end

      for (int k = 0; k < NumConv; k++) begin
        if (since_good[k] < ConvGap) begin
          since_good[k]++;
        end
      end
      for (int k = 0; k < NumSources; k++) begin
        wait_count[k] = (res_valid[k] && !res_pop[k]) ? wait_count[k] + 1 : 0;
      end
      host_wait = (host_rd && !host_rd_valid) ? host_wait + 1 : 0;
    end
    cycle++;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Each converter input holds one result and each error queue four. A
  // converter ends a good conversion at most every ConvGap cycles, and a
  // failed one gives an error result in every free cycle.
  typedef enum int {
    PhaseTraffic,
    PhaseBurst,
    PhaseQuiet
  } phase_e;

  result_t                queue       [NumSources] [QueueDepth];
  int unsigned            level       [NumSources];
  int unsigned            since_load  [   NumConv];
  int unsigned            failed_left [   NumConv];
  logic        [SrcW-1:0] hot         [    NumHot];
  phase_e                 phase;
  int unsigned            phase_left;
  int unsigned            writes_left;
  int unsigned            reset_left;
  logic                   stop;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  always_comb begin
    for (int k = 0; k < NumSources; k++) begin
      res_valid[k] = level[k] != 0;
      res[k]       = queue[k][0];
    end
  end

  function automatic logic [IdW-1:0] take_id();
    int unsigned start = $urandom_range(NumIds - 1);
    for (int i = 0; i < NumIds; i++) begin
      automatic int unsigned key = (start + i) % NumIds;
      if (!id_busy[key]) begin
        id_busy[key] = 1'b1;
        return IdW'(key);
      end
    end
    $fatal(1, "no free id");
    return '0;
  endfunction

  function automatic src_t pick_src();
    return chance(650) ? hot[$urandom_range(NumHot-1)] : src_t'($urandom_range(CalDepth - 1));
  endfunction

  function automatic sample_t pick_mean();
    int unsigned full = (1 << AdcW) - 1;
    int unsigned pick = $urandom_range(9);
    if (pick < 2) begin
      return '0;
    end
    if (pick < 4) begin
      return sample_t'(full);
    end
    if (pick < 5) begin
      return sample_t'($urandom_range(full, full - 8));
    end
    return sample_t'($urandom_range(full));
  endfunction

  function automatic cal_t pick_cal();
    cal_t cal;
    case ($urandom_range(
        5
    ))
      0: cal.offset = 16'h8000;
      1: cal.offset = 16'h7FFF;
      2: cal.offset = 16'hFFFF;
      3: cal.offset = '0;
      default: cal.offset = 16'($urandom);
    endcase
    case ($urandom_range(
        5
    ))
      0: cal.gain = '0;
      1: cal.gain = 16'hFFFF;
      2: cal.gain = 16'h4000;
      3: cal.gain = 16'h3FFF;
      default: cal.gain = 16'($urandom);
    endcase
    return cal;
  endfunction

  task automatic push(int unsigned k, logic error);
    result_t entry;
    logic [IdW-1:0] key = take_id();
    entry.error = error;
    entry.mean  = error ? '0 : pick_mean();
    entry.src   = pick_src();
    if (k == LockSource) begin
      entry.who.client = ClientLock;
    end else if (k == ScanSource) begin
      entry.who.client = ClientSafety;
    end else begin
      entry.who.client = client_e'($urandom_range(1));
    end
    entry.who.id = {(entry.who.client == ClientLock) ? 1'($urandom) : 1'b0, key};
    queue[k][level[k]] = entry;
    level[k]++;
  endtask

  task automatic drive_sources();
    int unsigned rate = (phase == PhaseBurst) ? 1000 : 150;
    for (int k = 0; k < NumConv; k++) begin
      since_load[k]++;
      if (stop || phase == PhaseQuiet || level[k] != 0) begin
        continue;
      end
      if (failed_left[k] != 0) begin
        push(k, 1'b1);
        failed_left[k]--;
        since_load[k] = 0;
      end else if (phase == PhaseBurst && !init) begin
        failed_left[k] = $urandom_range(40, 4);
      end else if (!init && since_load[k] >= ConvGap && chance(200)) begin
        push(k, chance(80));
        since_load[k] = 0;
      end
    end
    for (int k = NumConv; k < NumSources; k++) begin
      if (!stop && level[k] < QueueDepth && chance(rate)) begin
        push(k, 1'b1);
      end
    end
  endtask

  task automatic drive_host();
    host_wr = 1'b0;
    if (host_rd && host_answered) begin
      host_rd = 1'b0;
    end else if (!host_rd && !init && !stop && phase != PhaseQuiet && chance(60)) begin
      host_rd    = 1'b1;
      host_index = chance(500) ? hot[$urandom_range(NumHot - 1)] : src_t'($urandom);
    end
    if (phase == PhaseQuiet && writes_left != 0 && !host_rd && !init && !good_waiting()) begin
      host_wr    = 1'b1;
      host_index = chance(800) ? hot[$urandom_range(NumHot - 1)] : src_t'($urandom);
      host_wdata = pick_cal();
      host_flip  = chance(150);
      writes_left--;
    end
  endtask

  // Writes come with conversions stopped, while error results may still pass
  function automatic logic good_waiting();
    for (int k = 0; k < NumConv; k++) begin
      if (level[k] != 0) begin
        return 1'b1;
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      if (flight[i].live && !flight[i].in_error) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic apply_write();
    if (host_wr) begin
      shadow[host_index].cal    = host_wdata;
      shadow[host_index].parity = ^host_wdata ^ host_flip;
    end
  endtask

  task automatic next_phase();
    if (phase_left != 0) begin
      phase_left--;
      return;
    end
    if (phase == PhaseQuiet && writes_left != 0) begin
      return;
    end
    case ($urandom_range(
        9
    ))
      0, 1: begin
        phase       = PhaseQuiet;
        phase_left  = 0;
        writes_left = $urandom_range(12, 1);
      end
      2: begin
        phase      = PhaseBurst;
        phase_left = $urandom_range(300, 40);
      end
      default: begin
        phase      = PhaseTraffic;
        phase_left = $urandom_range(2000, 200);
      end
    endcase
  endtask

  initial begin
    done_o         = 1'b0;
    ok_o           = 1'b0;
    rst_n          = 1'b0;
    host_rd        = 1'b0;
    host_wr        = 1'b0;
    host_index     = '0;
    host_wdata     = '0;
    host_flip      = 1'b0;
    stop           = 1'b0;
    cycle          = 0;
    reset_left     = 0;
    phase          = PhaseQuiet;
    phase_left     = 0;
    writes_left    = 3 * NumHot;
    good_samples   = 0;
    parity_samples = 0;
    for (int p = 0; p < NumProps; p++) begin
      attempts[p] = 0;
    end
    for (int k = 0; k < NumSources; k++) begin
      level[k] = 0;
      for (int e = 0; e < QueueDepth; e++) begin
        queue[k][e] = '0;
      end
    end
    for (int k = 0; k < NumConv; k++) begin
      since_load[k]  = ConvGap;
      failed_left[k] = 0;
    end
    for (int h = 0; h < NumHot; h++) begin
      hot[h] = src_t'($urandom);
    end
    shadow_reset();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int step = 0; step < Cycles + 400; step++) begin
      @(negedge clk_i);
      stop = step >= Cycles;

      // Pops and answers of the edge just past
      for (int k = 0; k < NumSources; k++) begin
        if (pop_seen[k]) begin
          for (int e = 1; e < QueueDepth; e++) begin
            queue[k][e-1] = queue[k][e];
          end
          level[k]--;
        end
      end
      apply_write();

      // Reset in mid-traffic now and then, which empties the sources too
      if (reset_left != 0) begin
        reset_left--;
        rst_n = reset_left == 0;
      end else if (step < Cycles * 3 / 4 && chance(1) && chance(200)) begin
        rst_n      = 1'b0;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) begin
        for (int k = 0; k < NumSources; k++) begin
          level[k] = 0;
        end
        for (int k = 0; k < NumConv; k++) begin
          failed_left[k] = 0;
        end
        host_rd     = 1'b0;
        host_wr     = 1'b0;
        phase       = PhaseQuiet;
        phase_left  = 0;
        writes_left = 2 * NumHot;
        shadow_reset();
        continue;
      end

      if (!stop) begin
        next_phase();
      end
      drive_sources();
      drive_host();
    end

    ok_o = live_count == 0 && pace_ok && good_samples > 0 && parity_samples > 0 &&
        parity_exp == parity_seen && clamp_exp == clamp_seen &&
        lock_err_exp == lock_err_seen && scan_err_exp == scan_err_seen;
    $display("cal props, %0d converters, AdcW %0d: %0d good samples, %0d parity errors", NumConv,
             AdcW, good_samples, parity_samples);
    $display("  events since the last reset: parity %0d of %0d, clamp %0d of %0d,", parity_seen,
             parity_exp, clamp_seen, clamp_exp);
    $display("  lock errors %0d of %0d, scan errors %0d of %0d, %0d left in flight", lock_err_seen,
             lock_err_exp, scan_err_seen, scan_err_exp, live_count);
    for (int p = 0; p < NumProps; p++) begin
      $display("  %s: %0d attempts with the antecedent true", names[p], attempts[p]);
      if (attempts[p] == 0) begin
        ok_o = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_adcseq_cal_props_tb;

  logic       clk;
  logic [2:0] done;
  logic [2:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_adcseq_cal_props_harness #(
      .NumConv(4),
      .AdcW   (12)
  ) u_default (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_adcseq_cal_props_harness #(
      .NumConv(8),
      .AdcW   (16)
  ) u_large (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  mpsn_adcseq_cal_props_harness #(
      .NumConv(1),
      .AdcW   (10)
  ) u_small (
      .clk_i (clk),
      .done_o(done[2]),
      .ok_o  (ok[2])
  );

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&ok) begin
      $display("TEST PASSED");
    end else begin
      $display("a property was never attempted, an event count or a sample count is wrong");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

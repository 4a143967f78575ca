// =============================================================================
// mpsn_adcseq_lock_props_tb.sv : Lock intake properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_lock_props_harness
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 4,
    parameter int unsigned NumChannels = 32,
    parameter int unsigned LockDepth   = 16,
    parameter bit          QueueWaits  = 1'b0,
    parameter int unsigned Cycles      = 40000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned NumTags = 1 << TagW;
  localparam int unsigned NumProps = 13;
  localparam int unsigned Drain = 400;

  typedef enum logic [1:0] {
    TagFree,
    TagHeld,
    TagQueued,
    TagError
  } tag_state_e;

  logic                       rst_n;
  logic                       run;
  logic                       req_valid;
  logic                       req_ready;
  chan_t                      req_chan;
  tag_t                       req_tag;
  chan_t                      route_chan;
  route_entry_t               route_entry;
  logic         [NumConv-1:0] job_valid;
  job_t                       job         [NumConv];
  logic         [NumConv-1:0] job_pop;
  logic                       err_valid;
  result_t                    err;
  logic                       err_pop;
  logic                       parity;
  logic                       idle;

  mpsn_adcseq_lock #(
      .NumConv    (NumConv),
      .NumChannels(NumChannels),
      .LockDepth  (LockDepth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .run_i        (run),
      .req_valid_i  (req_valid),
      .req_ready_o  (req_ready),
      .req_chan_i   (req_chan),
      .req_tag_i    (req_tag),
      .route_chan_o (route_chan),
      .route_entry_i(route_entry),
      .job_valid_o  (job_valid),
      .job_o        (job),
      .job_pop_i    (job_pop),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .err_pop_i    (err_pop),
      .parity_o     (parity),
      .idle_o       (idle)
  );

  // ===========================================================================
  // Route table
  // ===========================================================================

  // Rewritten at random while requests wait, so the decision can change
  route_entry_t table_q[NumChannels];

  assign route_entry = (32'(route_chan) < NumChannels) ? table_q[route_chan] : '0;

  // ===========================================================================
  // Reference
  // ===========================================================================

  // Every request carries a tag that no other request in flight carries, so
  // each one is followed from its transfer to its leaving
  tag_state_e                tag_state      [    NumTags];
  logic                      held;
  chan_t                     held_chan;
  tag_t                      held_tag;
  int unsigned               placed         [NumChannels];
  tag_t                      chan_tag       [NumChannels];
  mux_t                      chan_mux       [NumChannels];
  avg_t                      chan_avg       [NumChannels];
  chan_t                     queue          [    NumConv] [LockDepth];
  int unsigned               level          [    NumConv];
  tag_t                      error_tag      [   ErrDepth];
  chan_t                     error_chan     [   ErrDepth];
  int unsigned               error_level;

  route_t                    route;
  logic                      refuse;
  logic                      queued;
  logic                      taken;
  logic                      want_error;
  logic                      move;
  logic                      empty;
  logic                      error_head_ok;
  logic                      error_state_ok;
  logic                      error_tag_ok;
  logic        [NumConv-1:0] level_valid;
  logic                      heads_ok;
  logic                      pops_state_ok;
  logic                      pops_tag_ok;
  logic                      one_queued_ok;

  assign route = route_entry.route;

  always_comb begin
    refuse = !run || 32'(held_chan) >= NumChannels || (^route_entry) || !route.enable ||
        32'(route.conv) >= NumConv;
    queued = 32'(held_chan) < NumChannels && placed[held_chan] != 0;
    taken = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      if (job_pop[k] && job[k].src == src_t'({SrcLock, held_chan})) begin
        taken = 1'b1;
      end
    end
    want_error = refuse || (queued && !taken);
    if (want_error) begin
      move = held && error_level != ErrDepth;
    end else begin
      move = held && level[route.conv] != LockDepth;
    end

    empty         = !held && error_level == 0;
    heads_ok      = 1'b1;
    pops_state_ok = 1'b1;
    pops_tag_ok   = 1'b1;
    one_queued_ok = 1'b1;
    for (int k = 0; k < NumConv; k++) begin
      empty &= level[k] == 0;
      level_valid[k] = level[k] != 0;
      if (job_valid[k] && level[k] != 0 && (job[k].who.client != ClientLock ||
                                            job[k].src != src_t'({SrcLock, queue[k][0]}))) begin
        heads_ok = 1'b0;
      end
      if (job_pop[k]) begin
        automatic chan_t head = job[k].src[ChanW-1:0];
        if (tag_state[job[k].who.id] != TagQueued) begin
          pops_state_ok = 1'b0;
        end
        if (level[k] == 0 || job[k].who.id != chan_tag[queue[k][0]] ||
            job[k].mux != chan_mux[queue[k][0]] || job[k].avg != chan_avg[queue[k][0]]) begin
          pops_tag_ok = 1'b0;
        end
        if (32'(head) >= NumChannels || placed[head] != 1) begin
          one_queued_ok = 1'b0;
        end
        for (int other = 0; other < k; other++) begin
          if (job_pop[other] && job[other].src == job[k].src) begin
            one_queued_ok = 1'b0;
          end
        end
      end
    end

    error_head_ok = err.who.client == ClientLock && err.error && err.mean == '0 &&
        err.src == src_t'({SrcLock, error_chan[0]});
    error_state_ok = tag_state[err.who.id] == TagError;
    error_tag_ok = error_level != 0 && err.who.id == error_tag[0];
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  p_ready_reset :
  assert property (@(posedge clk_i) !rst_n |-> !req_ready)
  else $error("p_ready_reset failed");

  `MPSN_ASSERT(p_ready_low, !req_ready |-> held && !move, clk_i, rst_n)
  `MPSN_ASSERT(p_ready_high, req_ready |-> !held || move, clk_i, rst_n)
  `MPSN_ASSERT(p_error_valid, err_valid == (error_level != 0), clk_i, rst_n)
  `MPSN_ASSERT(p_error_head, err_valid |-> error_head_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_error, err_pop |-> error_state_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_error_tag, err_pop |-> error_tag_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_idle, idle == empty, clk_i, rst_n)
  `MPSN_ASSERT(p_job_valid, job_valid == level_valid, clk_i, rst_n)
  `MPSN_ASSERT(p_job_head, job_valid != '0 |-> heads_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_job, job_pop != '0 |-> pops_state_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_mark_job_tag, job_pop != '0 |-> pops_tag_ok, clk_i, rst_n)
  `MPSN_ASSERT(p_one_queued, job_pop != '0 |-> one_queued_ok, clk_i, rst_n)

  int unsigned attempts[NumProps];
  string names[NumProps] = '{
      "p_ready_reset",
      "p_ready_low",
      "p_ready_high",
      "p_error_valid",
      "p_error_head",
      "p_mark_error",
      "p_mark_error_tag",
      "p_idle",
      "p_job_valid",
      "p_job_head",
      "p_mark_job",
      "p_mark_job_tag",
      "p_one_queued"
  };

  // ===========================================================================
  // Reference update
  // ===========================================================================

  // Sampled at the edge, so every value is the one of the cycle that ends
  logic rst_q;
  logic transfer_seen;
  int unsigned replaced;
  int unsigned refused;
  int unsigned met;
  int unsigned waited_queue;
  int unsigned waited_error;
  int unsigned jobs_out;

  task automatic clear_reference();
    for (int t = 0; t < NumTags; t++) begin
      tag_state[t] = TagFree;
    end
    held        = 1'b0;
    error_level = 0;
    for (int c = 0; c < NumChannels; c++) begin
      placed[c] = 0;
    end
    for (int k = 0; k < NumConv; k++) begin
      level[k] = 0;
    end
  endtask

  always @(posedge clk_i) begin
    rst_q <= rst_n;
    transfer_seen = rst_n && req_valid && req_ready;
    if (!rst_n) begin
      attempts[0]++;
      clear_reference();
    end else begin
      automatic logic   do_move = move;
      automatic logic   do_error = want_error;
      automatic logic   do_refuse = refuse;
      automatic logic   do_taken = taken;
      automatic logic   do_queued = queued;
      automatic route_t do_route = route;

      if (rst_q) begin
        attempts[1] += 32'(!req_ready);
        attempts[2] += 32'(req_ready);
        attempts[3] += 1;
        attempts[4] += 32'(err_valid);
        attempts[5] += 32'(err_pop);
        attempts[6] += 32'(err_pop);
        attempts[7] += 1;
        attempts[8] += 1;
        attempts[9] += 32'(job_valid != '0);
        attempts[10] += 32'(job_pop != '0);
        attempts[11] += 32'(job_pop != '0);
        attempts[12] += 32'(job_pop != '0);
        waited_queue += 32'(!req_ready && !want_error);
        waited_error += 32'(!req_ready && want_error);
      end

      // Jobs taken, with the channel and tag the unit shows
      for (int k = 0; k < NumConv; k++) begin
        if (job_pop[k] && level[k] != 0) begin
          automatic chan_t head = job[k].src[ChanW-1:0];
          tag_state[job[k].who.id] = TagFree;
          if (32'(head) < NumChannels && placed[head] != 0) begin
            placed[head]--;
          end
          for (int e = 1; e < LockDepth; e++) begin
            queue[k][e-1] = queue[k][e];
          end
          level[k]--;
          jobs_out++;
        end
      end

      // Error results taken
      if (err_pop && error_level != 0) begin
        tag_state[err.who.id] = TagFree;
        for (int e = 1; e < ErrDepth; e++) begin
          error_tag[e-1]  = error_tag[e];
          error_chan[e-1] = error_chan[e];
        end
        error_level--;
      end

      // Decision
      if (do_move) begin
        if (do_error) begin
          error_chan[error_level] = held_chan;
          if (do_refuse) begin
            error_tag[error_level] = held_tag;
            refused++;
          end else begin
            error_tag[error_level]         = chan_tag[held_chan];
            tag_state[chan_tag[held_chan]] = TagError;
            chan_tag[held_chan]            = held_tag;
            chan_mux[held_chan]            = do_route.mux;
            chan_avg[held_chan]            = do_route.avg;
            replaced++;
          end
          tag_state[error_tag[error_level]] = TagError;
          if (!do_refuse) begin
            tag_state[held_tag] = TagQueued;
          end
          error_level++;
        end else begin
          queue[do_route.conv][level[do_route.conv]] = held_chan;
          level[do_route.conv]++;
          placed[held_chan]++;
          chan_tag[held_chan] = held_tag;
          chan_mux[held_chan] = do_route.mux;
          chan_avg[held_chan] = do_route.avg;
          tag_state[held_tag] = TagQueued;
          met += 32'(do_queued && do_taken);
        end
      end

      // Request register
      if (transfer_seen) begin
        held               = 1'b1;
        held_chan          = req_chan;
        held_tag           = req_tag;
        tag_state[req_tag] = TagHeld;
      end else if (do_move) begin
        held = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  typedef enum int {
    PhaseFlow,
    PhaseSlow,
    PhaseHot,
    PhaseStopped
  } phase_e;

  localparam int unsigned NumHot = (NumChannels < 3) ? NumChannels : 3;

  phase_e      phase;
  int unsigned phase_left;
  int unsigned reset_left;
  chan_t       hot        [NumHot];
  logic        stop;

  function automatic logic chance(int unsigned per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic route_entry_t pick_route();
    route_entry_t entry;
    entry.route.enable = !chance(60);
    entry.route.conv   = conv_id_t'(chance(50) ? $urandom_range(7) : $urandom_range(NumConv - 1));
    entry.route.mux    = mux_t'($urandom);
    entry.route.avg    = avg_t'($urandom);
    entry.parity       = (^entry.route) ^ chance(40);
    return entry;
  endfunction

  function automatic tag_t free_tag();
    int unsigned start = $urandom_range(NumTags - 1);
    for (int i = 0; i < NumTags; i++) begin
      automatic int unsigned t = (start + i) % NumTags;
      if (tag_state[t] == TagFree) begin
        return tag_t'(t);
      end
    end
    $fatal(1, "no free tag");
    return '0;
  endfunction

  task automatic new_request();
    int unsigned pick = $urandom_range(99);
    req_valid = 1'b1;
    req_tag   = free_tag();
    if (pick < 4) begin
      req_chan = chan_t'($urandom);
    end else if (phase == PhaseHot || pick < 40) begin
      req_chan = hot[$urandom_range(NumHot-1)];
    end else begin
      req_chan = chan_t'($urandom_range(NumChannels - 1));
    end
  endtask

  task automatic next_phase();
    if (phase_left != 0) begin
      phase_left--;
      return;
    end
    case ($urandom_range(
        9
    ))
      0: begin
        phase      = PhaseStopped;
        phase_left = $urandom_range(200, 20);
      end
      1, 2: begin
        phase      = PhaseSlow;
        phase_left = $urandom_range(1500, 200);
      end
      3, 4: begin
        phase      = PhaseHot;
        phase_left = $urandom_range(1500, 200);
      end
      default: begin
        phase      = PhaseFlow;
        phase_left = $urandom_range(2000, 200);
      end
    endcase
  endtask

  task automatic drive();
    int unsigned pop_rate;
    int unsigned req_rate;
    pop_rate = (phase == PhaseSlow) ? 40 : (phase == PhaseHot) ? 250 : 600;
    req_rate = (phase == PhaseStopped) ? 300 : 700;
    if (stop) begin
      pop_rate = 1000;
    end

    run = phase != PhaseStopped || chance(5);
    if (chance(20)) begin
      table_q[$urandom_range(NumChannels-1)] = pick_route();
    end

    if (transfer_seen) begin
      req_valid = 1'b0;
    end
    if (!req_valid && !stop && chance(req_rate)) begin
      new_request();
    end

    for (int k = 0; k < NumConv; k++) begin
      job_pop[k] = job_valid[k] && chance(pop_rate);
    end
    err_pop = err_valid && chance(pop_rate);
  endtask

  initial begin
    done_o       = 1'b0;
    ok_o         = 1'b0;
    rst_n        = 1'b0;
    run          = 1'b0;
    req_valid    = 1'b0;
    req_chan     = '0;
    req_tag      = '0;
    job_pop      = '0;
    err_pop      = 1'b0;
    stop         = 1'b0;
    reset_left   = 0;
    phase        = PhaseFlow;
    phase_left   = 100;
    replaced     = 0;
    refused      = 0;
    met          = 0;
    waited_queue = 0;
    waited_error = 0;
    jobs_out     = 0;
    for (int p = 0; p < NumProps; p++) begin
      attempts[p] = 0;
    end
    for (int c = 0; c < NumChannels; c++) begin
      table_q[c] = pick_route();
    end
    for (int h = 0; h < NumHot; h++) begin
      hot[h] = chan_t'($urandom_range(NumChannels - 1));
    end
    clear_reference();
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int step = 0; step < Cycles + Drain; step++) begin
      @(negedge clk_i);
      stop = step >= Cycles;

      // Reset in mid-traffic now and then, which drops every request
      if (reset_left != 0) begin
        reset_left--;
        rst_n = reset_left == 0;
      end else if (!stop && chance(1) && chance(100)) begin
        rst_n      = 1'b0;
        reset_left = $urandom_range(3, 1);
      end
      if (!rst_n) begin
        req_valid = 1'b0;
        job_pop   = '0;
        err_pop   = 1'b0;
        continue;
      end

      if (!stop) begin
        next_phase();
      end else begin
        phase = PhaseFlow;
      end
      drive();
    end

    // A queue fills only with more channels on a converter than its depth
    ok_o = empty && !req_valid && replaced > 0 && refused > 0 && met > 0 &&
        (waited_queue > 0 || !QueueWaits) && waited_error > 0;
    for (int t = 0; t < NumTags; t++) begin
      if (tag_state[t] != TagFree) begin
        ok_o = 1'b0;
      end
    end
    $display("lock props, %0d converters, %0d channels, depth %0d: %0d jobs, %0d refused,",
             NumConv, NumChannels, LockDepth, jobs_out, refused);
    $display("  %0d replaced, %0d meetings with a take, %0d cycles waiting on a queue,", replaced,
             met, waited_queue);
    $display("  %0d waiting on the error queue, %0s left in flight", waited_error,
             empty ? "none" : "some");
    for (int p = 0; p < NumProps; p++) begin
      $display("  %s: %0d attempts with the antecedent true", names[p], attempts[p]);
      if (attempts[p] == 0) begin
        ok_o = 1'b0;
      end
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_adcseq_lock_props_tb;

  logic       clk;
  logic [4:0] done;
  logic [4:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_adcseq_lock_props_harness #(
      .NumConv    (4),
      .NumChannels(32),
      .LockDepth  (16)
  ) u_default (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_adcseq_lock_props_harness #(
      .NumConv    (2),
      .NumChannels(3),
      .LockDepth  (2),
      .QueueWaits (1'b1)
  ) u_proof (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  mpsn_adcseq_lock_props_harness #(
      .NumConv    (2),
      .NumChannels(8),
      .LockDepth  (2),
      .QueueWaits (1'b1)
  ) u_shallow (
      .clk_i (clk),
      .done_o(done[2]),
      .ok_o  (ok[2])
  );

  mpsn_adcseq_lock_props_harness #(
      .NumConv    (8),
      .NumChannels(64),
      .LockDepth  (16)
  ) u_large (
      .clk_i (clk),
      .done_o(done[3]),
      .ok_o  (ok[3])
  );

  mpsn_adcseq_lock_props_harness #(
      .NumConv    (1),
      .NumChannels(1),
      .LockDepth  (2)
  ) u_small (
      .clk_i (clk),
      .done_o(done[4]),
      .ok_o  (ok[4])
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
      $display("a property was never attempted, a case was never met or a request was left");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// =============================================================================
// mpsn_wlock_engine_tb.sv : Wavelength-lock engine testbench with context model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_wlock_engine_tb #(
    parameter int unsigned NumChannels = 32
);

  import mpsn_wlock_pkg::*;
  import mpsn_wlock_model_pkg::*;

  localparam realtime ClockHalf   = 1.111;
  localparam int      WbStages    = 8;
  localparam int      NumTargets  = 12;
  localparam int      NumCommands = 6;
  localparam int      RingPeak    = 3000;
  localparam real     RingHalf    = 256.0;

  // Mode targets of the command matrix, MOVE split by its asker
  typedef enum int {
    TgtOff,
    TgtQueued,
    TgtMoveSweep,
    TgtMoveLocking,
    TgtMoveManual,
    TgtMoveOff,
    TgtSweep,
    TgtLocking,
    TgtLocked,
    TgtHold,
    TgtManual,
    TgtFault
  } target_e;

  // ===========================================================================
  // Clock and device
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   ev_valid;
  event_t                 ev;
  logic                   ev_ready;
  logic                   host_valid;
  host_op_t               host_op;
  logic                   host_ready;
  logic                   host_done;
  word_t                  host_rdata;
  profile_t [NumProfiles-1:0] profiles;
  logic                   init_done;
  logic [NumChannels-1:0] inflight;
  logic                   cmd_admit;
  chan_t                  cmd_chan;
  logic                   wb_valid;
  chan_t                  wb_chan;
  logic [1:0]             wb_class;
  logic                   wb_token_release;
  logic                   wb_code_valid;
  code_t                  wb_code;
  events_t                wb_events;
  logic                   wb_locked;

  initial clk = 1'b0;
  always #(ClockHalf) clk = ~clk;

  mpsn_wlock_engine #(
      .NumChannels(NumChannels)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ev_valid_i        (ev_valid),
      .ev_i              (ev),
      .ev_ready_o        (ev_ready),
      .host_valid_i      (host_valid),
      .host_op_i         (host_op),
      .host_ready_o      (host_ready),
      .host_done_o       (host_done),
      .host_rdata_o      (host_rdata),
      .profiles_i        (profiles),
      .init_done_o       (init_done),
      .inflight_o        (inflight),
      .cmd_admit_o       (cmd_admit),
      .cmd_chan_o        (cmd_chan),
      .wb_valid_o        (wb_valid),
      .wb_chan_o         (wb_chan),
      .wb_class_o        (wb_class),
      .wb_token_release_o(wb_token_release),
      .wb_code_valid_o   (wb_code_valid),
      .wb_code_o         (wb_code),
      .wb_events_o       (wb_events),
      .wb_locked_o       (wb_locked)
  );

  int     errors;
  longint cycle;
  bit     trace;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // Cycle watchdog
  longint watchdog;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 1_000_000;
    wait (cycle >= watchdog);
    fail($sformatf("watchdog expired after %0d cycles", watchdog));
    $display("TEST FAILED");
    $finish;
  end

  // ===========================================================================
  // Model state
  // ===========================================================================

  wlock_chan_model ctx          [NumChannels];
  class_e          classes      [NumChannels];
  longint          last_admit   [NumChannels];
  admitted_t       stage1       [$];
  wb_slot_t        writebacks   [$];
  int              wb_host_ids  [$];
  longint          release_cycle;
  bit              was_reset;
  bit              token_held;
  int              token_holder;
  int              host_ready_mode;
  bit              host_admit_prev;
  bit              host_ready_seen;

  // Stimulus state
  event_t          evq          [$];
  host_op_t        hostq        [$];
  int              hostq_ids    [$];
  bit              host_on;
  host_op_t        host_cur;
  int              host_cur_id;
  longint          host_on_since;
  longint          host_next_ok;
  int              next_host_id;
  bit              host_finished[int];
  word_t           host_results [int];
  profile_t        prof_drive   [NumProfiles];
  bit              serve        [NumChannels];
  bit              hold_line    [NumChannels];
  bit              carried      [NumChannels];
  int              resonance    [NumChannels];
  int unsigned     ev_permille;
  int unsigned     miss_permille;
  int unsigned     eager_permille;
  int unsigned     serve_next;

  // Coverage of the plan
  bit              cmd_hit      [NumTargets][NumCommands];
  int              fault_hit    [8];
  int              event_hit    [NumEvents];
  int              n_ops;
  int              n_wb;
  int              n_code_writes;
  int              n_grant_released;
  int              n_hold_enter;
  int              n_hold_leave;
  int              n_head_waits;
  int              n_host_waits;
  int              n_reads;
  int              n_back_to_back;
  longint          last_admit_cycle;

  function automatic bit busy(int unsigned chan);
    return cycle - last_admit[chan] <= WbStages;
  endfunction

  function automatic bit queued(int unsigned chan);
    foreach (evq[i]) if (evq[i].chan == chan) return 1'b1;
    return 1'b0;
  endfunction

  function automatic target_e target_of(chan_state_t st);
    case (st.mode)
      ModeOff:     return TgtOff;
      ModeQueued:  return TgtQueued;
      ModeMove: begin
        case (st.asker)
          ModeSweep:   return TgtMoveSweep;
          ModeLocking: return TgtMoveLocking;
          ModeManual:  return TgtMoveManual;
          default:     return TgtMoveOff;
        endcase
      end
      ModeSweep:   return TgtSweep;
      ModeLocking: return TgtLocking;
      ModeLocked:  return TgtLocked;
      ModeHold:    return TgtHold;
      ModeManual:  return TgtManual;
      default:     return TgtFault;
    endcase
  endfunction

  function automatic model_op_t op_of_event(event_t e);
    model_op_t op;
    op.kind      = e.kind;
    op.chan      = e.chan;
    op.hold      = e.hold;
    op.grant     = e.grant;
    op.sample    = e.sample;
    op.reg_index = WinCfg;
    op.wdata     = '0;
    return op;
  endfunction

  function automatic model_op_t op_of_host(host_op_t h);
    model_op_t op;
    op.kind      = h.kind;
    op.chan      = h.chan;
    op.hold      = 1'b0;
    op.grant     = 1'b0;
    op.sample    = '0;
    op.reg_index = h.reg_index;
    op.wdata     = h.wdata;
    return op;
  endfunction

  function automatic void model_reset();
    foreach (ctx[c]) begin
      ctx[c].reset();
      classes[c]    = ClassNone;
      last_admit[c] = -1000;
      carried[c]    = 1'b0;
    end
    stage1.delete();
    writebacks.delete();
    foreach (wb_host_ids[i]) begin
      host_results[wb_host_ids[i]]  = '0;
      host_finished[wb_host_ids[i]] = 1'b1;
    end
    wb_host_ids.delete();
    evq.delete();
    token_held      = 1'b0;
    token_holder    = -1;
    host_admit_prev = 1'b0;
    host_ready_seen = 1'b0;
    if (host_on) begin
      hostq.push_front(host_cur);
      hostq_ids.push_front(host_cur_id);
    end
    host_on = 1'b0;
  endfunction

  // ===========================================================================
  // Ring response seen by the monitor photodiode
  // ===========================================================================

  function automatic sample_t ring_sample(int unsigned chan);
    real detune;
    real power;
    int  value;
    detune = (real'(ctx[chan].st.code) - real'(resonance[chan])) / RingHalf;
    power  = real'(RingPeak) / (1.0 + detune * detune);
    value  = int'(power) + int'($urandom_range(0, 4)) - 2;
    if (value < 0) value = 0;
    return sample_t'(value);
  endfunction

  // ===========================================================================
  // Admission, stage 1 and write-back checks
  // ===========================================================================

  task automatic apply_stage1();
    admitted_t   entry;
    wb_slot_t    slot;
    chan_state_t prior;
    chan_cfg_t   prior_cfg;
    int unsigned ends;
    profile_t    live [NumProfiles];
    if (stage1.size() == 0 || stage1[0].admit != cycle - 1) return;
    entry  = stage1.pop_front();
    prior = ctx[entry.op.chan].st;
    if (entry.op.kind == OpCommand && entry.op.wdata[2:0] >= 1 && entry.op.wdata[2:0] <= 6) begin
      cmd_hit[target_of(prior)][entry.op.wdata[2:0] - 1] = 1'b1;
    end
    slot.cycle  = entry.admit + WbStages;
    foreach (live[p]) live[p] = profiles[p];
    ends        = ctx[entry.op.chan].update_ends;
    prior_cfg   = ctx[entry.op.chan].cfg;
    slot.result = ctx[entry.op.chan].apply(entry.op, live);
    writebacks.push_back(slot);
    note_transition(entry.op, prior, ctx[entry.op.chan].st, slot.result);
    if (ctx[entry.op.chan].update_ends != ends) begin
      note_servo(entry.op, prior, ctx[entry.op.chan].st, prior_cfg, live[prior_cfg.profile]);
    end
    if (trace) begin
      $display("TRACE   [%0d] %s chan %0d hold %b grant %b sample %0d reg %0d data %h: %s -> %s bias %0d code %s%h events %b release %b",
               cycle, op_name(entry.op.kind), entry.op.chan, entry.op.hold, entry.op.grant,
               entry.op.sample, entry.op.reg_index, entry.op.wdata, mode_name(prior.mode),
               mode_name(ctx[entry.op.chan].st.mode), ctx[entry.op.chan].st.bias,
               slot.result.code_valid ? "new " : "", ctx[entry.op.chan].st.code, slot.result.events,
               slot.result.token_release);
    end
  endtask

  function automatic void note_transition(model_op_t op, chan_state_t prior, chan_state_t later,
                                          model_wb_t result);
    if (later.mode == ModeFault && prior.mode != ModeFault) fault_hit[later.fault]++;
    for (int i = 0; i < NumEvents; i++) if (result.events[i]) event_hit[i]++;
    if (result.code_valid) n_code_writes++;
    if (op.kind == OpTick && op.grant && result.token_release) n_grant_released++;
    if (later.mode == ModeHold && prior.mode != ModeHold) n_hold_enter++;
    if (prior.mode == ModeHold && later.mode != ModeHold) n_hold_leave++;
  endfunction

  task automatic check_writeback();
    wb_slot_t slot;
    model_wb_t r;
    int id;
    if (writebacks.size() > 0 && writebacks[0].cycle == cycle) begin
      slot = writebacks.pop_front();
      r    = slot.result;
      n_wb++;
      if (wb_valid !== 1'b1) begin
        fail($sformatf("write-back of %s on channel %0d missing", op_name(r.kind), r.chan));
      end else begin
        if (wb_chan !== chan_t'(r.chan))
          fail($sformatf("wb_chan_o expected %0d seen %0d", r.chan, wb_chan));
        if (wb_class !== r.cls)
          fail($sformatf("wb_class_o of %s chan %0d expected %0d seen %0d", op_name(r.kind), r.chan,
                         r.cls, wb_class));
        if (wb_token_release !== r.token_release)
          fail($sformatf("wb_token_release_o of %s chan %0d expected %b seen %b", op_name(r.kind),
                         r.chan, r.token_release, wb_token_release));
        if (wb_code_valid !== r.code_valid)
          fail($sformatf("wb_code_valid_o of %s chan %0d expected %b (code %h) seen %b (code %h)",
                         op_name(r.kind), r.chan, r.code_valid, r.code, wb_code_valid, wb_code));
        else if (r.code_valid && wb_code !== r.code)
          fail($sformatf("wb_code_o of %s chan %0d expected %h seen %h", op_name(r.kind), r.chan,
                         r.code, wb_code));
        if (wb_events !== r.events)
          fail($sformatf("wb_events_o of %s chan %0d expected %b seen %b", op_name(r.kind), r.chan,
                         r.events, wb_events));
        if (wb_locked !== r.locked)
          fail($sformatf("wb_locked_o of %s chan %0d expected %b seen %b", op_name(r.kind), r.chan,
                         r.locked, wb_locked));
        if (host_done !== r.host)
          fail($sformatf("host_done_o of %s chan %0d expected %b seen %b", op_name(r.kind), r.chan,
                         r.host, host_done));
        else if (r.kind == OpRead && ((host_rdata ^ r.rdata) & r.rmask) !== '0)
          fail($sformatf("host_rdata_o of chan %0d register %0d expected %h (mask %h) seen %h",
                         r.chan, r.reg_index, r.rdata, r.rmask, host_rdata));
      end
      classes[r.chan] = r.cls;
      if (r.token_release) begin
        token_held   = 1'b0;
        token_holder = -1;
      end
      if (r.host) begin
        id = wb_host_ids.pop_front();
        host_results[id]  = r.rdata;
        host_finished[id] = 1'b1;
        if (r.kind == OpRead) n_reads++;
      end
    end else begin
      if (wb_valid !== 1'b0) fail($sformatf("write-back of channel %0d not expected", wb_chan));
      if (host_done !== 1'b0) fail("host_done_o without a host write-back");
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic event_t make_event(op_kind_e kind, int unsigned chan, bit hold, bit grant,
                                        sample_t sample);
    event_t e;
    e.kind   = kind;
    e.chan   = chan_t'(chan);
    e.hold   = hold;
    e.grant  = grant;
    e.sample = sample;
    return e;
  endfunction

  // What the scheduler would send the channel at its slot
  function automatic bit serve_event(int unsigned chan, output event_t e);
    bit grant;
    grant = 1'b0;
    if (hold_line[chan] != carried[chan] || classes[chan] inside {ClassTick, ClassQueue}) begin
      // The scheduler grants only with hold_i unchanged. Now and then a grant
      // rides on a hold change as well, which the engine must release.
      grant = (classes[chan] == ClassQueue) && !token_held &&
              (hold_line[chan] == carried[chan] || $urandom_range(0, 2) == 0);
      if (grant) begin
        token_held   = 1'b1;
        token_holder = chan;
      end
      e             = make_event(OpTick, chan, hold_line[chan], grant, '0);
      carried[chan] = hold_line[chan];
      return 1'b1;
    end
    if (classes[chan] == ClassSample) begin
      if ($urandom_range(0, 999) < miss_permille) e = make_event(OpMissing, chan, carried[chan], 1'b0, '0);
      else e = make_event(OpSample, chan, carried[chan], 1'b0, ring_sample(chan));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void auto_serve();
    event_t      e;
    int unsigned chan;
    int          lead;
    if (host_on && cycle - host_on_since > 24) return;
    if ($urandom_range(0, 999) >= ev_permille) return;
    // An eager event goes to a channel still in the engine, so the head
    // waits for its write-back
    lead = ($urandom_range(0, 999) < eager_permille) ? $urandom_range(1, 3) : 0;
    for (int i = 0; i < NumChannels; i++) begin
      chan = (serve_next + i) % NumChannels;
      if (serve[chan] && !queued(chan) && cycle + 1 - last_admit[chan] > WbStages - lead &&
          (lead == 0 || cycle + 1 - last_admit[chan] <= WbStages) && !(stage1.size() > 0 && stage1[0].op.chan == chan)) begin
        if (serve_event(chan, e)) begin
          evq.push_back(e);
          serve_next = (chan + 1) % NumChannels;
          return;
        end
      end
    end
  endfunction

  function automatic void present_host();
    if (host_on || hostq.size() == 0 || cycle + 1 < host_next_ok) return;
    host_on       = 1'b1;
    host_cur      = hostq.pop_front();
    host_cur_id   = hostq_ids.pop_front();
    host_on_since = cycle;
  endfunction

  // ===========================================================================
  // Clock edge: checks, then the inputs of the next cycle
  // ===========================================================================

  always @(posedge clk) begin
    bit                     init_exp;
    bit                     take_ev;
    bit                     take_host;
    logic [NumChannels-1:0] flight;
    model_op_t              op;

    cycle++;
    if (rst_n !== 1'b1) begin
      if (rst_n === 1'b0) was_reset = 1'b1;
      model_reset();
      release_cycle = cycle + 1;
      ev_valid   <= 1'b0;
      host_valid <= 1'b0;
      foreach (prof_drive[p]) profiles[p] <= prof_drive[p];
    end else if (was_reset) begin
      init_exp  = cycle >= release_cycle + NumChannels;
      take_ev   = ev_valid && init_exp && !busy(ev.chan);
      take_host = !ev_valid && host_valid && init_exp && !busy(host_op.chan);

      // Admission
      if (init_done !== init_exp) fail($sformatf("init_done_o expected %b seen %b", init_exp, init_done));
      if (ev_valid && ev_ready !== take_ev)
        fail($sformatf("ev_ready_o for %s of channel %0d expected %b seen %b", op_name(ev.kind),
                       ev.chan, take_ev, ev_ready));
      if (ev_valid && !take_ev && init_exp) n_head_waits++;
      if (host_valid && !take_host && init_exp) n_host_waits++;
      if (cmd_admit !== (take_host && host_op.kind == OpCommand))
        fail($sformatf("cmd_admit_o expected %b seen %b", take_host && host_op.kind == OpCommand,
                       cmd_admit));
      else if (cmd_admit && cmd_chan !== host_op.chan)
        fail($sformatf("cmd_chan_o expected %0d seen %0d", host_op.chan, cmd_chan));

      // A registered host_ready_o answers one cycle after the admission,
      // which the first host operation decides for the whole run
      if (host_ready_mode < 0) begin
        if (host_ready === 1'b1) begin
          if (take_host) host_ready_mode = 0;
          else if (host_admit_prev) host_ready_mode = 1;
          else fail("host_ready_o without an admitted host operation");
        end else if (host_admit_prev && !host_ready_seen) begin
          fail("host_ready_o missing for an admitted host operation");
        end
      end else if (host_ready_mode == 0 && host_ready !== take_host) begin
        fail($sformatf("host_ready_o expected %b seen %b", take_host, host_ready));
      end else if (host_ready_mode == 1 && host_ready !== host_admit_prev) begin
        fail($sformatf("host_ready_o a cycle after admission expected %b seen %b", host_admit_prev,
                       host_ready));
      end
      host_ready_seen = take_host && host_ready === 1'b1;
      host_admit_prev = take_host;

      if (take_ev || take_host) begin
        op = take_ev ? op_of_event(ev) : op_of_host(host_op);
        last_admit[op.chan] = cycle;
        stage1.push_back('{admit: cycle, op: op});
        if (take_host) wb_host_ids.push_back(host_cur_id);
        if (last_admit_cycle == cycle - 1) n_back_to_back++;
        last_admit_cycle = cycle;
        n_ops++;
      end
      // An event entering now is not in the vector, since the scheduler still
      // counts it as queued in this cycle
      for (int c = 0; c < NumChannels; c++) flight[c] = busy(c) && !(take_ev && last_admit[c] == cycle);
      if (inflight !== flight) fail($sformatf("inflight_o expected %h seen %h", flight, inflight));

      apply_stage1();
      check_writeback();

      // Next inputs
      if (take_ev) void'(evq.pop_front());
      if (take_host) begin
        host_on      = 1'b0;
        host_next_ok = cycle + 2;
      end
      auto_serve();
      present_host();
      ev_valid   <= evq.size() > 0;
      ev         <= (evq.size() > 0) ? evq[0] : make_event(OpSample, 0, 1'b0, 1'b0, '0);
      host_valid <= host_on;
      host_op    <= host_cur;
      foreach (prof_drive[p]) profiles[p] <= prof_drive[p];
    end
  end

  // ===========================================================================
  // Tasks for the tests
  // ===========================================================================

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic host(op_kind_e kind, int unsigned chan, win_reg_e index, word_t data,
                      output word_t rdata);
    host_op_t h;
    int       id;
    h.kind      = kind;
    h.chan      = chan_t'(chan);
    h.reg_index = index;
    h.wdata     = data;
    id          = next_host_id++;
    hostq.push_back(h);
    hostq_ids.push_back(id);
    while (!host_finished.exists(id)) @(posedge clk);
    rdata = host_results[id];
    host_finished.delete(id);
    host_results.delete(id);
  endtask

  task automatic command(int unsigned chan, cmd_e cmd);
    word_t unused;
    host(OpCommand, chan, WinCommand, word_t'(cmd), unused);
  endtask

  task automatic configure(int unsigned chan, win_reg_e index, word_t data);
    word_t unused;
    host(OpWrite, chan, index, data, unused);
  endtask

  task automatic read_window(int unsigned chan, win_reg_e index);
    word_t unused;
    host(OpRead, chan, index, '0, unused);
  endtask

  // Queues events of one channel directly, outside the automatic serving
  task automatic inject(event_t e);
    evq.push_back(e);
    while (queued(e.chan) || busy(e.chan)) @(posedge clk);
    cycles(1);
  endtask

  // Waits until the channel's operations have written back
  task automatic settle(int unsigned chan);
    while (queued(chan) || busy(chan) || (stage1.size() > 0 && stage1[0].op.chan == chan))
      @(posedge clk);
    cycles(1);
  endtask

  task automatic wait_target(int unsigned chan, target_e target, int limit, output bit reached);
    reached = 1'b0;
    for (int i = 0; i < limit; i++) begin
      if (target_of(ctx[chan].st) == target) begin
        reached = 1'b1;
        return;
      end
      @(posedge clk);
    end
  endtask

  function automatic word_t window_word(int lo, int hi);
    return {16'(hi), 16'(lo)};
  endfunction

  function automatic int clip(int value);
    return (value < 0) ? 0 : ((value > 65535) ? 65535 : value);
  endfunction

  // Sweep of 9 steps around the resonance, parked just below its start
  task automatic setup_channel(int unsigned chan, int res, int unsigned profile);
    resonance[chan] = res;
    configure(chan, WinCfg, word_t'(profile << 4));
    configure(chan, WinWindow, window_word(0, 65535));
    configure(chan, WinSweep, window_word(clip(res - 128), clip(res + 128)));
    configure(chan, WinPark, window_word(clip(res - 150), clip(res + 40)));
  endtask

  `include "mpsn_wlock_engine_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string test;
    foreach (ctx[c]) ctx[c] = new();
    foreach (prof_drive[p]) prof_drive[p] = ProfileDefault;
    rst_n           = 1'b1;
    ev_valid        = 1'b0;
    ev              = '0;
    host_valid      = 1'b0;
    host_op         = '0;
    foreach (prof_drive[p]) profiles[p] = prof_drive[p];
    host_ready_mode = -1;
    ev_permille     = 1000;
    miss_permille   = 0;
    eager_permille  = 0;
    last_admit_cycle = -10;
    foreach (serve[c]) begin
      serve[c]     = 1'b0;
      hold_line[c] = 1'b0;
      resonance[c] = 32768;
    end
    if (!$value$plusargs("test=%s", test)) test = "random";
    trace = $test$plusargs("trace");

    // A high start then a fall before the first clock edge gives the
    // asynchronous reset an edge to act on, whatever the random start
    #(ClockHalf / 2);
    rst_n = 1'b0;
    cycles(3);
    @(negedge clk);
    rst_n = 1'b1;

    case (test)
      "directed": test_directed();
      "random":   test_random();
      "servo":    test_servo();
      default:    fail($sformatf("unknown test %s", test));
    endcase

    cycles(40);
    $display("INFO    %0d cycles", cycle);
    $display("INFO    %0d operations, %0d write-backs, %0d code writes, %0d window reads", n_ops,
             n_wb, n_code_writes, n_reads);
    $display("INFO    %0d update ends, %0d sweep ends, %0d grants released at once",
             n_update_ends(), n_sweep_ends(), n_grant_released);
    $display("INFO    %0d hold entries, %0d hold exits, %0d head waits, %0d host waits, %0d back-to-back admissions",
             n_hold_enter, n_hold_leave, n_head_waits, n_host_waits, n_back_to_back);
    $display("INFO    events LOCKED %0d UNLOCKED %0d REACQUIRE %0d FAULT %0d", event_hit[EvLocked],
             event_hit[EvUnlocked], event_hit[EvReacquire], event_hit[EvFault]);
    $display("INFO    faults NO_PEAK %0d RAIL %0d SIGNAL %0d ADC %0d", fault_hit[FaultNoPeak],
             fault_hit[FaultRail], fault_hit[FaultSignal], fault_hit[FaultAdc]);
    case (host_ready_mode)
      0:       $display("INFO    host_ready_o in the admission cycle");
      1:       $display("INFO    host_ready_o a cycle after admission");
      default: $display("INFO    host_ready_o never seen");
    endcase
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("wlock engine test failed");
    end
    $finish;
  end

endmodule

// Builds of other channel counts
module mpsn_wlock_engine_tb_ch1;
  mpsn_wlock_engine_tb #(.NumChannels(1)) tb ();
endmodule

module mpsn_wlock_engine_tb_ch64;
  mpsn_wlock_engine_tb #(.NumChannels(64)) tb ();
endmodule

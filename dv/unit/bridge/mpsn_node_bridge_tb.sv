// =============================================================================
// mpsn_node_bridge_tb.sv : instrument bridge testbench with register model
// =============================================================================

`timescale 1ns / 1ps

module mpsn_node_bridge_tb;

  import mpsn_pkg::*;

  localparam realtime CoreHalf = 1.111;
  localparam realtime InstHalf = 4.444;
  localparam int WatchdogCycles = 3_000_000;
  localparam int AnswerLimit = 20_000;
  localparam int NumRegs = 16;
  localparam int ClearOnRead = 5;
  localparam int TimeoutLong = 1024;
  localparam int ReadyLimit = 64;
  localparam int OrphanEdges = 1;
  localparam int StopLimit = 64;
  localparam realtime SlowHalf = 50.0;

  typedef logic [InstRegW-1:0] inst_addr_t;

  typedef enum int {
    AccRead,
    AccWrite,
    AccReset
  } acc_kind_e;

  typedef struct {
    acc_kind_e  kind;
    inst_addr_t addr;
    word_t      data;
    logic       effect;
    int         raised;
  } access_t;

  typedef struct {
    int         id;
    pkt_op_e    op;
    inst_addr_t addr;
    word_t      word0;
    word_t      word1;
    int         orphaned;
  } treq_t;

  // ===========================================================================
  // Clocks, resets and device
  // ===========================================================================

  logic               clk;
  logic               rst_n;
  logic               inst_clk;
  logic               inst_rst_n;
  logic               req_valid;
  bridge_req_t        req;
  logic               req_ready;
  logic               rsp_valid;
  bridge_rsp_t        rsp;
  logic        [15:0] timeout;
  logic               stalled;
  logic               inst_reset;
  logic               inst_req;
  logic               inst_write;
  inst_addr_t         inst_addr;
  word_t              inst_wdata;
  logic               inst_ack;
  word_t              inst_rdata;
  logic               inst_side_effect;

  bit                 inst_clk_run;
  bit                 inst_clk_stopped;
  bit                 inst_steady;
  realtime            inst_half;
  realtime            last_rise_time;

  initial clk = 1'b0;
  always #(CoreHalf) clk = ~clk;

  // The instrument clock is stopped low, and its half periods wander so that
  // the two clocks meet at every phase. A steady clock rises exactly one half
  // period after it is started.
  function automatic realtime wander();
    return inst_steady ? 0.0 : real'($urandom_range(0, 400)) / 1000.0;
  endfunction

  initial begin
    inst_clk  = 1'b0;
    inst_half = InstHalf;
    forever begin
      if (!inst_clk_run) begin
        inst_clk_stopped = 1'b1;
        wait (inst_clk_run);
        inst_clk_stopped = 1'b0;
      end
      #(inst_half + wander());
      inst_clk       = 1'b1;
      last_rise_time = $realtime;
      #(inst_half + wander());
      inst_clk = 1'b0;
    end
  end

  mpsn_node_bridge dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_ready_o       (req_ready),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .timeout_i         (timeout),
      .stalled_o         (stalled),
      .inst_reset_o      (inst_reset),
      .inst_clk_i        (inst_clk),
      .inst_rst_ni       (inst_rst_n),
      .inst_req_o        (inst_req),
      .inst_write_o      (inst_write),
      .inst_addr_o       (inst_addr),
      .inst_wdata_o      (inst_wdata),
      .inst_ack_i        (inst_ack),
      .inst_rdata_i      (inst_rdata),
      .inst_side_effect_i(inst_side_effect)
  );

  int errors;
  int cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Instrument model
  // ===========================================================================

  word_t       regs              [NumRegs];
  int unsigned wait_left;
  int unsigned ack_min;
  int unsigned ack_max;
  access_t     acc_log           [      $];
  bit          applied           [ word_t];
  int          inst_resets;
  realtime     last_ack_time;
  realtime     inst_reset_time;
  realtime     last_edge_time;
  int          raise_edge;
  int          raise_count;
  int          inst_edges;
  realtime     accept_time;
  realtime     raise_latency_min;
  realtime     raise_latency_max;
  bit          measure;
  int          settle_cycles;
  logic        req_prev;
  logic        ack_prev;
  logic        write_prev;
  inst_addr_t  addr_prev;
  word_t       wdata_prev;

  function automatic inst_addr_t reg_addr(int index);
    return inst_addr_t'(15'h0040 + 15'(index * 7));
  endfunction

  function automatic int reg_index(inst_addr_t addr);
    for (int i = 0; i < NumRegs; i++) begin
      if (reg_addr(i) == addr) return i;
    end
    return -1;
  endfunction

  function automatic word_t reset_value(int index);
    return 32'hA500_0000 | word_t'(index);
  endfunction

  function automatic int unsigned next_delay();
    return $urandom_range(ack_min, ack_max);
  endfunction

  int inst_index;

  assign inst_index       = reg_index(inst_addr);
  assign inst_ack         = inst_req && (wait_left == 0);
  assign inst_rdata       = (inst_index >= 0) ? regs[inst_index] : 32'hDEAD_BEEF;
  assign inst_side_effect = inst_req && !inst_write && (inst_index == ClearOnRead);

  // The instrument registers share the instrument reset
  initial
    forever begin
      access_t a;
      @(negedge inst_rst_n);
      a = '{kind: AccReset, addr: '0, data: '0, effect: 1'b0, raised: inst_edges};
      acc_log.push_back(a);
      inst_resets++;
      inst_reset_time = $realtime;
      settle_cycles   = 0;
    end

  initial
    forever begin
      @(posedge inst_clk or negedge inst_rst_n);
      if (!inst_rst_n) begin
        for (int i = 0; i < NumRegs; i++) regs[i] <= reset_value(i);
        wait_left <= next_delay();
        req_prev = 1'b0;
        ack_prev = 1'b0;
      end else begin
        // Port held from raise to acknowledge
        if (req_prev && !ack_prev) begin
          if (inst_req !== 1'b1) fail("inst_req_o dropped before its acknowledge");
          else if (inst_write !== write_prev || inst_addr !== addr_prev ||
                 inst_wdata !== wdata_prev) begin
            fail("instrument command changed before its acknowledge");
          end
        end
        // Raised at the previous edge
        if (inst_req && !(req_prev && !ack_prev)) begin
          raise_edge = inst_edges;
          raise_count++;
          if (measure) begin
            realtime latency;
            latency = last_edge_time - accept_time;
            if (latency < raise_latency_min) raise_latency_min = latency;
            if (latency > raise_latency_max) raise_latency_max = latency;
          end
        end
        last_edge_time = $realtime;
        inst_edges++;

        req_prev   = inst_req;
        ack_prev   = inst_ack;
        write_prev = inst_write;
        addr_prev  = inst_addr;
        wdata_prev = inst_wdata;

        if (inst_req === 1'b1 && inst_ack) begin
          access_t a;
          if (inst_index < 0) begin
            fail($sformatf("access to unmapped address %h", inst_addr));
          end else if (inst_write) begin
            if (applied.exists(inst_wdata)) begin
              fail($sformatf("write %h applied twice", inst_wdata));
            end
            applied[inst_wdata] = 1'b1;
            a = '{
                kind: AccWrite,
                addr: inst_addr,
                data: inst_wdata,
                effect: 1'b0,
                raised: raise_edge
            };
            acc_log.push_back(a);
            regs[inst_index] <= inst_wdata;
          end else begin
            a = '{
                kind: AccRead,
                addr: inst_addr,
                data: inst_rdata,
                effect: inst_side_effect,
                raised: raise_edge
            };
            acc_log.push_back(a);
            if (inst_index == ClearOnRead) regs[inst_index] <= '0;
          end
          last_ack_time = $realtime;
          wait_left <= next_delay();
        end else if (inst_req === 1'b1 && wait_left > 0) begin
          wait_left <= wait_left - 1;
        end
      end
    end

  // ===========================================================================
  // Reference register file and scoreboard
  // ===========================================================================

  word_t             ref_regs              [NumRegs];
  treq_t             orphans               [      $];
  treq_t             cur;
  bit                cur_valid;
  treq_t             pending;
  int                next_id;
  logic       [27:0] serial;

  int                count_ok;
  int                count_mismatch;
  int                count_timeout;
  int                count_reset;
  int                count_orphan_done;
  int                count_orphan_lost;
  int                count_stalled;
  int                count_effect;
  int                count_cas_write;
  int                count_applied_stalled;
  int                count_stall_after_ack;
  realtime           stall_time;

  node_code_e        last_code;
  bit                last_stalled;

  function automatic void reference_reset();
    for (int i = 0; i < NumRegs; i++) ref_regs[i] = reset_value(i);
  endfunction

  // Checks an instrument access against the reference and applies it
  function automatic void apply(access_t a);
    int index;
    if (a.kind == AccReset) begin
      reference_reset();
      return;
    end
    index = reg_index(a.addr);
    if (index < 0) return;
    if (a.kind == AccRead) begin
      if (a.data !== ref_regs[index]) begin
        fail($sformatf("register %h read %h, reference %h", a.addr, a.data, ref_regs[index]));
      end
      if (a.effect !== (index == ClearOnRead)) fail("side effect flag wrong");
      if (index == ClearOnRead) ref_regs[index] = '0;
    end else begin
      ref_regs[index] = a.data;
    end
  endfunction

  // Whether access a is step 'step' of request r, given the reference
  function automatic bit step_matches(treq_t r, int step, access_t a);
    if (a.kind == AccReset || a.addr != r.addr) return 1'b0;
    if (step == 0) begin
      if (r.op == PktWrite) return (a.kind == AccWrite) && (a.data == r.word0);
      return a.kind == AccRead;
    end
    return (r.op == PktCas) && (a.kind == AccWrite) && (a.data == r.word1);
  endfunction

  int orphan_ptr;
  int orphan_step;

  // Takes one access for the orphans, in order; false when none can own it
  function automatic bit orphan_take(access_t a);
    while (orphan_ptr < orphans.size()) begin
      treq_t o;
      o = orphans[orphan_ptr];
      if (step_matches(o, orphan_step, a)) begin
        // The write of a compare-and-write follows its read, so only the read
        // counts as a raise
        if ((orphan_step == 0) && (a.raised > o.orphaned + OrphanEdges)) begin
          fail($sformatf(
               "access at %h raised %0d instrument cycles after the ring-side reset",
               a.addr,
               a.raised - o.orphaned
               ));
        end
        if (orphan_step == 0 && o.op == PktCas && ref_regs[reg_index(a.addr)] == o.word0) begin
          orphan_step = 1;
        end else begin
          orphan_ptr++;
          orphan_step = 0;
        end
        count_orphan_done++;
        apply(a);
        return 1'b1;
      end
      orphan_ptr++;
      orphan_step = 0;
    end
    return 1'b0;
  endfunction

  function automatic int nonreset_count();
    int n;
    n = 0;
    foreach (acc_log[i]) if (acc_log[i].kind != AccReset) n++;
    return n;
  endfunction

  // Accesses left before the current request are owned by orphans
  function automatic void take_orphans(int keep);
    int n;
    n = nonreset_count() - keep;
    orphan_ptr = 0;
    orphan_step = 0;
    while (acc_log.size() > 0 && n > 0) begin
      access_t a;
      a = acc_log.pop_front();
      if (a.kind == AccReset) begin
        apply(a);
      end else begin
        n--;
        if (!orphan_take(a)) begin
          fail($sformatf("unexpected access kind %0d at %h data %h", a.kind, a.addr, a.data));
          apply(a);
        end
      end
    end
  endfunction

  function automatic void drain_resets();
    while (acc_log.size() > 0 && acc_log[0].kind == AccReset) apply(acc_log.pop_front());
  endfunction

  function automatic void finish_orphans();
    count_orphan_lost += orphans.size();
    orphans.delete();
  endfunction

  function automatic void check_response(bridge_rsp_t r);
    int    keep;
    int    index;
    word_t old;
    access_t a;

    last_code = r.code;
    index     = reg_index(cur.addr);

    case (r.code)
      NodeOk:          keep = (cur.op == PktCas) ? 2 : 1;
      NodeCasMismatch: keep = 1;
      NodeBridgeTmo:   keep = 0;
      NodeInstReset:   keep = -1;
      default: begin
        fail($sformatf("illegal response code %0d", r.code));
        return;
      end
    endcase

    // INST_RESET: whatever the current request did sits behind the orphans
    if (keep < 0) begin
      count_reset++;
      if (inst_resets == 0 || inst_reset_time < accept_time - 10.0) begin
        fail("INST_RESET without an instrument reset");
      end
      orphan_ptr  = 0;
      orphan_step = 0;
      while (acc_log.size() > 0) begin
        a = acc_log.pop_front();
        if (a.kind == AccReset) begin
          apply(a);
        end else if (!orphan_take(a)) begin
          acc_log.push_front(a);
          break;
        end
      end
      finish_orphans();
      for (int step = 0; step < 2 && acc_log.size() > 0; step++) begin
        a = acc_log[0];
        if (!step_matches(cur, step, a)) break;
        void'(acc_log.pop_front());
        old = ref_regs[index];
        apply(a);
        if (a.kind == AccWrite) begin
          // Allowed only when the instrument reset erased it afterwards
          bit erased;
          erased = 1'b0;
          foreach (acc_log[i]) if (acc_log[i].kind == AccReset) erased = 1'b1;
          if (!erased) fail($sformatf("INST_RESET for an applied write %h", a.data));
        end
        if (cur.op != PktCas || old != cur.word0) break;
      end
      drain_resets();
      if (acc_log.size() > 0) fail("access logged after INST_RESET");
      if (r.side_effect !== 1'b0 || r.data !== '0) fail("INST_RESET carries data");
      return;
    end

    if (nonreset_count() < keep) begin
      fail($sformatf(
           "response code %0d with %0d of %0d accesses logged", r.code, nonreset_count(), keep));
      return;
    end
    take_orphans(keep);
    finish_orphans();
    drain_resets();

    if (keep == 0) begin
      count_timeout++;
      if (r.side_effect !== 1'b0 || r.data !== '0) fail("BRIDGE_TIMEOUT carries data");
      return;
    end

    a = acc_log.pop_front();
    if (!step_matches(cur, 0, a)) begin
      fail($sformatf(
           "request %0d op %0d addr %h: wrong first access kind %0d addr %h data %h",
           cur.id,
           cur.op,
           cur.addr,
           a.kind,
           a.addr,
           a.data
           ));
    end
    old = ref_regs[index];
    apply(a);

    case (cur.op)
      PktWrite: begin
        if (r.code != NodeOk) fail("write ended CAS_MISMATCH");
        if (r.data !== '0 || r.side_effect !== 1'b0) fail("write response carries data");
      end
      PktCas: begin
        if (r.data !== old) fail($sformatf("CAS returned %h, expected %h", r.data, old));
        if (r.side_effect !== (index == ClearOnRead)) fail("CAS side effect flag wrong");
        if ((old == cur.word0) != (r.code == NodeOk)) begin
          fail($sformatf("CAS code %0d, old %h, compare %h", r.code, old, cur.word0));
        end
        if (r.code == NodeOk) begin
          count_cas_write++;
          drain_resets();
          a = acc_log.pop_front();
          if (!step_matches(cur, 1, a)) fail("CAS write missing or wrong");
          apply(a);
        end
      end
      default: begin
        if (r.code != NodeOk) fail("read ended CAS_MISMATCH");
        if (r.data !== old)
          fail($sformatf("read %h returned %h, expected %h", cur.addr, r.data, old));
        if (r.side_effect !== (index == ClearOnRead)) fail("read side effect flag wrong");
      end
    endcase
    if (r.side_effect) count_effect++;
    if (r.code == NodeOk) count_ok++;
    else count_mismatch++;
    if (r.code == NodeOk && last_stalled && cur.op != PktRead) count_applied_stalled++;
    if (r.code == NodeOk && last_stalled && last_ack_time < stall_time) count_stall_after_ack++;

    drain_resets();
    if (acc_log.size() > 0) fail("access logged after the response");
  endfunction

  // ===========================================================================
  // Core side monitor
  // ===========================================================================

  int unsigned cur_timeout;
  int          since_accept;
  int          inst_low_cycles;
  bit          stop_seen;
  realtime     stop_latency_max;
  realtime     answer_latency_min;
  realtime     answer_latency_max;

  initial
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("ERROR   watchdog expired at cycle %0d", cycle);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end

      inst_low_cycles = inst_rst_n ? 0 : inst_low_cycles + 1;
      settle_cycles   = (rst_n && inst_rst_n && inst_clk_run) ? settle_cycles + 1 : 0;

      if (rst_n) begin
        if (inst_low_cycles >= 4 && inst_reset !== 1'b1) fail("inst_reset_o low in reset");
        if (settle_cycles > ReadyLimit && inst_reset !== 1'b0) fail("inst_reset_o stuck high");
        if (req_ready && inst_low_cycles >= 4) fail("req_ready_o high in instrument reset");

        // A stopped instrument clock is seen within StopLimit core cycles of its last edge
        if (!inst_clk_stopped) begin
          stop_seen = 1'b0;
        end else if (inst_reset === 1'b1 && !stop_seen) begin
          stop_seen = 1'b1;
          if ($realtime - last_rise_time > stop_latency_max) begin
            stop_latency_max = $realtime - last_rise_time;
          end
        end else if (!stop_seen && ($realtime - last_rise_time > StopLimit * 2 * CoreHalf)) begin
          fail("stopped instrument clock not reported as in reset");
          stop_seen = 1'b1;
        end
        if (inst_clk_stopped && ($realtime - last_rise_time > StopLimit * 2 * CoreHalf) &&
            req_ready) begin
          fail("req_ready_o high with the instrument clock stopped");
        end
        if (stalled && !cur_valid) fail("stalled_o high with no request");

        // Answer first, a new request may be taken in the same cycle
        if (rsp_valid) begin
          if (!cur_valid) begin
            fail("response with no request");
          end else begin
            if (stalled) fail("stalled_o high with the response");
            if (measure) begin
              realtime lat;
              lat = $realtime - last_ack_time;
              if (lat < answer_latency_min) answer_latency_min = lat;
              if (lat > answer_latency_max) answer_latency_max = lat;
            end
            check_response(rsp);
            cur_valid = 1'b0;
          end
        end else if (cur_valid) begin
          since_accept++;
          if (since_accept <= int'(cur_timeout) && stalled) begin
            fail($sformatf("stalled_o after %0d cycles, timeout %0d", since_accept, cur_timeout));
          end
          if (since_accept > int'(cur_timeout) + 4 && !stalled && !last_stalled) begin
            fail("timeout expired without stalled_o or a response");
          end
          if (stalled && !last_stalled) begin
            count_stalled++;
            stall_time = $realtime;
          end
          if (stalled) last_stalled = 1'b1;
        end

        if (req_valid && req_ready) begin
          cur          = pending;
          cur_valid    = 1'b1;
          cur_timeout  = (timeout == 0) ? 1 : int'(timeout);
          since_accept = 0;
          last_stalled = 1'b0;
          accept_time  = $realtime;
          req_valid <= 1'b0;
        end
      end
    end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic treq_t random_req(int op_pick);
    treq_t r;
    int    index;
    index      = (($urandom_range(0, 5) == 0) ? ClearOnRead : $urandom_range(0, NumRegs - 1));
    r.id       = next_id++;
    r.orphaned = 0;
    r.addr     = reg_addr(index);
    r.word0    = '0;
    r.word1    = '0;
    if (op_pick < 0) op_pick = $urandom_range(0, 99);
    if (op_pick < 40) begin
      r.op    = PktWrite;
      r.word0 = {4'h3, serial};
      serial++;
    end else if (op_pick < 75) begin
      r.op = PktRead;
    end else begin
      r.op    = PktCas;
      r.word0 = ($urandom_range(0, 9) < 7) ? ref_regs[index] : $urandom();
      r.word1 = {4'h6, serial};
      serial++;
    end
    return r;
  endfunction

  // Drives a request at once and holds it until the monitor sees it taken
  task automatic present(treq_t r, int unsigned tmo);
    if (tmo > 32'hFFFF) fail("timeout out of range");
    pending   = r;
    req.op    = r.op;
    req.addr  = r.addr;
    req.word0 = r.word0;
    req.word1 = r.word1;
    timeout   = 16'(tmo);
    req_valid = 1'b1;
    wait (!req_valid);
  endtask

  task automatic offer(treq_t r, int unsigned tmo);
    @(negedge clk);
    present(r, tmo);
  endtask

  // Waits until the current request is answered or orphaned
  task automatic await_answer();
    int n;
    n = 0;
    while (cur_valid) begin
      @(posedge clk);
      if (inst_clk_run && rst_n && ++n > AnswerLimit) begin
        fail($sformatf("request %0d never answered", cur.id));
        cur_valid = 1'b0;
      end
    end
  endtask

  task automatic transfer(treq_t r, int unsigned tmo);
    offer(r, tmo);
    await_answer();
  endtask

  task automatic core_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic inst_cycles(int n);
    repeat (n) @(posedge inst_clk);
  endtask

  task automatic stop_inst_clock();
    inst_clk_run = 1'b0;
    wait (inst_clk_stopped);
  endtask

  // A new range also applies to the next access when none is raised
  task automatic set_delay(int unsigned lo, int unsigned hi);
    ack_min = lo;
    ack_max = hi;
    if (!inst_req) wait_left = next_delay();
  endtask

  // Asynchronous assert, release on a clock edge as from the node synchronizer
  task automatic ring_reset(int n);
    @(negedge clk);
    #(real'($urandom_range(1, 1000)) / 1000.0);
    rst_n = 1'b0;
    if (cur_valid) begin
      cur.orphaned = inst_edges;
      orphans.push_back(cur);
      cur_valid = 1'b0;
    end
    repeat (n) @(posedge clk);
    @(posedge clk);
    #0.05;
    rst_n = 1'b1;
  endtask

  task automatic inst_reset_pulse(realtime width);
    inst_rst_n = 1'b0;
    #(width);
    inst_rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test phases
  // ===========================================================================

  task automatic random_traffic(int n);
    for (int i = 0; i < n; i++) begin
      int unsigned tmo;
      int          pick;
      pick = $urandom_range(0, 99);
      if (pick < 80) set_delay(0, 2);
      else if (pick < 95) set_delay(0, 10);
      else set_delay(20, 60);
      tmo = ($urandom_range(0, 9) < 7) ? TimeoutLong : $urandom_range(0, 80);
      if ($urandom_range(0, 19) == 0) begin
        fork
          begin
            core_cycles($urandom_range(0, 40));
            inst_clk_run = 1'b0;
            core_cycles($urandom_range(1, 400));
            inst_clk_run = 1'b1;
          end
        join_none
      end
      transfer(random_req(-1), tmo);
      wait (inst_clk_run);
    end
    measure = 1'b0;
  endtask

  // Waits for the answer that the ring side gives alone, with the clock still
  // stopped, to an access that was never raised. It is due StopLimit core
  // cycles after the later of the timeout and the last instrument edge.
  task automatic await_stopped_end(string what);
    realtime due;
    due = accept_time + real'(cur_timeout) * 2 * CoreHalf;
    if (last_rise_time > due) due = last_rise_time;
    due += StopLimit * 2 * CoreHalf;
    while (cur_valid && $realtime <= due) @(posedge clk);
    if (cur_valid) begin
      fail($sformatf("%s: no answer with the instrument clock stopped", what));
      inst_clk_run = 1'b1;
      await_answer();
    end else if (last_code != NodeBridgeTmo) begin
      fail($sformatf("%s: ended %0d with the clock stopped, expected BRIDGE_TIMEOUT", what,
                     last_code));
    end
  endtask

  // Nothing reached the instrument since the last answer
  task automatic expect_no_access(string what);
    drain_resets();
    if (nonreset_count() != 0) begin
      fail($sformatf("%s: %0d instrument accesses after BRIDGE_TIMEOUT", what, nonreset_count()));
    end
  endtask

  // Instrument clock stopped before the toggle can be seen
  task automatic stop_before_toggle(int op_pick);
    treq_t r;
    set_delay(0, 2);
    inst_cycles(2);
    stop_inst_clock();
    r = random_req(op_pick);
    offer(r, 8);
    await_stopped_end("stop before toggle");
    core_cycles(20);
    if (stalled) fail("stalled_o high after the answer");
    inst_clk_run = 1'b1;
    core_cycles(100);
    expect_no_access("stop before toggle");
  endtask

  // Instrument clock stopped while the access is raised
  task automatic stop_after_raise(int op_pick);
    treq_t r;
    set_delay(4, 4);
    r = random_req(op_pick);
    fork
      offer(r, 60);
      begin
        do @(posedge inst_clk); while (!inst_req);
        inst_clk_run = 1'b0;
      end
    join
    core_cycles(150);
    if (!cur_valid) fail("answered with the instrument clock stopped");
    if (!stalled) fail("stalled_o low after the timeout");
    if (!inst_req) fail("raised access dropped while stopped");
    inst_clk_run = 1'b1;
    await_answer();
    if (last_code == NodeBridgeTmo || last_code == NodeInstReset) begin
      fail($sformatf("raised access ended %0d", last_code));
    end
    if (!last_stalled) fail("no stall seen for the raised access");
  endtask

  // Instrument clock stopped just after the acknowledge, before it crosses
  task automatic stop_after_ack(int op_pick, int unsigned tmo);
    treq_t r;
    bit    acked;
    set_delay(0, 0);
    r     = random_req(op_pick);
    acked = 1'b0;
    offer(r, tmo);
    while (cur_valid && !acked) begin
      @(posedge inst_clk);
      acked = inst_req && inst_ack && (r.op != PktCas || inst_write || inst_rdata != r.word0);
    end
    if (acked) inst_clk_run = 1'b0;
    core_cycles(40);
    inst_clk_run = 1'b1;
    await_answer();
    if (acked && (last_code == NodeBridgeTmo || last_code == NodeInstReset)) begin
      fail($sformatf("acknowledged access ended %0d", last_code));
    end
  endtask

  // Timeout swept across the whole handshake, with random clock stops
  task automatic timeout_sweep();
    for (int tmo = 0; tmo < 72; tmo++) begin
      for (int rep = 0; rep < 3; rep++) begin
        set_delay(0, rep);
        if (rep == 2) begin
          fork
            begin
              core_cycles($urandom_range(0, 30));
              inst_clk_run = 1'b0;
              core_cycles($urandom_range(1, 120));
              inst_clk_run = 1'b1;
            end
          join_none
        end
        transfer(random_req(($urandom_range(0, 1) == 0) ? 0 : 80), tmo);
        wait (inst_clk_run);
      end
    end
  endtask

  // A request still waiting from before the reset is the first one after it.
  // Otherwise a new one is driven in the cycle the reset ends.
  task automatic first_after_reset();
    set_delay(0, 3);
    if (!req_valid) begin
      fork
        present(random_req(-1), TimeoutLong);
      join_none
      #0;
    end
  endtask

  // Ring-side reset alone, then a request in the first cycle after it
  task automatic ring_reset_traffic(int n);
    for (int i = 0; i < n; i++) begin
      int pick;
      pick = $urandom_range(0, 9);
      set_delay(0, (pick < 6) ? 8 : 60);
      fork
        offer(random_req(-1), TimeoutLong);
      join_none
      if (pick == 9) begin
        core_cycles($urandom_range(0, 30));
        inst_clk_run = 1'b0;
      end
      core_cycles($urandom_range(0, 60));
      ring_reset($urandom_range(0, 12));
      first_after_reset();
      if (pick == 9) begin
        core_cycles($urandom_range(0, 100));
        inst_clk_run = 1'b1;
      end
      wait (!req_valid);
      await_answer();
    end
  endtask

  // Instrument reset alone, then a request in the first cycle after it
  task automatic inst_reset_traffic(int n);
    for (int i = 0; i < n; i++) begin
      int      pick;
      realtime width;
      pick = $urandom_range(0, 9);
      width = (pick < 3) ? real'($urandom_range(300, 3000)) / 1000.0 :
          real'($urandom_range(5, 200));
      set_delay(0, (pick < 7) ? 6 : 40);
      fork
        offer(random_req(-1), TimeoutLong);
      join_none
      core_cycles($urandom_range(0, 80));
      #(real'($urandom_range(0, 2000)) / 1000.0);
      if (pick == 9) inst_clk_run = 1'b0;
      inst_reset_pulse(width);
      first_after_reset();
      if (pick == 9) begin
        core_cycles($urandom_range(0, 60));
        inst_clk_run = 1'b1;
      end
      wait (!req_valid);
      await_answer();
    end
  endtask

  // Both resets, overlapping in either order
  task automatic both_resets(int n);
    for (int i = 0; i < n; i++) begin
      set_delay(0, 20);
      fork
        offer(random_req(-1), TimeoutLong);
      join_none
      core_cycles($urandom_range(0, 50));
      fork
        ring_reset($urandom_range(0, 20));
        begin
          #(real'($urandom_range(0, 30000)) / 1000.0);
          inst_reset_pulse(real'($urandom_range(1, 60)));
        end
      join
      first_after_reset();
      wait (!req_valid);
      await_answer();
    end
  endtask

  // Orphans left at the end own whatever is still logged
  task automatic settle_orphans();
    core_cycles(500);
    take_orphans(0);
    finish_orphans();
    drain_resets();
  endtask

  // ===========================================================================
  // Clock stop phases
  // ===========================================================================

  int count_stop_raised;
  int count_stop_unraised;
  int count_stop_done;
  int count_return_timeout;
  int count_return_done;

  // The clock stops after the given instrument edges from the hand-over, or one
  // more. An access not raised by then ends with BRIDGE_TIMEOUT while the
  // clock stays stopped and is never raised later. A raised one is neither
  // answered nor dropped until the clock runs, and then completes once.
  task automatic stop_at_edge(int edges, int op_pick, int unsigned tmo, int rest);
    treq_t r;
    bit    raised;
    bit    done;
    string what;
    what = $sformatf("stop after %0d edges, op %0d, timeout %0d", edges, op_pick, tmo);
    set_delay(0, 3);
    r = random_req(op_pick);
    offer(r, tmo);
    inst_cycles(edges);
    stop_inst_clock();
    raised = inst_req;
    done   = !cur_valid || (nonreset_count() > 0);
    if (raised) begin
      count_stop_raised++;
      core_cycles(tmo + 2 * StopLimit);
      if (!cur_valid) fail($sformatf("%s: raised access answered while stopped", what));
      if (!stalled) fail($sformatf("%s: stalled_o low after the timeout", what));
      if (!inst_req) fail($sformatf("%s: raised access dropped while stopped", what));
      core_cycles(rest);
      inst_clk_run = 1'b1;
      await_answer();
      if (last_code inside {NodeBridgeTmo, NodeInstReset}) begin
        fail($sformatf("%s: raised access ended %0d", what, last_code));
      end
    end else if (done) begin
      count_stop_done++;
      repeat (20) if (cur_valid) @(posedge clk);
      if (cur_valid) fail($sformatf("%s: completed access not answered while stopped", what));
      core_cycles(rest);
      inst_clk_run = 1'b1;
      await_answer();
    end else begin
      count_stop_unraised++;
      await_stopped_end(what);
      core_cycles(rest);
      inst_clk_run = 1'b1;
      core_cycles(100);
      expect_no_access(what);
    end
  endtask

  // The clock stops after the given instrument edges from the hand-over, with
  // the request in the synchronizer or waiting for its raise, and runs again
  // back core cycles and a fraction after the hand-over, swept across the
  // timeout, the hold and the ring side's own answer. Either outcome is
  // allowed, and the scoreboard holds each to what reached the instrument.
  task automatic return_around(int unsigned tmo, int edges, int from, int upto, int steps);
    for (int back = from; back <= upto; back++) begin
      for (int step = 0; step < steps; step++) begin
        treq_t r;
        set_delay(0, 2);
        r = random_req((back % 3) * 40);
        offer(r, tmo);
        fork
          begin
            inst_cycles(edges);
            inst_clk_run = 1'b0;
          end
          core_cycles(back);
        join
        #(2 * CoreHalf * step / steps);
        inst_clk_run = 1'b1;
        await_answer();
        if (last_code == NodeBridgeTmo) begin
          count_return_timeout++;
          core_cycles(40);
          expect_no_access($sformatf("return %0d cycles after the hand-over", back));
        end else begin
          count_return_done++;
        end
      end
    end
  endtask

  // One reset alone while the clock is stopped, with the request in the
  // synchronizer, raised, or already answered, then a request in the first
  // cycle after the reset and the clock running again later
  task automatic reset_while_stopped(bit ring, int edges, int hold_cycles);
    treq_t r;
    set_delay(($urandom_range(0, 1) == 0) ? 0 : 6, 8);
    r = random_req(-1);
    offer(r, 30);
    inst_cycles(edges);
    stop_inst_clock();
    core_cycles(hold_cycles);
    if (ring) begin
      ring_reset($urandom_range(0, 12));
    end else begin
      @(negedge clk);
      inst_reset_pulse(real'($urandom_range(1, 40)));
    end
    first_after_reset();
    core_cycles($urandom_range(0, 200));
    inst_clk_run = 1'b1;
    wait (!req_valid);
    await_answer();
  endtask

  // A clock at the low end of the range is never taken as stopped
  task automatic slow_clock(int n);
    inst_half = SlowHalf;
    for (int i = 0; i < n; i++) begin
      set_delay(0, 2);
      transfer(random_req(-1), TimeoutLong);
    end
    inst_half = InstHalf;
  endtask

  task automatic clock_stop_test();
    for (int edges = 0; edges < 9; edges++) begin
      for (int op = 0; op < 3; op++) begin
        stop_at_edge(edges, op * 40, 10, $urandom_range(0, 200));
        stop_at_edge(edges, op * 40, 150, $urandom_range(0, 200));
      end
    end
    $display("INFO    stops: %0d raised, %0d not raised, %0d completed", count_stop_raised,
             count_stop_unraised, count_stop_done);

    return_around(100, 0, 60, 130, 1);
    return_around(20, 0, 10, 80, 1);
    return_around(100, 3, 60, 130, 1);
    return_around(20, 3, 10, 80, 1);

    // Restarts in the few cycles before the hold, a quarter cycle apart
    for (int edges = 2; edges < 6; edges++) begin
      return_around(100, edges, 94, 102, 4);
    end
    $display("INFO    returns: %0d ended BRIDGE_TIMEOUT, %0d completed", count_return_timeout,
             count_return_done);

    for (int i = 0; i < 40; i++) begin
      reset_while_stopped(i % 2 == 0, (i / 2) % 8, $urandom_range(0, 150));
    end
    slow_clock(40);
    random_traffic(100);

    settle_orphans();
    $display("INFO    stop seen at most %0.2f ns after the last instrument edge", stop_latency_max);
    $display("INFO    ok %0d mismatch %0d timeout %0d inst_reset %0d", count_ok, count_mismatch,
             count_timeout, count_reset);
    if (count_stop_raised == 0 || count_stop_unraised == 0 || count_stop_done == 0 ||
        count_return_timeout == 0 || count_return_done == 0 || count_reset == 0 ||
        count_orphan_done == 0) begin
      fail("a case was never reached");
    end
  endtask

  // ===========================================================================
  // Resets alone with the clock stopped
  // ===========================================================================

  localparam int StopTimeout = 20;
  localparam int ResetCycles = 4;
  localparam realtime CrossLate = 2.0;

  int count_reset_before;
  int count_reset_after;
  int count_restart_cases;

  // One reset alone at a point of the stop, from before the timeout to after
  // the answer, and the clock back at a point of the reset or after it. The
  // scoreboard holds each answer to what reached the instrument, and an
  // access that ended with BRIDGE_TIMEOUT must never reach it.
  task automatic reset_in_stop(bit ring, int edges, int at, int back);
    treq_t r;
    bit    timed_out;
    string what;
    what = $sformatf(
        "%s reset %0d cycles into a stop after %0d edges, clock back %0d cycles later",
        ring ? "ring-side" : "instrument",
        at,
        edges,
        back
    );
    set_delay(0, 3);
    r = random_req(-1);
    offer(r, StopTimeout);
    inst_cycles(edges);
    stop_inst_clock();
    core_cycles(at);
    timed_out = !cur_valid && (last_code == NodeBridgeTmo);
    if (timed_out) count_reset_after++;
    else if (cur_valid) count_reset_before++;
    fork
      if (ring) begin
        ring_reset(ResetCycles);
      end else begin
        @(negedge clk);
        inst_reset_pulse(ResetCycles * 2 * CoreHalf);
      end
      begin
        core_cycles(back);
        inst_clk_run = 1'b1;
      end
    join
    await_answer();
    core_cycles(100);
    if (timed_out) expect_no_access(what);
    transfer(random_req(-1), TimeoutLong);
  endtask

  // Crossing to the instrument side with every bit but the abort late. The
  // constraints bound each path of the crossing by one core cycle and leave
  // the skew between its bits open.
  logic [3:0] to_inst_late;

  always @(dut.to_inst) to_inst_late <= #(CrossLate) dut.to_inst;

  // A ring-side reset lead ns before the first edge of the restarted clock,
  // after the access ended with BRIDGE_TIMEOUT. That edge finds the abort
  // already gone and the rest of the crossing not yet moved.
  task automatic reset_at_restart(int edges, realtime lead);
    treq_t r;
    string what;
    what =
        $sformatf("ring-side reset %0.2f ns before the restart, stop after %0d edges", lead, edges);
    set_delay(0, 3);
    r = random_req(0);
    offer(r, StopTimeout);
    inst_cycles(edges);
    stop_inst_clock();
    if (inst_req || !cur_valid || (nonreset_count() > 0)) begin
      inst_clk_run = 1'b1;
      await_answer();
      return;
    end
    await_stopped_end(what);
    count_restart_cases++;
    core_cycles(10);
    force dut.u_to_inst_sync.d_i = {to_inst_late[3], dut.abort_q, to_inst_late[1:0]};
    inst_steady = 1'b1;
    @(negedge clk);
    inst_clk_run = 1'b1;
    #(inst_half - lead);
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.05;
    rst_n = 1'b1;
    core_cycles(150);
    release dut.u_to_inst_sync.d_i;
    inst_steady = 1'b0;
    expect_no_access(what);
    transfer(random_req(-1), TimeoutLong);
  endtask

  task automatic stop_reset_test();
    int at_list  [] = '{0, 20, 40, 50, 54, 58, 62, 66, 80, 200};
    int back_list[] = '{0, 1, 2, 3, 4, 5, 6, 8, 12, 30, 47, 49, 60, 120};
    for (int ring = 0; ring < 2; ring++) begin
      for (int edges = 0; edges < 8; edges++) begin
        foreach (at_list[i]) begin
          foreach (back_list[j]) reset_in_stop(ring == 1, edges, at_list[i], back_list[j]);
        end
      end
      $display("INFO    %s resets done at cycle %0d", (ring == 1) ? "ring-side" : "instrument",
               cycle);
    end
    $display("INFO    resets: %0d before the answer, %0d after BRIDGE_TIMEOUT", count_reset_before,
             count_reset_after);

    for (int edges = 2; edges < 6; edges++) begin
      for (int step = -5; step <= 12; step++) reset_at_restart(edges, 0.2 * step);
    end
    $display("INFO    %0d ring-side resets at a restart", count_restart_cases);
    random_traffic(100);

    settle_orphans();
    $display("INFO    ok %0d mismatch %0d timeout %0d inst_reset %0d orphan accesses %0d",
             count_ok, count_mismatch, count_timeout, count_reset, count_orphan_done);
    if (count_reset_before == 0 || count_reset_after == 0 || count_restart_cases == 0 ||
        count_timeout == 0 || count_reset == 0 || count_orphan_done == 0) begin
      fail("a case was never reached");
    end
  endtask

  // ===========================================================================
  // Accesses held by the instrument
  // ===========================================================================

  localparam int HeldEdges = 130;
  localparam int NextEdges = 60;
  localparam int CasWriteEdges = 6;

  int count_held_before;
  int count_held_after;
  int count_cas_held;

  // An access raised before a ring-side reset is held by the instrument, and
  // the next one is handed over behind it once the crossing is up again. The
  // held one is acknowledged with lead edges of the next one's wait left, the
  // next one is raised after it, and the clock stops before its acknowledge
  // and stays stopped past its timeout.
  task automatic held_then_next(int lead, int stop_edges, int op_pick);
    treq_t held;
    treq_t next;
    string what;
    int    raises;
    int    n;
    what = $sformatf(
        "access handed over %0d edges before the held one ends, stop %0d edges after its raise",
        lead,
        stop_edges
    );
    set_delay(HeldEdges, HeldEdges);
    held = random_req(0);
    offer(held, TimeoutLong);
    while (!inst_req) @(posedge inst_clk);
    ring_reset(2);
    n = 0;
    while (!req_ready && (n < 200)) begin
      @(posedge clk);
      n++;
    end
    if (!req_ready) begin
      fail($sformatf("%s: crossing not up after the reset", what));
      return;
    end
    raises = raise_count;
    while (inst_req && (wait_left > lead)) @(posedge inst_clk);
    ack_min = NextEdges;
    ack_max = NextEdges;
    next = random_req(op_pick);
    offer(next, TimeoutLong);
    if (inst_req) count_held_before++;
    else count_held_after++;

    wait (raise_count > raises);
    inst_cycles(stop_edges);
    stop_inst_clock();
    if (!inst_req || !cur_valid) begin
      fail($sformatf("%s: not raised and waiting when the clock stopped", what));
      inst_clk_run = 1'b1;
      await_answer();
      return;
    end
    core_cycles(TimeoutLong + 2 * StopLimit + 100);
    if (!cur_valid) fail($sformatf("%s: answered with the clock stopped", what));
    else if (!stalled) fail($sformatf("%s: stalled_o low after the timeout", what));
    if (!inst_req) fail($sformatf("%s: raised access dropped while stopped", what));
    inst_clk_run = 1'b1;
    await_answer();
    if (last_code inside {NodeBridgeTmo, NodeInstReset}) begin
      fail($sformatf("%s: raised access ended %0d", what, last_code));
    end
  endtask

  // A compare-and-write whose clock stops between the read's acknowledge and
  // the write's. The request stays raised from the read to the write, so a
  // hold cannot come between them, and the pair completes once the clock runs.
  task automatic cas_stop_between(int stop_edges, int unsigned tmo);
    treq_t r;
    string what;
    what = $sformatf("compare-and-write stopped %0d edges after its read, timeout %0d", stop_edges,
                     tmo);
    set_delay(0, 0);
    ack_min = CasWriteEdges;
    ack_max = CasWriteEdges;
    r = random_req(80);
    r.word0 = ref_regs[reg_index(r.addr)];
    offer(r, tmo);
    while (!(inst_req && inst_ack && !inst_write)) @(posedge inst_clk);
    inst_cycles(stop_edges);
    stop_inst_clock();
    if (!inst_req || !inst_write || !cur_valid) begin
      fail($sformatf("%s: write not raised when the clock stopped", what));
      inst_clk_run = 1'b1;
      await_answer();
      return;
    end
    count_cas_held++;
    core_cycles(tmo + 2 * StopLimit + 100);
    if (!cur_valid) fail($sformatf("%s: answered with the clock stopped", what));
    else if (!stalled) fail($sformatf("%s: stalled_o low after the timeout", what));
    if (!inst_req || !inst_write) fail($sformatf("%s: write dropped while stopped", what));
    inst_clk_run = 1'b1;
    await_answer();
    if (last_code != NodeOk) fail($sformatf("%s: ended %0d", what, last_code));
  endtask

  task automatic held_test();
    int lead_list[] = '{0, 1, 2, 3, 4, 5, 6, 8, 12, 20, 60, 112};
    foreach (lead_list[i]) begin
      for (int stop_edges = 0; stop_edges < 3; stop_edges++) begin
        held_then_next(lead_list[i], stop_edges, (stop_edges == 1) ? 80 : 0);
      end
    end
    $display("INFO    held accesses: next one handed over %0d before, %0d after the acknowledge",
             count_held_before, count_held_after);
    for (int stop_edges = 0; stop_edges < CasWriteEdges - 1; stop_edges++) begin
      cas_stop_between(stop_edges, 40);
      cas_stop_between(stop_edges, 100);
    end
    random_traffic(100);

    settle_orphans();
    $display("INFO    ok %0d mismatch %0d timeout %0d inst_reset %0d CAS writes %0d", count_ok,
             count_mismatch, count_timeout, count_reset, count_cas_write);
    if (count_held_before == 0 || count_held_after == 0 || count_cas_held == 0 ||
        count_orphan_done == 0) begin
      fail("a case was never reached");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  string test_name;

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("bridge test failed");
    end
    $finish;
  endtask

  initial begin
    rst_n              = 1'b0;
    inst_rst_n         = 1'b0;
    req_valid          = 1'b0;
    req                = '{op: PktRead, addr: '0, word0: '0, word1: '0};
    timeout            = 16'(TimeoutLong);
    inst_clk_run       = 1'b1;
    serial             = 1;
    raise_latency_min  = 1.0e9;
    answer_latency_min = 1.0e9;
    stop_latency_max   = 0.0;
    set_delay(0, 2);
    reference_reset();
    core_cycles(5);
    inst_rst_n = 1'b1;
    acc_log.delete();
    reference_reset();
    ring_reset(3);

    if ($value$plusargs("TEST=%s", test_name)) begin
      case (test_name)
        "clock_stop": clock_stop_test();
        "stop_reset": stop_reset_test();
        "held":       held_test();
        default:      fail($sformatf("unknown test %s", test_name));
      endcase
      finish_test();
    end

    measure = 1'b1;
    set_delay(0, 0);
    for (int i = 0; i < 200; i++) transfer(random_req(-1), TimeoutLong);
    measure = 1'b0;
    $display(
        "INFO    hand-over to raise %0.2f to %0.2f ns, acknowledge to response %0.2f to %0.2f ns",
        raise_latency_min, raise_latency_max, answer_latency_min, answer_latency_max);

    random_traffic(3000);
    $display("INFO    random traffic done at cycle %0d", cycle);

    for (int i = 0; i < 12; i++) begin
      stop_before_toggle((i % 3) * 40);
      stop_after_raise((i % 3) * 40);
      stop_after_ack((i % 3) * 40, $urandom_range(1, 24));
    end
    timeout_sweep();
    $display("INFO    clock stop phases done at cycle %0d", cycle);
    $display("INFO    stop seen at most %0.2f ns after the last instrument edge", stop_latency_max);

    ring_reset_traffic(300);
    $display("INFO    ring-side resets done at cycle %0d", cycle);
    inst_reset_traffic(300);
    $display("INFO    instrument resets done at cycle %0d", cycle);
    both_resets(60);
    random_traffic(300);

    // Orphans left at the end own whatever is still logged
    settle_orphans();

    $display("INFO    ok %0d mismatch %0d timeout %0d inst_reset %0d stalls %0d", count_ok,
             count_mismatch, count_timeout, count_reset, count_stalled);
    $display("INFO    orphan accesses %0d, orphans %0d, effects %0d, CAS writes %0d",
             count_orphan_done, count_orphan_lost, count_effect, count_cas_write);
    $display("INFO    applied writes answered OK after a stall %0d", count_applied_stalled);
    $display("INFO    stalls raised after the acknowledge %0d", count_stall_after_ack);
    if (count_timeout == 0 || count_reset == 0 || count_mismatch == 0 || count_orphan_done == 0 ||
        count_effect == 0 || count_cas_write == 0 || count_applied_stalled == 0 ||
        count_stall_after_ack == 0 || count_orphan_lost == 0) begin
      fail("a case was never reached");
    end
    finish_test();
  end

endmodule

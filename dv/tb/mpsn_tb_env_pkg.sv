// =============================================================================
// mpsn_tb_env_pkg.sv : APB driver, host requests and scoreboard
// =============================================================================

package mpsn_tb_env_pkg;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;
  import mpsn_ref_pkg::*;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam int RegId        = 12'h000;
  localparam int RegBuild     = 12'h004;
  localparam int RegRingCtrl  = 12'h008;
  localparam int RegDescOp    = 12'h010;
  localparam int RegDescAddr  = 12'h014;
  localparam int RegDescData  = 12'h018;
  localparam int RegDescMask  = 12'h01C;
  localparam int RegDescPoll  = 12'h020;
  localparam int RegDescPush  = 12'h024;
  localparam int RegTicket    = 12'h028;
  localparam int RegCplHead   = 12'h030;
  localparam int RegCplData   = 12'h034;
  localparam int RegCplLevel  = 12'h038;
  localparam int RegAttempt   = 12'h040;
  localparam int RegRetry     = 12'h044;
  localparam int RegQuar      = 12'h048;
  localparam int RegFailLimit = 12'h04C;
  localparam int RegRmwLimit  = 12'h050;
  localparam int RegTickDiv   = 12'h054;
  localparam int RegIdleMin   = 12'h058;
  localparam int RegFlushLen  = 12'h05C;
  localparam int RegDelin     = 12'h060;
  localparam int RegDownTime  = 12'h064;
  localparam int RegNodeCount = 12'h070;
  localparam int RegRingStat  = 12'h080;
  localparam int RegFailed    = 12'h100;
  localparam int RegReserved  = 12'h120;
  localparam int RegBcastMap  = 12'h180;
  localparam int RegCount     = 12'h200;
  localparam int RegIrqStatus = 12'h300;
  localparam int RegIrqMask   = 12'h304;
  localparam int RegFaultHead = 12'h308;
  localparam int RegFaultOvf  = 12'h30C;

  localparam int RegSeqCtrl    = 12'h400;
  localparam int RegSeqStatus  = 12'h404;
  localparam int RegSeqRange   = 12'h408;
  localparam int RegSeqAddr    = 12'h40C;
  localparam int RegSeqWord    = 12'h410;
  localparam int RegSeqWrite   = 12'h424;
  localparam int RegSeqCqHead  = 12'h430;
  localparam int RegSeqCqData  = 12'h434;
  localparam int RegSeqCqLevel = 12'h438;

  localparam logic [31:0] WindowBase = 32'h8000_0000;

  localparam int HostTapId = 1;
  localparam int HostSeqId = 2;
  localparam int NumHostIds = 3;

  function automatic logic [31:0] window_addr(int ring, int node, logic [15:0] register);
    return WindowBase | (32'(ring) << 24) | (32'(node) << 18) | (32'(register) << 2);
  endfunction

  // ===========================================================================
  // APB driver
  // ===========================================================================

  class mpsn_apb_driver;
    virtual mpsn_apb_if vif;
    int                 idle_pct;
    int                 max_wait;
    int unsigned        transfers;
    longint unsigned    reset_end;
    bit                 busy;

    function new(virtual mpsn_apb_if vif);
      this.vif  = vif;
      idle_pct  = 0;
      max_wait  = 0;
      transfers = 0;
      reset_end = 0;
      busy      = 1'b0;
    endfunction

    task automatic idle_bus();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task automatic xfer(bit write, logic [31:0] addr, logic [31:0] wdata, logic [3:0] strb,
                        output logic [31:0] rdata, output bit slverr);
      int waits;
      while (busy) begin
        @(posedge vif.clk);
      end
      busy = 1'b1;
      if (idle_pct > 0 && $urandom_range(0, 99) < idle_pct) begin
        vif.psel    <= 1'b0;
        vif.penable <= 1'b0;
        repeat ($urandom_range(1, 4)) @(posedge vif.clk);
      end
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : 32'($urandom);
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      waits = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) begin
          break;
        end
        waits++;
        if (waits > 100000) begin
          tb_error($sformatf("APB transfer to %08h never completed", addr));
          break;
        end
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      transfers++;
      if (waits > max_wait) begin
        max_wait = waits;
      end
      if (waits > 2 && cycle > reset_end + 64) begin
        tb_error($sformatf("APB transfer to %08h took %0d wait states, at most 2 allowed",
                           addr, waits));
      end
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      busy = 1'b0;
    endtask
  endclass

  // ===========================================================================
  // JTAG driver
  // ===========================================================================

  localparam int          PacketLen = 144;
  localparam logic [3:0]  IrIdcode  = 4'b0001;
  localparam logic [3:0]  IrPacket  = 4'b1000;

  typedef logic [PacketLen-1:0] packet_dr_t;

  // TMS and TDI change on the falling edge of TCK and TDO is sampled on the
  // rising edge, half a period after the TAP drives it.
  class mpsn_jtag_driver;
    virtual mpsn_jtag_if vif;
    int unsigned         scans;
    logic [3:0]          ir;
    bit                  busy;

    function new(virtual mpsn_jtag_if vif);
      this.vif = vif;
      scans    = 0;
      ir       = IrIdcode;
      busy     = 1'b0;
    endfunction

    task automatic step(bit tms, bit tdi, output bit tdo);
      @(negedge vif.tck);
      vif.tms <= tms;
      vif.tdi <= tdi;
      @(posedge vif.tck);
      tdo = vif.tdo;
    endtask

    task automatic idle(int count);
      bit tdo;
      repeat (count) step(1'b0, 1'b0, tdo);
    endtask

    // Five TMS ones reach Test-Logic-Reset from any state, then Run-Test/Idle
    task automatic reset_fsm();
      bit tdo;
      repeat (5) step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      ir = IrIdcode;
    endtask

    // From Run-Test/Idle back to Run-Test/Idle
    task automatic ir_scan(logic [3:0] value, output logic [3:0] captured);
      bit tdo;
      step(1'b1, 1'b0, tdo);
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      for (int i = 0; i < 4; i++) begin
        step(i == 3, value[i], tdo);
        captured[i] = tdo;
      end
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      ir = value;
    endtask

    // From Run-Test/Idle to Exit1-DR, with the captured bits
    task automatic dr_shift(int length, packet_dr_t value, output packet_dr_t captured);
      bit tdo;
      captured = '0;
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
      for (int i = 0; i < length; i++) begin
        step(i == length - 1, value[i], tdo);
        captured[i] = tdo;
      end
      scans++;
    endtask

    // From Exit1-DR through Update-DR to Run-Test/Idle
    task automatic dr_update();
      bit tdo;
      step(1'b1, 1'b0, tdo);
      step(1'b0, 1'b0, tdo);
    endtask

    task automatic dr_scan(int length, packet_dr_t value, output packet_dr_t captured);
      dr_shift(length, value, captured);
      dr_update();
    endtask

    task automatic select(logic [3:0] value);
      logic [3:0] captured;
      if (ir != value) begin
        ir_scan(value, captured);
        if (captured !== 4'b0001) begin
          tb_error($sformatf("instruction register captured %04b, expected 0001", captured));
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Environment
  // ===========================================================================

  class mpsn_env;
    mpsn_apb_driver  apb;
    mpsn_ref_model   model;
    mpsn_txn         pending    [int];
    mpsn_txn         node_order [NumRings][MaxNodes][$];
    mpsn_txn         finished   [$];
    int unsigned     accepted;
    int unsigned     completed;
    int unsigned     refused;
    int unsigned     ok_writes  [NumRings];
    bit              budget_check;
    bit              from_accept;
    bit              final_check;
    longint unsigned budget_worst [NumRings];
    logic [31:0]     desc_last  [int];

    // Latency of every completion from its first tag allocation
    longint unsigned latency_ring     [NumRings];
    longint unsigned latency_code     [NumHostIds][16];
    longint unsigned latency_limit    [NumHostIds][16];
    int unsigned     latency_count    [NumHostIds][16];
    int unsigned     latency_untagged [NumHostIds][16];
    bit              probes_missing;

    // Arrivals at the TAP and sequencer ports, with the last arrival of each
    // ticket those hosts send through the rings
    longint unsigned tap_slot_last   [int];
    longint unsigned seq_ticket_last [int];
    bit              seq_arrival_known;
    longint unsigned seq_arrival_at;
    longint unsigned seq_arrival_from;
    int              seq_arrival_ticket;

    // TAP host
    mpsn_jtag_driver jtag;
    mpsn_txn         tap_pending [int];
    mpsn_txn         tap_order   [NumRings][MaxNodes][$];
    int              tap_next_ticket;
    int unsigned     tap_accepted;
    int unsigned     tap_refused;
    int unsigned     tap_completed;
    int unsigned     tap_guard_refused;
    mpsn_txn         tap_repeat  [int][$];
    bit              tap_core_reset_seen;
    packet_dr_t      tap_last_capture;

    // Broadcast synchronization of host 0, per ring
    bit              bc_need_sync   [NumRings];
    int              bc_since_sync  [NumRings];
    longint unsigned bc_prev_first  [NumRings];
    longint unsigned bc_reset_at;
    int unsigned     bc_resyncs     [NumRings];

    function new(virtual mpsn_apb_if vif, virtual mpsn_jtag_if jtag_vif);
      apb          = new(vif);
      jtag         = new(jtag_vif);
      model        = new();
      tap_next_ticket     = 0;
      tap_accepted        = 0;
      tap_refused         = 0;
      tap_completed       = 0;
      tap_guard_refused   = 0;
      tap_core_reset_seen = 1'b0;
      reset_bcast_tracking(0);
      accepted     = 0;
      completed    = 0;
      refused      = 0;
      budget_check = 1'b0;
      from_accept  = 1'b0;
      final_check  = 1'b1;
      for (int r = 0; r < NumRings; r++) begin
        ok_writes[r]    = 0;
        budget_worst[r] = 0;
        latency_ring[r] = 0;
      end
      for (int h = 0; h < NumHostIds; h++) begin
        for (int c = 0; c < 16; c++) begin
          latency_code[h][c]     = 0;
          latency_limit[h][c]    = 0;
          latency_count[h][c]    = 0;
          latency_untagged[h][c] = 0;
        end
      end
      probes_missing     = 1'b0;
      seq_arrival_known  = 1'b0;
      seq_arrival_at     = 0;
      seq_arrival_from   = 0;
      seq_arrival_ticket = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Controller registers
    // -------------------------------------------------------------------------

    task automatic csr_write(int offset, logic [31:0] data);
      logic [31:0] rdata;
      bit          slverr;
      apb.xfer(1'b1, 32'(offset), data, 4'hF, rdata, slverr);
      if (slverr) begin
        tb_error($sformatf("CSR write %03h ended with pslverr", offset));
      end
      model.csr_write(offset, data);
    endtask

    task automatic csr_read(int offset, output logic [31:0] data);
      bit slverr;
      apb.xfer(1'b0, 32'(offset), 32'h0, 4'h0, data, slverr);
      if (slverr) begin
        tb_error($sformatf("CSR read %03h ended with pslverr", offset));
      end
    endtask

    task automatic csr_expect(int offset, logic [31:0] want, logic [31:0] mask = 32'hFFFF_FFFF);
      logic [31:0] data;
      csr_read(offset, data);
      if ((data & mask) !== (want & mask)) begin
        tb_error($sformatf("CSR %03h read %08h, expected %08h (mask %08h)", offset, data, want,
                           mask));
      end
    endtask

    task automatic csr_check(int offset);
      csr_expect(offset, model.csr_read(offset));
    endtask

    // -------------------------------------------------------------------------
    // Requests
    // -------------------------------------------------------------------------

    function void track(mpsn_txn t);
      t.ticket  = model.take_ticket();
      t.push_at = cycle;
      if (pending.exists(t.ticket)) begin
        tb_error($sformatf("ticket %0d reused while outstanding", t.ticket));
      end
      pending[t.ticket] = t;
      timing_at_accept(t);
      if (t.op inside {OpRead, OpWrite, OpRmw, OpPoll}) begin
        node_order[t.ring][t.node].push_back(t);
      end
      accepted++;
      tb_debug($sformatf("accepted %s", t.describe()));
    endfunction

    task automatic try_window(mpsn_txn t, output bit ok);
      logic [31:0] rdata;
      bit          slverr;
      apb.xfer(1'b1, window_addr(t.ring, t.node, t.addr), t.data, 4'hF, rdata, slverr);
      ok = !slverr;
      if (ok) begin
        t.window = 1'b1;
        track(t);
      end else begin
        refused++;
      end
    endtask

    task automatic desc_field(int offset, logic [31:0] value);
      if (!desc_last.exists(offset) || desc_last[offset] !== value) begin
        csr_write(offset, value);
        desc_last[offset] = value;
      end
    endtask

    task automatic try_push(mpsn_txn t, output bit ok);
      logic [31:0] rdata;
      bit          slverr;
      desc_field(RegDescOp, {9'h0, 7'(t.ack_expected), 2'b00, 6'(t.node), 2'b00, 2'(t.ring),
                             1'b0, 3'(t.op)});
      desc_field(RegDescAddr, {16'h0, t.addr});
      desc_field(RegDescData, t.data);
      desc_field(RegDescMask, t.mask);
      desc_field(RegDescPoll, {16'(t.poll_timeout), 16'(t.poll_interval)});
      apb.xfer(1'b1, RegDescPush, 32'h1, 4'hF, rdata, slverr);
      ok = !slverr;
      if (ok) begin
        track(t);
      end else begin
        refused++;
      end
    endtask

    // Issues a request, draining completions while the controller refuses it
    task automatic issue(mpsn_txn t, bit use_window = 1'b0);
      bit ok;
      int tries;
      tries = 0;
      forever begin
        if (use_window) begin
          try_window(t, ok);
        end else begin
          try_push(t, ok);
        end
        if (ok) begin
          break;
        end
        tries++;
        if (tries > 20000) begin
          tb_error($sformatf("request refused %0d times: %s", tries, t.describe()));
          break;
        end
        pop_completion(ok);
      end
    endtask

    function mpsn_txn make(host_op_e op, int ring, int node, logic [15:0] addr,
                           logic [31:0] data = 32'h0, logic [31:0] mask = 32'h0);
      mpsn_txn t;
      t               = new();
      t.op            = op;
      t.ring          = ring;
      t.node          = node;
      t.addr          = addr;
      t.data          = data;
      t.mask          = mask;
      t.poll_interval = 1;
      t.poll_timeout  = 100;
      t.ack_expected  = 0;
      return t;
    endfunction

    task automatic write(int ring, int node, logic [15:0] addr, logic [31:0] data,
                         int unsigned allowed = CodeOk);
      mpsn_txn t;
      t         = make(OpWrite, ring, node, addr, data);
      t.allowed = allowed;
      issue(t, 1'b1);
    endtask

    task automatic read(int ring, int node, logic [15:0] addr, int unsigned allowed = CodeOk);
      mpsn_txn t;
      t         = make(OpRead, ring, node, addr);
      t.allowed = allowed;
      issue(t);
    endtask

    // Blocking read that returns the completion
    task automatic read_wait(int ring, int node, logic [15:0] addr, output mpsn_txn t,
                             input int unsigned allowed = CodeOk);
      t         = make(OpRead, ring, node, addr);
      t.allowed = allowed;
      issue(t);
      wait_done(t);
    endtask

    task automatic wait_done(mpsn_txn t, int limit = 400000);
      bit              got;
      longint unsigned start;
      start = cycle;
      while (!t.done) begin
        pop_completion(got);
        if (cycle - start > limit) begin
          tb_error($sformatf("no completion after %0d cycles: %s", limit, t.describe()));
          break;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Completions
    // -------------------------------------------------------------------------

    // The completion FIFO takes completions in the order its port does
    task automatic pop_completion(output bit got);
      logic [31:0]     head;
      logic [31:0]     data;
      host_arrival_t   arrival;
      bit              arrived;
      mpsn_txn         done;
      csr_read(RegCplHead, head);
      got = head[31];
      if (!got) begin
        return;
      end
      arrived = 1'b0;
      if (host_arrivals[HostApb].size() != 0) begin
        arrival = host_arrivals[HostApb].pop_front();
        arrived = arrival.ticket == int'(head[7:0]) && arrival.ring == int'(head[21:20])
               && arrival.code == int'(head[27:24]);
      end
      data = 32'h0;
      if (head[30]) begin
        csr_read(RegCplData, data);
      end
      done = pending.exists(int'(head[7:0])) ? pending[int'(head[7:0])] : null;
      complete(int'(head[7:0]), int'(head[27:24]), int'(head[21:20]), head[30], data);
      if (budget_check && done != null) begin
        if (arrived) begin
          check_latency(done, done.ticket, done.push_at, arrival.at, from_accept);
        end else begin
          tb_error($sformatf("%s code %s: no arrival at the APB port matches this completion",
                             done.describe(), code_name(done.code)));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Completion latency
    // -------------------------------------------------------------------------

    function void timing_at_accept(mpsn_txn t);
      t.attempt_time = model.csr_field(RegAttempt);
      t.retry_limit  = model.csr_field(RegRetry);
      t.tick_div     = model.csr_field(RegTickDiv);
    endfunction

    // Budget of "Host Requests and Completions", Retry budget: every phase
    // ends by (R+1) x T after its tag is allocated, acted on up to 16 cycles
    // late, and the completion follows within 32 cycles. A request is timed
    // from the allocation of its first tag, and two ring round trips cover
    // the gaps between its phases. A poll also has its timeout and one poll
    // interval. T and R are the larger of their values at acceptance and
    // now, because either may have been in force at an allocation. The
    // phases are those of the host and the ticket it sent through the rings,
    // started from a cycle on. A request that never waits in its queue is
    // timed from the acceptance instead, against the same budget.
    function void check_latency(mpsn_txn t, int ticket, longint unsigned from,
                                longint unsigned at, bit accept_start = 1'b0);
      phase_start_t    start;
      longint unsigned first;
      longint unsigned phase_time;
      longint unsigned limit;
      longint unsigned used;
      int              phases;
      int              syncs;
      int              allowed;
      int              attempt;
      int              retry;
      int              tick;
      int              interval;
      int              rmw_limit;
      int              fail_limit;
      int              h;
      int              c;
      int              r;
      h = t.host;
      c = t.code & 15;
      r = t.ring;
      if (!probes_bound) begin
        if (!probes_missing) begin
          tb_error("latency probes not bound, so no completion latency can be checked");
          probes_missing = 1'b1;
        end
        return;
      end

      phases = 0;
      syncs  = 0;
      first  = 0;
      for (int i = phase_starts[r].size() - 1; i >= 0; i--) begin
        start = phase_starts[r][i];
        if (start.at < from) begin
          break;
        end
        if (start.at > at || start.host != h || start.ticket != ticket) begin
          continue;
        end
        phases++;
        syncs += start.sync;
        first  = start.at;
      end

      // Requests refused at admission take no tag and end at once
      if (phases == 0) begin
        if (c inside {CplReserved, CplNodeFailed, CplRingDown, CplUnsupported}
            || t.op inside {OpReserve, OpRelease}) begin
          latency_untagged[h][c]++;
        end else begin
          tb_error($sformatf("%s code %s: completed with no tag allocation seen", t.describe(),
                             code_name(c)));
        end
        return;
      end

      attempt   = (t.attempt_time > model.csr_field(RegAttempt)) ? t.attempt_time
                                                                 : model.csr_field(RegAttempt);
      retry     = (t.retry_limit > model.csr_field(RegRetry)) ? t.retry_limit
                                                              : model.csr_field(RegRetry);
      tick      = (t.tick_div > model.csr_field(RegTickDiv)) ? t.tick_div
                                                             : model.csr_field(RegTickDiv);
      tick      = (tick == 0) ? 1 : tick;
      rmw_limit = (model.csr_field(RegRmwLimit) == 0) ? 1 : model.csr_field(RegRmwLimit);
      fail_limit = model.csr_field(RegFailLimit);
      interval  = (t.poll_interval < 1) ? 1 : t.poll_interval;
      phase_time = longint'(retry + 1) * attempt + 16;
      case (t.op)
        OpRmw:       allowed = 1 + rmw_limit + ((syncs != 0) ? 1 : 0);
        OpBroadcast: allowed = 1 + ((syncs != 0) ? ring_nodes[r] * (fail_limit + 1) : 0);
        default:     allowed = 1 + ((syncs != 0) ? 1 : 0);
      endcase
      if (t.op != OpPoll && phases > allowed) begin
        tb_error($sformatf("%s code %s: %0d phases started, the budget allows %0d", t.describe(),
                           code_name(c), phases, allowed));
      end
      if (t.op != OpBroadcast && syncs > 1) begin
        tb_error($sformatf("%s code %s: %0d sync phases", t.describe(), code_name(c), syncs));
      end
      limit = longint'(allowed) * phase_time + 32 + 2 * ring_trip_max[r];
      if (t.op == OpPoll) begin
        limit += longint'(t.poll_timeout + interval) * tick;
      end
      used = accept_start ? at - from : at - first;
      latency_count[h][c]++;
      if (used > latency_ring[r]) begin
        latency_ring[r] = used;
      end
      if (used > latency_code[h][c]) begin
        latency_code[h][c]  = used;
        latency_limit[h][c] = limit;
      end
      if (used > limit) begin
        tb_error($sformatf("%s code %s: completed %0d cycles after its %s at %0d, budget %0d for %0d phases",
                           t.describe(), code_name(c), used,
                           accept_start ? "acceptance" : "first tag",
                           accept_start ? from : first, limit, allowed));
      end
    endfunction

    // Arrival of a TAP completion at its port. Completions are shown in the
    // order they reach the TAP, so the first arrival since the request was
    // offered with its ring and code is its own. Those before it were ended
    // by a core reset or discarded after a TAP reset. The TAP sends its entry
    // index through the rings in place of its ticket.
    function bit tap_arrival(mpsn_txn t, int ring, int code, output int slot,
                             output longint unsigned from, output longint unsigned at);
      int tap;
      tap = int'(HostTap);
      for (int i = 0; i < host_arrivals[tap].size(); i++) begin
        host_arrival_t a;
        a = host_arrivals[tap][i];
        if (a.ring == ring && a.code == code && a.at >= t.push_at) begin
          slot = a.ticket;
          at   = a.at;
          from = t.push_at;
          if (tap_slot_last.exists(slot) && tap_slot_last[slot] > from) begin
            from = tap_slot_last[slot];
          end
          tap_slot_last[slot] = at;
          for (int k = 0; k <= i; k++) begin
            void'(host_arrivals[tap].pop_front());
          end
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Latency of a sequencer completion popped by seq_pop. The test gives the
    // request with push_at no later than the start of its list.
    function void seq_latency(mpsn_txn t);
      if (!budget_check) begin
        return;
      end
      if (!seq_arrival_known) begin
        tb_error($sformatf("%s code %s: no arrival at the sequencer port matches this completion",
                           t.describe(), code_name(t.code)));
        return;
      end
      check_latency(t, seq_arrival_ticket,
                    (seq_arrival_from > t.push_at) ? seq_arrival_from : t.push_at, seq_arrival_at);
    endfunction

    task automatic drain(int limit = 400000);
      bit              got;
      longint unsigned start;
      start = cycle;
      while (pending.size() != 0) begin
        pop_completion(got);
        if (cycle - start > limit) begin
          tb_error($sformatf("%0d requests never completed, first ticket %0d", pending.size(),
                             first_pending()));
          break;
        end
      end
    endtask

    function int first_pending();
      int key;
      if (pending.first(key)) begin
        return key;
      end
      return -1;
    endfunction

    function void complete(int ticket, int code, int ring, bit has_data, logic [31:0] data);
      mpsn_txn t;
      string   msg;
      if (!pending.exists(ticket)) begin
        tb_error($sformatf("completion for ticket %0d, which is not outstanding, code %s",
                           ticket, code_name(code)));
        return;
      end
      t = pending[ticket];
      pending.delete(ticket);
      t.done     = 1'b1;
      t.code     = code;
      t.has_data = has_data;
      t.cpl_data = data;
      t.cpl_at   = cycle;
      completed++;
      finished.push_back(t);
      if (finished.size() > 4096) begin
        void'(finished.pop_front());
      end
      tb_debug($sformatf("completed %s code %s data %08h", t.describe(), code_name(code), data));
      if (ring != t.ring) begin
        tb_error($sformatf("completion ring %0d for %s", ring, t.describe()));
      end
      if (t.op inside {OpRead, OpWrite, OpRmw, OpPoll}) begin
        if (node_order[t.ring][t.node].size() == 0 || node_order[t.ring][t.node][0] != t) begin
          tb_error($sformatf("completed out of acceptance order: %s", t.describe()));
          for (int i = 0; i < node_order[t.ring][t.node].size(); i++) begin
            if (node_order[t.ring][t.node][i] == t) begin
              node_order[t.ring][t.node].delete(i);
              break;
            end
          end
        end else begin
          void'(node_order[t.ring][t.node].pop_front());
        end
      end
      if (t.op == OpWrite && code == CplOk) begin
        ok_writes[t.ring]++;
      end
      if (t.op == OpBroadcast) begin
        check_bcast_sync(t);
      end
      if (final_check) begin
        msg = check_final(t);
        if (msg != "") begin
          tb_error($sformatf("%s: %s", t.describe(), msg));
        end
      end
      msg = model.check(t);
      if (msg != "") begin
        tb_error($sformatf("%s code %s: %s", t.describe(), code_name(code), msg));
      end
    endfunction

    // The answer that ended a unicast transaction must be a FINAL of one of
    // its own phases, same tag, sequence number, op and address, seen at the
    // controller receive port after that phase was first sent. Requests of
    // one host to one node are serialized, so the phases on the transmit
    // side are taken in order, each by one transaction only.
    longint unsigned serial_used [NumHostIds][NumRings][MaxNodes];

    function string check_final(mpsn_txn t);
      pkt_op_e         op;
      mon_pkt_t        req;
      longint unsigned first_tx;
      longint unsigned phase_start;
      int              phases;
      logic [6:0]      last_seq;
      bit              have_seq;
      bit              checked;
      int              r;
      int              n;
      r = t.ring;
      n = t.node;
      if (!(t.op inside {OpRead, OpWrite, OpRmw, OpPoll})) begin
        return "";
      end
      checked = (t.code inside {CplOk, CplBusy, CplBridgeTmo, CplInstReset, CplNoRecord,
                                CplBadReg}) && !(t.op == OpRmw && t.code != CplOk);
      if (t.code inside {CplNotSent, CplReserved, CplNodeFailed, CplRingDown, CplUnsupported}) begin
        return "";
      end
      op = (t.op == OpWrite) ? PktWrite : (t.op == OpRmw) ? PktCas : PktRead;

      phases   = 0;
      first_tx = 0;
      have_seq = 1'b0;
      for (int i = 0; i < tx_req[r][n].size(); i++) begin
        req = tx_req[r][n][i];
        if (req.serial <= serial_used[t.host][r][n] || int'(req.hdr.host) != t.host
            || req.at < t.push_at) begin
          continue;
        end
        if (!req.hdr.retry && (!have_seq || req.hdr.seq != last_seq)) begin
          phases++;
          last_seq = req.hdr.seq;
          have_seq = 1'b1;
          if (first_tx == 0) begin
            first_tx = req.at;
          end
        end
        if (req.hdr.op != op || req.hdr.addr != t.addr || req.hdr.retry) begin
          continue;
        end
        phase_start = req.at;

        // Unchecked outcomes take their first phase of the op
        if (!checked) begin
          serial_used[t.host][r][n] = last_serial_of(r, n, req);
          return "";
        end

        for (int k = 0; k < rx_fin[r][n].size(); k++) begin
          mon_pkt_t rsp;
          int       cpl;
          rsp = rx_fin[r][n][k];
          if (rsp.at < phase_start || rsp.at > t.cpl_at) begin
            continue;
          end
          if (rsp.hdr.tag != req.hdr.tag || rsp.hdr.host != req.hdr.host
              || rsp.hdr.op != req.hdr.op || rsp.hdr.seq != req.hdr.seq
              || rsp.hdr.addr != req.hdr.addr) begin
            continue;
          end
          cpl = node_to_cpl(int'(rsp.plain[62:59]));
          if (t.op == OpRmw) begin
            if (rsp.plain[62:59] != NodeOk) begin
              continue;
            end
          end else if (cpl != t.code) begin
            continue;
          end
          if (t.op inside {OpRead, OpPoll} && t.code == CplOk
              && rsp.plain[47:16] != t.cpl_data) begin
            continue;
          end
          serial_used[t.host][r][n] = last_serial_of(r, n, req);
          if (t.op == OpRead && t.addr == {1'b0, InstStatus} && t.code == CplOk
              && !rsp.plain[58]) begin
            return "clear-on-read status answered without the side-effect flag";
          end
          if (budget_check && first_tx != 0) begin
            longint unsigned limit;
            longint unsigned used;
            limit = longint'(phases) * (model.csr_field(RegRetry) + 1)
                  * model.csr_field(RegAttempt) + 2 * ring_trip_max[r];
            used  = rsp.at - first_tx;
            if (used > budget_worst[r]) begin
              budget_worst[r] = used;
            end
            if (used > limit) begin
              return $sformatf("answered %0d cycles after its first packet, budget %0d for %0d phases",
                               used, limit, phases);
            end
          end
          return "";
        end
      end
      if (!checked) begin
        return "";
      end
      return $sformatf("no FINAL of any phase of op %0d addr %04h sent after acceptance backs this completion",
                       op, t.addr);
    endfunction

    // Serial of the last transmission, retries included, of a phase
    function longint unsigned last_serial_of(int r, int n, mon_pkt_t req);
      longint unsigned last;
      last = req.serial;
      for (int i = 0; i < tx_req[r][n].size(); i++) begin
        if (tx_req[r][n][i].serial > last && tx_req[r][n][i].hdr.seq == req.hdr.seq
            && tx_req[r][n][i].hdr.tag == req.hdr.tag && tx_req[r][n][i].hdr.op == req.hdr.op
            && tx_req[r][n][i].hdr.host == req.hdr.host) begin
          last = tx_req[r][n][i].serial;
        end
      end
      return last;
    endfunction

    // -------------------------------------------------------------------------
    // Broadcast synchronization
    // -------------------------------------------------------------------------

    // Called at a core reset and at the start, when every pair is unsynchronized
    function void reset_bcast_tracking(longint unsigned at);
      bc_reset_at = at;
      for (int r = 0; r < NumRings; r++) begin
        bc_need_sync[r]  = 1'b0;
        bc_since_sync[r] = 0;
        bc_prev_first[r] = at;
        bc_resyncs[r]    = 0;
      end
    endfunction

    // True when host 0 sent a sync op to every node of the ring in the window
    function bit ring_synced(int r, longint unsigned from, longint unsigned upto);
      for (int n = 0; n < ring_nodes[r]; n++) begin
        bit found;
        found = 1'b0;
        for (int i = tx_req[r][n].size() - 1; i >= 0 && !found; i--) begin
          mon_pkt_t req;
          req = tx_req[r][n][i];
          if (req.hdr.host == HostApb && req.hdr.op == PktSync && req.at > from && req.at < upto) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // A host-0 broadcast after one that ended PARTIAL or TIMEOUT, or after 64
    // broadcasts since the last synchronization, follows a sync op to every
    // node of the ring. Broadcasts of one host on a ring are serialized.
    function void check_bcast_sync(mpsn_txn t);
      longint unsigned first;
      bit              synced;
      int              r;
      r     = t.ring;
      first = 0;
      if (t.host != 0) begin
        return;
      end
      for (int i = 0; i < tx_bc[r].size(); i++) begin
        if (tx_bc[r][i].hdr.host == HostApb && !tx_bc[r][i].hdr.retry
            && tx_bc[r][i].at >= t.push_at && tx_bc[r][i].at > bc_prev_first[r]) begin
          first = tx_bc[r][i].at;
          break;
        end
      end
      if (first == 0) begin
        return;
      end
      synced = ring_synced(r, bc_prev_first[r], first);
      if ((bc_need_sync[r] || bc_since_sync[r] >= 64) && !synced) begin
        tb_error($sformatf("%s sent at %0d without a sync op to every node of ring %0d (%s)",
                           t.describe(), first, r,
                           bc_need_sync[r] ? "previous broadcast ended PARTIAL or TIMEOUT"
                                           : "64 broadcasts since the last synchronization"));
        // One report per missed synchronization
        bc_since_sync[r] = 0;
      end
      if (synced) begin
        bc_resyncs[r]++;
        bc_since_sync[r] = 0;
      end
      bc_since_sync[r]++;
      bc_need_sync[r]  = t.code inside {CplPartial, CplTimeout};
      bc_prev_first[r] = first;
    endfunction

    // The first packet of host h to node r.n sent after a cycle must be a sync
    // op, for a pair that was left unsynchronized
    function void expect_sync_first(int h, int r, int n, longint unsigned since, string what);
      for (int i = 0; i < tx_req[r][n].size(); i++) begin
        mon_pkt_t req;
        req = tx_req[r][n][i];
        if (int'(req.hdr.host) == h && req.at >= since) begin
          if (req.hdr.op != PktSync || req.hdr.retry) begin
            tb_error($sformatf("%s: first packet of host %0d to node %0d.%0d is %s, not a sync op",
                               what, h, r, n, hdr_str(req.hdr)));
          end
          return;
        end
      end
      tb_error($sformatf("%s: host %0d sent nothing to node %0d.%0d", what, h, r, n));
    endfunction

    // -------------------------------------------------------------------------
    // TAP host
    // -------------------------------------------------------------------------

    function packet_dr_t tap_request_bits(mpsn_txn t);
      packet_dr_t bits;
      bits          = '0;
      bits[143]     = 1'b1;
      bits[142:138] = 5'($urandom);
      bits[137:135] = 3'(t.op);
      bits[134:133] = 2'(t.ring);
      bits[132:127] = 6'(t.node);
      bits[126:111] = t.addr;
      bits[110:79]  = t.data;
      bits[78:47]   = t.mask;
      bits[46:31]   = 16'(t.poll_interval);
      bits[30:15]   = 16'(t.poll_timeout);
      bits[14:8]    = 7'(t.ack_expected);
      bits[7:0]     = 8'($urandom);
      return bits;
    endfunction

    // Completion shown by a Capture-DR, host_cpl_t from the most significant
    // bit: host, ring, ticket, code, has_data, data
    function void tap_capture(packet_dr_t bits);
      mpsn_txn t;
      int      host;
      int      ring;
      int      ticket;
      int      code;
      bit      has_data;
      logic [31:0] data;
      tap_last_capture = bits;
      if (bits[142]) begin
        tap_core_reset_seen = 1'b1;
      end
      if (bits[139:49] != '0) begin
        tb_error($sformatf("PACKET capture bits 139 to 49 not zero: %036h", bits));
      end
      if (!bits[143]) begin
        if (bits[48:0] != '0) begin
          tb_error($sformatf("PACKET capture without a completion shows %013h", bits[48:0]));
        end
        return;
      end
      host     = int'(bits[48:47]);
      ring     = int'(bits[46:45]);
      ticket   = int'(bits[44:37]);
      code     = int'(bits[36:33]);
      has_data = bits[32];
      data     = bits[31:0];
      tap_completed++;
      if (host != HostTapId) begin
        tb_error($sformatf("TAP completion names host %0d", host));
      end
      t = tap_take(ticket, ring);
      if (t == null) begin
        tb_error($sformatf("TAP completion for ticket %0d, which is not outstanding, code %s",
                           ticket, code_name(code)));
        return;
      end
      t.done     = 1'b1;
      t.code     = code;
      t.has_data = has_data;
      t.cpl_data = data;
      t.cpl_at   = cycle;
      tb_debug($sformatf("TAP completed %s code %s data %08h", t.describe(), code_name(code),
                         data));
      if (ring != t.ring) begin
        tb_error($sformatf("TAP completion ring %0d for %s", ring, t.describe()));
      end
      if (t.op inside {OpRead, OpWrite, OpRmw, OpPoll} && code != CplCoreReset) begin
        if (tap_order[t.ring][t.node].size() == 0 || tap_order[t.ring][t.node][0] != t) begin
          tb_error($sformatf("TAP completed out of acceptance order: %s", t.describe()));
        end
      end
      for (int i = 0; i < tap_order[t.ring][t.node].size(); i++) begin
        if (tap_order[t.ring][t.node][i] == t) begin
          tap_order[t.ring][t.node].delete(i);
          break;
        end
      end
      if (code != CplCoreReset) begin
        longint unsigned from;
        longint unsigned arrival;
        int              slot;
        if (tap_arrival(t, ring, code, slot, from, arrival)) begin
          if (budget_check) begin
            check_latency(t, slot, from, arrival);
          end
        end else if (budget_check) begin
          tb_error($sformatf("%s code %s: no arrival at the TAP port matches this completion",
                             t.describe(), code_name(code)));
        end
      end
      if (final_check && code != CplCoreReset) begin
        string msg;
        msg = check_final(t);
        if (msg != "") begin
          tb_error($sformatf("%s: %s", t.describe(), msg));
        end
      end
      begin
        string msg;
        msg = model.check(t);
        if (msg != "") begin
          tb_error($sformatf("%s code %s: %s", t.describe(), code_name(code), msg));
        end
      end
    endfunction

    // Request a completion belongs to. A ticket the TAP issued twice names
    // more than one, and the ring of the completion picks among them.
    function mpsn_txn tap_take(int ticket, int ring);
      mpsn_txn t;
      if (tap_pending.exists(ticket) && (tap_pending[ticket].ring == ring
                                         || !tap_repeat.exists(ticket))) begin
        t = tap_pending[ticket];
        tap_pending.delete(ticket);
        return t;
      end
      if (!tap_repeat.exists(ticket)) begin
        return null;
      end
      foreach (tap_repeat[ticket][i]) begin
        if (tap_repeat[ticket][i].ring == ring) begin
          t = tap_repeat[ticket][i];
          tap_repeat[ticket].delete(i);
          break;
        end
      end
      if (t == null) begin
        t = tap_repeat[ticket].pop_front();
      end
      if (tap_repeat[ticket].size() == 0) begin
        tap_repeat.delete(ticket);
      end
      return t;
    endfunction

    task automatic tap_lock();
      while (jtag.busy) begin
        @(posedge jtag.vif.tck);
      end
      jtag.busy = 1'b1;
    endtask

    function void tap_unlock();
      jtag.busy = 1'b0;
    endfunction

    // One scan without a request; pops a completion if one is held
    task automatic tap_status(output packet_dr_t captured);
      tap_lock();
      jtag.select(IrPacket);
      jtag.dr_scan(PacketLen, '0, captured);
      tap_unlock();
      tap_capture(captured);
    endtask

    // Offers a request on Update-DR; the next capture that no longer shows
    // the request crossing tells whether it was refused
    task automatic tap_try(mpsn_txn t, output bit ok);
      packet_dr_t      captured;
      int              scans;
      longint unsigned offered_at;
      tap_lock();
      jtag.select(IrPacket);
      offered_at = cycle;
      jtag.dr_scan(PacketLen, tap_request_bits(t), captured);
      jtag.idle(4);
      tap_unlock();
      tap_capture(captured);
      scans = 0;
      forever begin
        tap_lock();
        jtag.dr_scan(PacketLen, '0, captured);
        tap_unlock();
        if (!captured[140]) begin
          break;
        end
        tap_capture(captured);
        scans++;
        if (scans > 50) begin
          tb_error("TAP request still crossing after 50 scans");
          break;
        end
      end
      ok = !captured[141];
      if (ok) begin
        t.host    = HostTapId;
        t.ticket  = tap_next_ticket;
        t.push_at = offered_at;
        timing_at_accept(t);
        model.other_hosts = 1'b1;
        tap_next_ticket = (tap_next_ticket + 1) % 256;

        // The TAP refuses a request whose ticket is still outstanding. One
        // taken anyway is kept apart, so both completions can be matched.
        if (tap_pending.exists(t.ticket)) begin
          tb_error($sformatf("TAP accepted a request on ticket %0d, outstanding for %s: %s",
                             t.ticket, tap_pending[t.ticket].describe(), t.describe()));
          tap_repeat[t.ticket].push_back(t);
        end else begin
          tap_pending[t.ticket] = t;
        end
        if (t.op inside {OpRead, OpWrite, OpRmw, OpPoll}) begin
          tap_order[t.ring][t.node].push_back(t);
        end
        tap_accepted++;
        tb_debug($sformatf("TAP accepted %s", t.describe()));
      end else begin
        tap_refused++;
        if (tap_pending.exists(tap_next_ticket)) begin
          tap_guard_refused++;
        end
      end
      tap_capture(captured);
    endtask

    task automatic tap_issue(mpsn_txn t, int tries_limit = 2000);
      bit ok;
      int tries;
      tries = 0;
      forever begin
        tap_try(t, ok);
        if (ok) begin
          break;
        end
        tries++;
        if (tries > tries_limit) begin
          tb_error($sformatf("TAP request refused %0d times: %s", tries, t.describe()));
          break;
        end
      end
    endtask

    task automatic tap_wait_done(mpsn_txn t, int limit = 400000);
      packet_dr_t      captured;
      longint unsigned start;
      start = cycle;
      while (!t.done) begin
        tap_status(captured);
        if (cycle - start > limit) begin
          tb_error($sformatf("no TAP completion after %0d cycles: %s", limit, t.describe()));
          break;
        end
      end
    endtask

    task automatic tap_drain(int limit = 400000);
      packet_dr_t      captured;
      longint unsigned start;
      start = cycle;
      while (tap_pending.size() != 0 || tap_repeat.size() != 0) begin
        tap_status(captured);
        if (cycle - start > limit) begin
          int key;
          if (tap_pending.first(key)) begin
            tb_error($sformatf("%0d TAP requests never completed, first %s",
                               tap_pending.size() + tap_repeat.size(),
                               tap_pending[key].describe()));
          end else begin
            tb_error($sformatf("%0d TAP requests on repeated tickets never completed",
                               tap_repeat.size()));
          end
          break;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Sequencer
    // -------------------------------------------------------------------------

    task automatic seq_store(int index, logic [31:0] words [5]);
      model.other_hosts = 1'b1;
      csr_write(RegSeqAddr, 32'(index));
      for (int w = 0; w < 5; w++) begin
        csr_write(RegSeqWord + 4 * w, words[w]);
      end
      csr_write(RegSeqWrite, 32'h1);
    endtask

    // Pops one completion queue entry
    task automatic seq_pop(output bit got, output int index, output int code, output int ring,
                           output bit has_data, output logic [31:0] data);
      logic [31:0] head;
      csr_read(RegSeqCqHead, head);
      got      = head[31];
      has_data = head[30];
      code     = int'(head[27:24]);
      ring     = int'(head[21:20]);
      index    = int'(head[8:0]);
      data     = 32'h0;
      if (got && has_data) begin
        csr_read(RegSeqCqData, data);
      end
      if (!got && head != 32'h0) begin
        tb_error($sformatf("SEQ_CQ_HEAD %08h without valid is not zero", head));
      end

      // The queue takes completions in the order its port does
      if (got) begin
        host_arrival_t a;
        seq_arrival_known = 1'b0;
        if (host_arrivals[HostSeqId].size() != 0) begin
          a = host_arrivals[HostSeqId].pop_front();
          seq_arrival_known  = (a.ring == ring) && (a.code == code);
          seq_arrival_at     = a.at;
          seq_arrival_ticket = a.ticket;
          seq_arrival_from   = seq_ticket_last.exists(a.ticket) ? seq_ticket_last[a.ticket] : 0;
          seq_ticket_last[a.ticket] = a.at;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    function void final_checks();
      string first;
      int    count;
      if (pending.size() != 0) begin
        tb_error($sformatf("%0d requests never completed", pending.size()));
      end
      if (tap_pending.size() != 0 || tap_repeat.size() != 0) begin
        tb_error($sformatf("%0d TAP requests never completed",
                           tap_pending.size() + tap_repeat.size()));
      end
      for (int r = 0; r < NumRings; r++) begin
        for (int n = 0; n < ring_nodes[r]; n++) begin
          count = model.leftover(r, n, first);
          if (count != 0) begin
            tb_error($sformatf("node %0d.%0d: %0d instrument accesses no completion accounts for, first %s",
                               r, n, count, first));
          end
        end
      end
      $display("SUMMARY accepted %0d completed %0d refused %0d apb transfers %0d max wait %0d",
               accepted, completed, refused, apb.transfers, apb.max_wait);
      if (jtag.scans != 0) begin
        $display("SUMMARY TAP accepted %0d completed %0d refused %0d scans %0d", tap_accepted,
                 tap_completed, tap_refused, jtag.scans);
      end
      for (int c = 0; c < 16; c++) begin
        if (model.code_count[c] != 0) begin
          $display("SUMMARY code %s %0d", code_name(c), model.code_count[c]);
        end
      end
      for (int r = 0; r < NumRings; r++) begin
        if (latency_ring[r] != 0) begin
          $display("SUMMARY latency ring %0d worst %0d cycles", r, latency_ring[r]);
        end
      end
      for (int h = 0; h < NumHostIds; h++) begin
        for (int c = 0; c < 16; c++) begin
          if (latency_count[h][c] != 0 || latency_untagged[h][c] != 0) begin
            $display("SUMMARY latency host %0d code %s worst %0d cycles of %0d allowed, %0d measured, %0d without a tag",
                     h, code_name(c), latency_code[h][c], latency_limit[h][c],
                     latency_count[h][c], latency_untagged[h][c]);
          end
        end
      end
    endfunction

  endclass

endpackage

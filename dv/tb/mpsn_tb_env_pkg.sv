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

  localparam logic [31:0] WindowBase = 32'h8000_0000;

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
    bit              final_check;
    longint unsigned budget_worst [NumRings];
    logic [31:0]     desc_last  [int];

    function new(virtual mpsn_apb_if vif);
      apb          = new(vif);
      model        = new();
      accepted     = 0;
      completed    = 0;
      refused      = 0;
      budget_check = 1'b0;
      final_check  = 1'b1;
      for (int r = 0; r < NumRings; r++) begin
        ok_writes[r]    = 0;
        budget_worst[r] = 0;
      end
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

    task automatic pop_completion(output bit got);
      logic [31:0] head;
      logic [31:0] data;
      csr_read(RegCplHead, head);
      got = head[31];
      if (!got) begin
        return;
      end
      data = 32'h0;
      if (head[30]) begin
        csr_read(RegCplData, data);
      end
      complete(int'(head[7:0]), int'(head[27:24]), int'(head[21:20]), head[30], data);
    endtask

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
    longint unsigned serial_used [NumRings][MaxNodes];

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
        if (req.serial <= serial_used[r][n] || req.hdr.host != HostApb || req.at < t.push_at) begin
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
          serial_used[r][n] = last_serial_of(r, n, req);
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
          serial_used[r][n] = last_serial_of(r, n, req);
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
            && tx_req[r][n][i].hdr.tag == req.hdr.tag && tx_req[r][n][i].hdr.op == req.hdr.op) begin
          last = tx_req[r][n][i].serial;
        end
      end
      return last;
    endfunction

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------

    function void final_checks();
      string first;
      int    count;
      if (pending.size() != 0) begin
        tb_error($sformatf("%0d requests never completed", pending.size()));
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
      for (int c = 0; c < 16; c++) begin
        if (model.code_count[c] != 0) begin
          $display("SUMMARY code %s %0d", code_name(c), model.code_count[c]);
        end
      end
    endfunction

  endclass

endpackage

// =============================================================================
// mpsn_ref_model.sv : transaction-level reference model of the block
// =============================================================================

package mpsn_ref_pkg;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;

  // ===========================================================================
  // Code sets
  // ===========================================================================

  localparam int unsigned CodeOk        = 1 << CplOk;
  localparam int unsigned CodesUnknown  = (1 << CplTimeout) | (1 << CplNoRecord);
  localparam int unsigned CodesRefused  = (1 << CplBusy) | (1 << CplInstReset);
  localparam int unsigned CodesAny      = 32'h0000_FFFF;

  function automatic bit code_applies_nothing(int code);
    case (code)
      CplNotSent, CplBusy, CplBridgeTmo, CplInstReset, CplBadReg, CplReserved,
      CplNodeFailed, CplRingDown, CplUnsupported, CplPollTimeout,
      CplConflict, CplPartial: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic string code_name(int code);
    string names [16] = '{"OK", "CONFLICT", "TIMEOUT", "NOT_SENT", "BUSY", "BRIDGE_TIMEOUT",
                          "INST_RESET", "NO_RECORD", "BAD_REG", "RESERVED", "NODE_FAILED",
                          "RING_DOWN", "POLL_TIMEOUT", "PARTIAL", "UNSUPPORTED", "CORE_RESET"};
    return names[code & 15];
  endfunction

  // Node answer code to completion code
  function automatic int node_to_cpl(int node_code);
    case (node_code)
      NodeOk:          return CplOk;
      NodeBusy:        return CplBusy;
      NodeStalled:     return CplBusy;
      NodeBridgeTmo:   return CplBridgeTmo;
      NodeInstReset:   return CplInstReset;
      NodeNoRecord:    return CplNoRecord;
      NodeBadReg:      return CplBadReg;
      default:         return -1;
    endcase
  endfunction

  // ===========================================================================
  // Fault records
  // ===========================================================================

  localparam int FaultTimeout    = 1;
  localparam int FaultNotSent    = 2;
  localparam int FaultNodeFailed = 3;
  localparam int FaultRingDown   = 4;
  localparam int FaultSyncLost   = 5;
  localparam int FaultNoRecord   = 6;
  localparam int FaultPartial    = 7;
  localparam int FaultBridge     = 8;
  localparam int FaultFifoDepth  = 32;
  localparam int FaultStageDepth = 8;

  // A predicted record. Node or tag -1 is not predicted. The record arises
  // between lo and hi, and its tag is held at least from held_from to
  // held_to.
  typedef struct {
    int              id;
    int              ring;
    int              node;
    int              tag;
    int              cause;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned held_from;
    longint unsigned held_to;
    int              after;
    string           what;
  } fault_rec_t;

  // A record read from FAULT_HEAD
  typedef struct {
    int ring;
    int node;
    int tag;
    int cause;
  } fault_seen_t;

  function automatic string fault_cause_name(int cause);
    string names [9] = '{"none", "TIMEOUT", "NOT_SENT", "NODE_FAILED", "RING_DOWN",
                         "SYNC_LOST", "NO_RECORD", "PARTIAL", "BRIDGE"};
    return (cause >= 1 && cause <= 8) ? names[cause] : $sformatf("cause %0d", cause);
  endfunction

  function automatic string fault_seen_str(fault_seen_t s);
    return $sformatf("ring %0d node %0d tag %0d %s", s.ring, s.node, s.tag,
                     fault_cause_name(s.cause));
  endfunction

  // ===========================================================================
  // One host request
  // ===========================================================================

  class mpsn_txn;
    int              ticket;
    int              host;
    host_op_e        op;
    int              ring;
    int              node;
    logic [15:0]     addr;
    logic [31:0]     data;
    logic [31:0]     mask;
    int              poll_interval;
    int              poll_timeout;
    int              ack_expected;
    bit              window;
    int unsigned     allowed;
    longint unsigned push_at;
    bit              done;
    int              code;
    bit              has_data;
    logic [31:0]     cpl_data;
    longint unsigned cpl_at;

    // Timing registers at acceptance, for the latency budget
    int              attempt_time;
    int              retry_limit;
    int              tick_div;

    function new();
      host         = 0;
      allowed      = CodeOk;
      done         = 1'b0;
      attempt_time = 0;
      retry_limit  = 0;
      tick_div     = 0;
    endfunction

    function string describe();
      return $sformatf("host %0d ticket %0d %s ring %0d node %0d addr %04h data %08h mask %08h",
                       host, ticket, op.name(), ring, node, addr, data, mask);
    endfunction
  endclass

  // ===========================================================================
  // Model
  // ===========================================================================

  typedef struct {
    bit          write;
    logic [14:0] addr;
    logic [31:0] data;
  } maybe_t;

  class mpsn_ref_model;

    // Controller registers
    logic [31:0] csr_value [int];
    logic [31:0] csr_mask  [int];
    int          next_ticket;

    // Node state
    logic [31:0] inst_value [NumRings][MaxNodes][int];
    logic [31:0] group_mask [NumRings][MaxNodes];
    logic [31:0] node_delin [NumRings][MaxNodes];
    logic [31:0] bridge_tmo [NumRings][MaxNodes];
    logic [31:0] insert_lim [NumRings][MaxNodes];
    int          cursor     [NumRings][MaxNodes];
    maybe_t      maybe      [NumRings][MaxNodes][$];
    bit          loose      [NumRings][MaxNodes];
    bit          unknown    [NumRings][MaxNodes][int];
    bit          all_unknown [NumRings][MaxNodes];

    // Instrument side down as the ring side sees it, in reset or with its
    // clock stopped for 64 core cycles, set by the test that stops it
    bit          inst_down  [NumRings][MaxNodes];

    // Counters and switches set by tests
    bit          clean;
    bit          probes_used;
    bit          other_hosts;
    int unsigned code_count [16];

    // Fault log
    bit          fault_track;
    fault_rec_t  fault_expect [$];
    int          fault_ids;
    int          fault_timeouts [NumRings][MaxNodes];
    bit          fault_failed   [NumRings][MaxNodes];
    logic [9:0]  fault_irq;

    function new();
      reset_controller();
      for (int r = 0; r < NumRings; r++) begin
        for (int n = 0; n < MaxNodes; n++) begin
          reset_node_regs(r, n);
          cursor[r][n]    = 0;
          loose[r][n]     = 1'b0;
          inst_down[r][n] = 1'b0;
        end
      end
      clean       = 1'b1;
      probes_used = 1'b0;
      other_hosts = 1'b0;
      fault_track = 1'b0;
      fault_ids   = 0;
      fault_irq   = '0;
      for (int r = 0; r < NumRings; r++) begin
        for (int n = 0; n < MaxNodes; n++) begin
          fault_timeouts[r][n] = 0;
          fault_failed[r][n]   = 1'b0;
        end
      end
      for (int c = 0; c < 16; c++) begin
        code_count[c] = 0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Controller registers
    // -------------------------------------------------------------------------

    function void def_csr(int offset, logic [31:0] reset, logic [31:0] mask);
      csr_value[offset] = reset;
      csr_mask[offset]  = mask;
    endfunction

    function void reset_controller();
      csr_value.delete();
      csr_mask.delete();
      def_csr(12'h010, 32'h0, 32'h007F_3F37);
      def_csr(12'h014, 32'h0, 32'h0000_FFFF);
      def_csr(12'h018, 32'h0, 32'hFFFF_FFFF);
      def_csr(12'h01C, 32'h0, 32'hFFFF_FFFF);
      def_csr(12'h020, 32'h0, 32'hFFFF_FFFF);
      def_csr(12'h040, 32'h0000_1000, 32'h00FF_FFFF);
      def_csr(12'h044, 32'h3, 32'hF);
      def_csr(12'h048, 32'h0000_1000, 32'h00FF_FFFF);
      def_csr(12'h04C, 32'h4, 32'hF);
      def_csr(12'h050, 32'h4, 32'hF);
      def_csr(12'h054, 32'd450, 32'hFFF);
      def_csr(12'h058, 32'd16, 32'h1F);
      def_csr(12'h05C, 32'd32, 32'hFF);
      def_csr(12'h060, 32'h0000_0607, 32'h0000_0F0F);
      def_csr(12'h064, 32'h0001_0000, 32'h00FF_FFFF);
      def_csr(12'h070, 32'h4040_4040, 32'hFFFF_FFFF);
      def_csr(12'h304, 32'h0, 32'h0000_07FF);
      next_ticket = 0;
    endfunction

    function bit csr_is_rw(int offset);
      return csr_value.exists(offset);
    endfunction

    function void csr_write(int offset, logic [31:0] data);
      if (csr_is_rw(offset)) begin
        csr_value[offset] = data & csr_mask[offset];
      end

      // FAILED[r] and IRQ_STATUS are write-one-to-clear
      if (offset >= 12'h100 && offset < 12'h120) begin
        for (int b = 0; b < 32; b++) begin
          if (data[b]) begin
            fault_failed[(offset - 12'h100) / 8][32 * ((offset / 4) % 2) + b] = 1'b0;
          end
        end
      end
      if (offset == 12'h300) begin
        fault_irq = fault_irq & ~data[9:0];
      end
    endfunction

    function logic [31:0] csr_read(int offset);
      if (offset == 12'h000) begin
        return 32'h4D50_0103;
      end
      if (csr_is_rw(offset)) begin
        return csr_value[offset];
      end
      return 32'h0;
    endfunction

    function int csr_field(int offset);
      return int'(csr_value[offset]);
    endfunction

    function int take_ticket();
      int t;
      t           = next_ticket;
      next_ticket = (next_ticket + 1) % 256;
      return t;
    endfunction

    // -------------------------------------------------------------------------
    // Node state
    // -------------------------------------------------------------------------

    function void reset_node_regs(int r, int n);
      group_mask[r][n] = 32'h0;
      node_delin[r][n] = 32'h0000_0607;
      bridge_tmo[r][n] = 32'h0000_0400;
      insert_lim[r][n] = 32'h0000_0400;
    endfunction

    // Plain read-write instrument registers and their implemented bits
    function bit inst_plain(logic [14:0] addr, output logic [31:0] mask);
      mask = 32'hFFFF_FFFF;
      if (addr >= InstScratch && addr < InstScratch + InstScratchLen) begin
        return 1'b1;
      end
      if (addr < InstDacBase + InstDacCount) begin
        mask = 32'h0000_FFFF;
        return 1'b1;
      end
      if (addr == InstHeater) begin
        mask = 32'h0000_FFFF;
        return 1'b1;
      end
      if (addr == InstTiaGain) begin
        mask = 32'h0000_0007;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic [31:0] inst_predict(int r, int n, logic [14:0] addr);
      if (inst_value[r][n].exists(int'(addr))) begin
        return inst_value[r][n][int'(addr)];
      end
      if (addr >= InstScratch && addr < InstScratch + InstScratchLen) begin
        return inst_scratch_init(r, n, int'(addr - InstScratch));
      end
      return 32'h0;
    endfunction

    function void inst_update(int r, int n, logic [14:0] addr, logic [31:0] data);
      logic [31:0] mask;
      if (inst_plain(addr, mask)) begin
        inst_value[r][n][int'(addr)] = data & mask;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Instrument access log
    // -------------------------------------------------------------------------

    function bit maybe_match(int r, int n, inst_access_t a, bit take);
      for (int i = 0; i < maybe[r][n].size(); i++) begin
        if (maybe[r][n][i].write == a.write && maybe[r][n][i].addr == a.addr
            && (!a.write || maybe[r][n][i].data == a.data)) begin
          if (take) begin
            maybe[r][n].delete(i);
          end
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Next access of a node that belongs to the request being checked. An
    // access that an earlier request of unknown outcome may have made is
    // skipped, unless it is the only candidate.
    function bit next_access(int r, int n, bit write, logic [14:0] addr, output inst_access_t a);
      while (cursor[r][n] < inst_log[r][n].size()) begin
        a = inst_log[r][n][cursor[r][n]];
        cursor[r][n]++;
        if (maybe_match(r, n, a, 1'b0)) begin
          bit later;
          later = cursor[r][n] < inst_log[r][n].size()
               && inst_log[r][n][cursor[r][n]].write == write
               && inst_log[r][n][cursor[r][n]].addr == addr;
          if (!(a.write == write && a.addr == addr) || later) begin
            void'(maybe_match(r, n, a, 1'b1));
            continue;
          end
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void add_maybe(int r, int n, bit write, logic [14:0] addr, logic [31:0] data);
      maybe_t m;
      m.write = write;
      m.addr  = addr;
      m.data  = data;
      maybe[r][n].push_back(m);
    endfunction

    // Accesses no completion accounts for
    function int leftover(int r, int n, output string first);
      int count;
      count = 0;
      first = "";
      if (loose[r][n]) begin
        return 0;
      end
      while (cursor[r][n] < inst_log[r][n].size()) begin
        inst_access_t a;
        a = inst_log[r][n][cursor[r][n]];
        cursor[r][n]++;
        if (maybe_match(r, n, a, 1'b1)) begin
          continue;
        end
        if (count == 0) begin
          first = $sformatf("%s %04h data %08h at %0d", a.write ? "write" : "read", a.addr,
                            a.data, a.at);
        end
        count++;
      end
      return count;
    endfunction

    function void make_loose(int r, int n);
      loose[r][n]       = 1'b1;
      all_unknown[r][n] = 1'b1;
      cursor[r][n]      = inst_log[r][n].size();
      inst_value[r][n].delete();
    endfunction

    // -------------------------------------------------------------------------
    // Completion check
    // -------------------------------------------------------------------------

    // Access accounting runs even when the record fields are wrong, so one
    // bad completion does not throw the instrument log out of step
    function string check(mpsn_txn t);
      string op_msg;
      string record_msg;
      bit    data_op;
      record_msg = "";
      code_count[t.code & 15]++;
      if (fault_track) begin
        fault_from_completion(t);
      end
      if (((t.allowed >> t.code) & 1) == 0) begin
        return $sformatf("code %s not expected", code_name(t.code));
      end
      // Data follows by op and code ("Host Requests and Completions"); a
      // poll that timed out carries data only after a read completed
      if (t.code == CplCoreReset) begin
        data_op = t.op inside {OpRead, OpRmw, OpPoll, OpBroadcast};
      end else begin
        case (t.op)
          OpRead, OpRmw: data_op = (t.code == CplOk);
          OpPoll:        data_op = (t.code == CplOk) || ((t.code == CplPollTimeout) && t.has_data);
          OpBroadcast:   data_op = (t.code == CplOk) || (t.code == CplPartial);
          default:       data_op = 1'b0;
        endcase
      end
      if (t.has_data != data_op) begin
        record_msg = $sformatf("has_data %0d for op %s; ", t.has_data, t.op.name());
      end
      if (t.code == CplCoreReset && t.cpl_data != 32'h0) begin
        record_msg = {record_msg, $sformatf("CORE_RESET completion carries data %08h; ", t.cpl_data)};
      end
      op_msg = check_op(t);
      return (record_msg == "" && op_msg == "") ? "" : {record_msg, op_msg};
    endfunction

    function string check_op(mpsn_txn t);
      case (t.op)
        OpRead, OpWrite: begin
          if (t.addr[15]) begin
            return check_local(t);
          end
          return check_inst(t);
        end
        OpRmw:       return check_rmw(t);
        OpPoll:      return check_poll(t);
        OpBroadcast: return check_broadcast(t);
        OpReserve, OpRelease: begin
          return (t.code == CplOk && t.has_data) ? "reserve or release returned data" : "";
        end
        default: begin
          return (t.code != CplUnsupported) ? "invalid op did not end UNSUPPORTED" : "";
        end
      endcase
    endfunction

    function string check_inst(mpsn_txn t);
      inst_access_t a;
      logic [31:0]  mask;
      int           r;
      int           n;
      r = t.ring;
      n = t.node;
      if (loose[r][n]) begin
        return "";
      end
      if (t.code == CplTimeout || t.code == CplNoRecord || t.code == CplCoreReset) begin
        add_maybe(r, n, t.op == OpWrite, t.addr[14:0], t.data);
        if (t.op == OpWrite) begin
          inst_value[r][n].delete(int'(t.addr[14:0]));
          if (inst_plain(t.addr[14:0], mask)) begin
            loose_reg(r, n, t.addr[14:0]);
          end
        end
        return "";
      end
      if (t.code != CplOk) begin
        return "";
      end
      if (inst_down[r][n]) begin
        return "completed OK while the instrument side is down, INST_RESET expected";
      end
      if (!next_access(r, n, t.op == OpWrite, t.addr[14:0], a)) begin
        return "completed OK but the instrument saw no access";
      end
      if (a.write != (t.op == OpWrite) || a.addr != t.addr[14:0]) begin
        return $sformatf("next instrument access is %s %04h data %08h, not this request",
                         a.write ? "write" : "read", a.addr, a.data);
      end
      if (t.op == OpWrite) begin
        if (a.data != t.data) begin
          return $sformatf("instrument wrote %08h", a.data);
        end
        if (t.has_data) begin
          return "write completion carries data";
        end
        inst_update(r, n, a.addr, a.data);
        return "";
      end
      if (!t.has_data) begin
        return "read completion has no data";
      end
      if (t.cpl_data != a.data) begin
        return $sformatf("read data %08h, instrument returned %08h", t.cpl_data, a.data);
      end
      if (inst_plain(a.addr, mask) && !unknown_reg(r, n, a.addr)
          && !(all_unknown[r][n] && !inst_value[r][n].exists(int'(a.addr)))
          && a.data != inst_predict(r, n, a.addr)) begin
        return $sformatf("register holds %08h, model predicts %08h", a.data,
                         inst_predict(r, n, a.addr));
      end
      inst_value[r][n][int'(a.addr)] = a.data;
      unknown[r][n].delete(int'(a.addr));
      return "";
    endfunction

    function void loose_reg(int r, int n, logic [14:0] addr);
      unknown[r][n][int'(addr)] = 1'b1;
    endfunction

    function bit unknown_reg(int r, int n, logic [14:0] addr);
      return unknown[r][n].exists(int'(addr));
    endfunction

    function logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [31:0] mask);
      return (old & ~mask) | (data & mask);
    endfunction

    function string check_rmw(mpsn_txn t);
      inst_access_t a;
      inst_access_t w;
      logic [31:0]  prev;
      logic [31:0]  value;
      int           limit;
      int           r;
      int           n;
      r     = t.ring;
      n     = t.node;
      limit = csr_field(12'h050) == 0 ? 1 : csr_field(12'h050);
      if (t.addr[15]) begin
        return check_local_rmw(t);
      end
      if (loose[r][n]) begin
        return "";
      end
      if (t.code == CplTimeout || t.code == CplNoRecord || t.code == CplCoreReset) begin
        make_loose(r, n);
        return "";
      end
      if (t.code != CplOk && t.code != CplConflict) begin
        return "";
      end
      if (!next_access(r, n, 1'b0, t.addr[14:0], a) || a.write || a.addr != t.addr[14:0]) begin
        return "rmw did not start with an instrument read";
      end
      prev = a.data;
      for (int k = 1; k <= limit; k++) begin
        if (!next_access(r, n, 1'b0, t.addr[14:0], a) || a.write || a.addr != t.addr[14:0]) begin
          return $sformatf("compare-and-write %0d has no instrument read", k);
        end
        if (a.data == prev) begin
          value = merge(prev, t.data, t.mask);
          if (cursor[r][n] >= inst_log[r][n].size()) begin
            return "compare matched but the instrument saw no write";
          end
          w = inst_log[r][n][cursor[r][n]];
          cursor[r][n]++;
          if (!w.write || w.addr != a.addr || w.data != value) begin
            return $sformatf("compare matched, next access %s %04h %08h, want write %08h",
                             w.write ? "write" : "read", w.addr, w.data, value);
          end
          if (w.prev != a.data) begin
            return $sformatf("compare-and-write overwrote %08h, compared %08h", w.prev, a.data);
          end
          if (t.code != CplOk || !t.has_data || t.cpl_data != value) begin
            return $sformatf("rmw wrote %08h, completion %s data %08h", value,
                             code_name(t.code), t.cpl_data);
          end
          inst_update(r, n, w.addr, w.data);
          return "";
        end
        prev = a.data;
      end
      if (t.code != CplConflict) begin
        return $sformatf("%0d compare-and-writes mismatched, completion not CONFLICT", limit);
      end
      return "";
    endfunction

    function string check_poll(mpsn_txn t);
      inst_access_t a;
      int           reads;
      bit           matched;
      logic [31:0]  last;
      int           r;
      int           n;
      r = t.ring;
      n = t.node;
      if (loose[r][n]) begin
        return "";
      end
      if (t.code == CplTimeout || t.code == CplNoRecord || t.code == CplCoreReset) begin
        make_loose(r, n);
        return "";
      end
      if (t.code != CplOk && t.code != CplPollTimeout) begin
        return "";
      end
      reads   = 0;
      matched = 1'b0;
      while (!matched && cursor[r][n] < inst_log[r][n].size()) begin
        a = inst_log[r][n][cursor[r][n]];
        if (a.write || a.addr != t.addr[14:0]) begin
          break;
        end
        cursor[r][n]++;
        reads++;
        last    = a.data;
        matched = (a.data & t.mask) == (t.data & t.mask);
      end
      if (t.code == CplOk) begin
        if (!matched) begin
          return $sformatf("poll ended OK after %0d reads without a matching value", reads);
        end
        if (!t.has_data || t.cpl_data != last) begin
          return $sformatf("poll returned %08h, last read %08h", t.cpl_data, last);
        end
        return "";
      end
      if (matched) begin
        return "poll timed out although a read matched";
      end
      // A read in flight at the timeout may still reach the instrument
      add_maybe(r, n, 1'b0, t.addr[14:0], 32'h0);
      if (t.has_data && reads > 0 && t.cpl_data != last) begin
        return $sformatf("poll timeout returned %08h, last read %08h", t.cpl_data, last);
      end
      return "";
    endfunction

    // Node-local registers answered at once
    function string check_local(mpsn_txn t);
      int          r;
      int          n;
      logic [15:0] a;
      bit          exists;
      bit          writable;
      logic [31:0] want;
      bit          known;
      r        = t.ring;
      n        = t.node;
      a        = t.addr;
      exists   = 1'b1;
      writable = 1'b0;
      known    = 1'b1;
      want     = 32'h0;
      case (a)
        16'h8000: want = {16'h0, 8'h01, 2'b00, 6'(n)};
        16'h8001: begin want = group_mask[r][n]; writable = 1'b1; end
        16'h8002: begin want = node_delin[r][n]; writable = 1'b1; end
        16'h8003: begin want = bridge_tmo[r][n]; writable = 1'b1; end
        16'h8004: begin want = insert_lim[r][n]; writable = 1'b1; end
        16'h8005, 16'h8006, 16'h8007: known = clean;
        16'h8008: begin want = {26'h0, inst_down[r][n], 5'h2}; known = clean; end
        16'h8010: known = 1'b0;
        16'h8011, 16'h8012: known = clean && !probes_used && !other_hosts;
        16'h8014: known = 1'b0;
        16'h8015, 16'h8016: known = clean && !probes_used && !other_hosts;
        default: exists = 1'b0;
      endcase
      if (t.code == CplTimeout || t.code == CplNoRecord || t.code == CplCoreReset) begin
        return "";
      end
      if (!exists || (t.op == OpWrite && !writable)) begin
        return (t.code != CplBadReg) ? $sformatf("node-local %04h should end BAD_REG", a) : "";
      end
      if (t.code != CplOk) begin
        return "";
      end
      if (t.op == OpWrite) begin
        local_write(r, n, a, t.data);
        return t.has_data ? "write completion carries data" : "";
      end
      if (!t.has_data) begin
        return "node-local read has no data";
      end
      if (a == 16'h8010 && !t.cpl_data[8]) begin
        return "RECORD[0] not valid after a request of host 0";
      end
      if (a == 16'h8008 && inst_down[r][n] && !t.cpl_data[5]) begin
        return $sformatf("NODE_STATUS %08h with the instrument side down", t.cpl_data);
      end
      if (known && t.cpl_data != want) begin
        return $sformatf("node-local %04h read %08h, model %08h", a, t.cpl_data, want);
      end
      return "";
    endfunction

    function void local_write(int r, int n, logic [15:0] a, logic [31:0] data);
      case (a)
        16'h8001: group_mask[r][n] = data;
        16'h8002: node_delin[r][n] = data & 32'h0000_0F0F;
        16'h8003: bridge_tmo[r][n] = data & 32'h0000_FFFF;
        16'h8004: insert_lim[r][n] = data & 32'h0000_FFFF;
        default: ;
      endcase
    endfunction

    function logic [31:0] local_value(int r, int n, logic [15:0] a);
      case (a)
        16'h8001: return group_mask[r][n];
        16'h8002: return node_delin[r][n];
        16'h8003: return bridge_tmo[r][n];
        16'h8004: return insert_lim[r][n];
        default:  return 32'h0;
      endcase
    endfunction

    // Read-modify-write of a node-local register, with no other writer
    function string check_local_rmw(mpsn_txn t);
      logic [31:0] value;
      if (!(t.addr inside {16'h8001, 16'h8002, 16'h8003, 16'h8004})) begin
        return (t.code != CplBadReg) ? "rmw of a read-only node-local register not BAD_REG" : "";
      end
      if (t.code != CplOk) begin
        return "";
      end
      value = merge(local_value(t.ring, t.node, t.addr), t.data, t.mask);
      if (t.addr == 16'h8002) begin
        value = value & 32'h0000_0F0F;
      end else if (t.addr != 16'h8001) begin
        value = value & 32'h0000_FFFF;
      end
      local_write(t.ring, t.node, t.addr, value);
      return (!t.has_data || t.cpl_data != value)
           ? $sformatf("node-local rmw returned %08h, model %08h", t.cpl_data, value) : "";
    endfunction

    // Broadcast: every member applies the write once
    function string check_broadcast(mpsn_txn t);
      inst_access_t a;
      int           members;
      members = 0;
      for (int n = 0; n < ring_nodes[t.ring]; n++) begin
        if (group_mask[t.ring][n][t.node & 31]) begin
          members++;
        end
      end
      if (t.code == CplOk || t.code == CplPartial) begin
        if (!t.has_data) begin
          return "broadcast completion has no acknowledgement count";
        end
        if (t.code == CplOk && int'(t.cpl_data) != t.ack_expected) begin
          return $sformatf("broadcast OK with %0d acknowledgements, %0d expected",
                           t.cpl_data, t.ack_expected);
        end
        if (t.code == CplPartial && int'(t.cpl_data) >= t.ack_expected) begin
          return $sformatf("broadcast PARTIAL with %0d acknowledgements, %0d expected",
                           t.cpl_data, t.ack_expected);
        end
        if (int'(t.cpl_data) > members && !t.addr[15]) begin
          return $sformatf("broadcast counted %0d acknowledgements from %0d members",
                           t.cpl_data, members);
        end
      end
      for (int n = 0; n < ring_nodes[t.ring]; n++) begin
        if (!group_mask[t.ring][n][t.node & 31] || loose[t.ring][n]) begin
          continue;
        end
        if (t.code == CplOk && t.ack_expected == members && !t.addr[15]) begin
          if (!next_access(t.ring, n, 1'b1, t.addr[14:0], a) || !a.write
              || a.addr != t.addr[14:0] || a.data != t.data) begin
            return $sformatf("member node %0d did not apply the broadcast write", n);
          end
          inst_update(t.ring, n, a.addr, a.data);
        end else if (!t.addr[15]) begin
          add_maybe(t.ring, n, 1'b1, t.addr[14:0], t.data);
          loose_reg(t.ring, n, t.addr[14:0]);
        end
      end
      return "";
    endfunction


    // -------------------------------------------------------------------------
    // Fault log
    // -------------------------------------------------------------------------

    function longint unsigned phase_budget();
      return longint'(csr_field(12'h044) + 1) * longint'(csr_field(12'h040));
    endfunction

    function int fault_add(int r, int n, int tag, int cause, longint unsigned lo,
                           longint unsigned hi, longint unsigned held_from,
                           longint unsigned held_to, int after, string what);
      fault_rec_t f;
      f.id        = fault_ids++;
      f.ring      = r;
      f.node      = n;
      f.tag       = tag;
      f.cause     = cause;
      f.lo        = lo;
      f.hi        = hi;
      f.held_from = held_from;
      f.held_to   = held_to;
      f.after     = after;
      f.what      = what;
      fault_expect.push_back(f);
      return f.id;
    endfunction

    // Record of an event the testbench drives, such as a loss of SYNC
    function int fault_event(int r, int cause, longint unsigned lo, longint unsigned hi,
                             int after = -1, string what = "");
      if (cause == FaultRingDown) begin
        fault_irq[r] = 1'b1;
      end
      return fault_add(r, 0, 0, cause, lo, hi, 0, 0, after, what);
    endfunction

    // Tag of the last phase a host sent to a node between acceptance and
    // completion. The test keeps other requests of the host off the node
    // until the completion is read.
    function int last_phase_tag(mpsn_txn t);
      int tag;
      tag = -1;
      foreach (tx_req[t.ring][t.node][i]) begin
        mon_pkt_t p;
        p = tx_req[t.ring][t.node][i];
        if (int'(p.hdr.host) == t.host && p.at >= t.push_at && p.at <= t.cpl_at) begin
          tag = int'(p.hdr.tag);
        end
      end
      return tag;
    endfunction

    // Last FINAL with one of the node codes that answered the host
    function bit answer_of(mpsn_txn t, int codes, output mon_pkt_t answer);
      bit found;
      found = 1'b0;
      foreach (rx_fin[t.ring][t.node][i]) begin
        mon_pkt_t p;
        p = rx_fin[t.ring][t.node][i];
        if (int'(p.hdr.host) == t.host && p.at >= t.push_at && p.at <= t.cpl_at
            && ((codes >> int'(p.plain[62:59])) & 1) != 0) begin
          answer = p;
          found  = 1'b1;
        end
      end
      return found;
    endfunction

    function bit bcast_packet_of(mpsn_txn t, output mon_pkt_t packet);
      foreach (tx_bc[t.ring][i]) begin
        mon_pkt_t p;
        p = tx_bc[t.ring][i];
        if (int'(p.hdr.host) == t.host && int'(p.hdr.node) == t.node && !p.hdr.retry
            && p.at >= t.push_at && p.at <= t.cpl_at) begin
          packet = p;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Records a completion implies ("Registers", fault log causes), and the
    // failed mark at FAIL_LIMIT consecutive timeouts
    function void fault_from_completion(mpsn_txn t);
      longint unsigned budget;
      longint unsigned quarantine;
      longint unsigned lo;
      mon_pkt_t        p;
      bit              unicast;
      int              r;
      int              n;
      int              id;
      int              limit;
      string           what;
      r          = t.ring;
      n          = t.node;
      budget     = phase_budget();
      quarantine = longint'(csr_field(12'h048));
      lo         = t.push_at + budget;
      unicast    = t.op inside {OpRead, OpWrite, OpRmw, OpPoll};
      what       = t.describe();
      id         = -1;
      case (t.code)
        CplTimeout: begin
          if (unicast) begin
            id = fault_add(r, n, last_phase_tag(t), FaultTimeout, lo, t.cpl_at,
                           t.cpl_at - budget, lo + quarantine, -1, what);
          end
        end
        CplNotSent: begin
          id = fault_add(r, n, -1, FaultNotSent, lo, t.cpl_at, t.cpl_at - budget, lo, -1, what);
        end
        CplNoRecord: begin
          if (answer_of(t, 1 << NodeNoRecord, p)) begin
            void'(fault_add(r, n, int'(p.hdr.tag), FaultNoRecord, p.at, t.cpl_at, 0, 0, -1,
                            what));
          end else begin
            void'(fault_add(r, n, -1, FaultNoRecord, t.push_at, t.cpl_at, 0, 0, -1, what));
          end
        end
        CplBridgeTmo, CplInstReset: begin
          if (answer_of(t, (1 << NodeBridgeTmo) | (1 << NodeInstReset), p)) begin
            void'(fault_add(r, n, int'(p.hdr.tag), FaultBridge, p.at, t.cpl_at, 0, 0, -1, what));
          end else begin
            void'(fault_add(r, n, -1, FaultBridge, t.push_at, t.cpl_at, 0, 0, -1, what));
          end
        end
        CplPartial: begin
          if (t.op == OpBroadcast) begin
            if (bcast_packet_of(t, p)) begin
              void'(fault_add(r, n, int'(p.hdr.tag), FaultPartial, p.at, t.cpl_at, 0, 0, -1,
                              what));
            end else begin
              void'(fault_add(r, n, -1, FaultPartial, t.push_at, t.cpl_at, 0, 0, -1, what));
            end
          end
        end
        default: ;
      endcase

      // Consecutive timeouts of the node, which NOT_SENT leaves alone
      if (!unicast) begin
        return;
      end
      limit = csr_field(12'h04C);
      if (t.code == CplTimeout) begin
        fault_timeouts[r][n]++;
        if (limit != 0 && fault_timeouts[r][n] >= limit && !fault_failed[r][n]) begin
          fault_failed[r][n]   = 1'b1;
          fault_timeouts[r][n] = 0;
          fault_irq[4 + r]     = 1'b1;
          void'(fault_add(r, n, -1, FaultNodeFailed, lo, t.cpl_at + 64, 0, 0, id,
                          {"failed mark after ", what}));
        end
      end else if (t.code inside {CplOk, CplConflict, CplBusy, CplBridgeTmo, CplInstReset,
                                  CplNoRecord, CplBadReg}) begin
        fault_timeouts[r][n] = 0;
      end
    endfunction

    function bit fault_fits(fault_rec_t f, fault_seen_t s);
      return f.ring == s.ring && f.cause == s.cause && (f.node < 0 || f.node == s.node)
          && (f.tag < 0 || f.tag == s.tag);
    endfunction

    function string fault_rec_str(fault_rec_t f);
      return $sformatf("ring %0d node %s tag %s %s between %0d and %0d (%s)", f.ring,
                       f.node < 0 ? "any" : $sformatf("%0d", f.node),
                       f.tag < 0 ? "any" : $sformatf("%0d", f.tag), fault_cause_name(f.cause),
                       f.lo, f.hi, f.what);
    endfunction

    // True when record a must leave the staging queues ahead of record b
    function bit fault_before(fault_rec_t a, fault_rec_t b);
      if (b.after == a.id) begin
        return 1'b1;
      end
      if (a.ring == b.ring) begin
        return a.hi < b.lo;
      end
      return a.hi + FaultStageDepth < b.lo;
    endfunction

    // Compares the records read from FAULT_HEAD and the FAULT_OVERFLOW count
    // with the prediction since the last compare. The test reads nothing in
    // between and no staging queue can fill, so the FIFO keeps the first 32
    // records in time and the rest are lost. Returns the number of errors.
    function int fault_compare(fault_seen_t seen [$], int overflow, string what);
      int matched [$];
      bit used    [];
      int errors;
      int lost;
      errors = 0;
      used   = new[fault_expect.size()];
      lost   = (fault_expect.size() > FaultFifoDepth) ? fault_expect.size() - FaultFifoDepth : 0;

      // Each record read takes the earliest prediction it fits
      foreach (seen[i]) begin
        int best;
        best = -1;
        foreach (fault_expect[k]) begin
          if (!used[k] && fault_fits(fault_expect[k], seen[i])
              && (best < 0 || fault_expect[k].lo < fault_expect[best].lo)) begin
            best = k;
          end
        end
        matched.push_back(best);
        if (best < 0) begin
          tb_error($sformatf("%s: fault record %0d (%s) was not predicted", what, i,
                             fault_seen_str(seen[i])));
          errors++;
        end else begin
          used[best] = 1'b1;
        end
      end

      // Order within a ring follows time, and across rings once the staging
      // delay is covered
      for (int i = 0; i < seen.size(); i++) begin
        for (int j = i + 1; j < seen.size(); j++) begin
          if (matched[i] >= 0 && matched[j] >= 0
              && fault_before(fault_expect[matched[j]], fault_expect[matched[i]])) begin
            tb_error($sformatf("%s: fault record %0d (%s) read after record %0d (%s)", what, j,
                               fault_rec_str(fault_expect[matched[j]]), i,
                               fault_rec_str(fault_expect[matched[i]])));
            errors++;
          end
        end
      end

      // A tag is not reused while held or in quarantine
      for (int i = 0; i < seen.size(); i++) begin
        for (int j = i + 1; j < seen.size(); j++) begin
          fault_rec_t a;
          fault_rec_t b;
          if (matched[i] < 0 || matched[j] < 0) begin
            continue;
          end
          a = fault_expect[matched[i]];
          b = fault_expect[matched[j]];
          if (a.ring == b.ring && seen[i].tag == seen[j].tag
              && a.cause inside {FaultTimeout, FaultNotSent}
              && b.cause inside {FaultTimeout, FaultNotSent}
              && a.held_from < a.held_to && b.held_from < b.held_to
              && a.held_from < b.held_to && b.held_from < a.held_to) begin
            tb_error($sformatf("%s: records %0d and %0d name tag %0d of ring %0d for two phases that held it at once (%s; %s)",
                               what, i, j, seen[i].tag, a.ring, a.what, b.what));
            errors++;
          end
        end
      end

      // Lost records are the latest ones, counted in FAULT_OVERFLOW
      foreach (fault_expect[k]) begin
        if (used[k]) begin
          continue;
        end
        if (lost == 0) begin
          tb_error($sformatf("%s: predicted fault record missing: %s", what,
                             fault_rec_str(fault_expect[k])));
          errors++;
          continue;
        end
        foreach (matched[i]) begin
          if (matched[i] >= 0 && fault_before(fault_expect[k], fault_expect[matched[i]])) begin
            tb_error($sformatf("%s: record %s lost, a later one kept: %s", what,
                               fault_rec_str(fault_expect[k]),
                               fault_rec_str(fault_expect[matched[i]])));
            errors++;
            break;
          end
        end
      end
      if (seen.size() != fault_expect.size() - lost) begin
        tb_error($sformatf("%s: %0d fault records read, %0d predicted of which %0d kept", what,
                           seen.size(), fault_expect.size(), fault_expect.size() - lost));
        errors++;
      end
      if (overflow != lost) begin
        tb_error($sformatf("%s: FAULT_OVERFLOW %0d, %0d records lost predicted", what, overflow,
                           lost));
        errors++;
      end
      if (fault_expect.size() > lost) begin
        fault_irq[8] = 1'b1;
      end
      if (lost > 0) begin
        fault_irq[9] = 1'b1;
      end
      tb_note($sformatf("%s: %0d fault records read, %0d predicted, %0d lost, FAULT_OVERFLOW %0d",
                        what, seen.size(), fault_expect.size(), lost, overflow));
      if (errors != 0) begin
        foreach (seen[i]) begin
          tb_note($sformatf("%s: record %0d read: %s", what, i, fault_seen_str(seen[i])));
        end
        foreach (fault_expect[k]) begin
          tb_note($sformatf("%s: predicted: %s", what, fault_rec_str(fault_expect[k])));
        end
      end
      fault_expect.delete();
      return errors;
    endfunction

  endclass

endpackage

// =============================================================================
// mpsn_seq_tb.sv : sequencer testbench with ring stand-ins
// =============================================================================

`timescale 1ns / 1ps

module mpsn_seq_tb;

  import mpsn_pkg::*;
  import mpsn_host_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int ListSize = 512;
  localparam int QueueSize = 512;
  localparam int RingSlots = 8;
  localparam int DeepSlots = 1000;

  // ===========================================================================
  // Register offsets, typed from the register table
  // ===========================================================================

  localparam logic [31:0] AdrBuild = 32'h004;
  localparam logic [31:0] AdrIrqStatus = 32'h300;
  localparam logic [31:0] AdrIrqMask = 32'h304;
  localparam logic [31:0] AdrSeqCtrl = 32'h400;
  localparam logic [31:0] AdrSeqStatus = 32'h404;
  localparam logic [31:0] AdrSeqRange = 32'h408;
  localparam logic [31:0] AdrSeqListAddr = 32'h40C;
  localparam logic [31:0] AdrSeqListWord = 32'h410;
  localparam logic [31:0] AdrSeqListWrite = 32'h424;
  localparam logic [31:0] AdrSeqCqHead = 32'h430;
  localparam logic [31:0] AdrSeqCqData = 32'h434;
  localparam logic [31:0] AdrSeqCqLevel = 32'h438;
  localparam logic [31:0] AdrSeqUnused = 32'h43C;

  localparam int SeqDoneBit = 10;
  localparam word_t CtrlStart = 32'h1;
  localparam word_t CtrlStop = 32'h2;
  localparam word_t CtrlAbort = 32'h4;

  // ===========================================================================
  // List entries as software writes them
  // ===========================================================================

  typedef struct {
    host_op_e op;
    int       ring;
    int       node;
    int       ack;
    bit       fence;
    bit       skip_on_timeout;
    int       skip;
    int       addr;
    word_t    data;
    word_t    mask;
    int       interval;
    int       timeout;
  } entry_t;

  function automatic word_t word_of(entry_t e, int w);
    case (w)
      0:
      return word_t'(e.op) | (word_t'(e.ring) << 4) | (word_t'(e.node) << 8) |
          (word_t'(e.ack) << 16) | (word_t'(e.fence) << 24) | (word_t'(e.skip_on_timeout) << 25);
      1: return word_t'(e.addr) | (word_t'(e.skip) << 16);
      2: return e.data;
      3: return e.mask;
      default: return word_t'(e.interval) | (word_t'(e.timeout) << 16);
    endcase
  endfunction

  function automatic bit skips(entry_t e);
    return (e.op == OpPoll) && (e.skip != 0);
  endfunction

  function automatic bit op_has_data(host_op_e op);
    return (op == OpRead) || (op == OpRmw) || (op == OpPoll) || (op == OpBroadcast);
  endfunction

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  logic  [31:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  word_t        pwdata;
  logic  [ 3:0] pstrb;
  word_t        prdata;
  logic         pready;
  logic         pslverr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  csr_index_t                                csr_addr;
  logic                                      csr_write;
  word_t                                     csr_wdata;
  logic                                      csr_read;
  word_t                                     csr_rdata;
  word_t                                     seq_rdata;
  logic                                      seq_done;
  logic         [NumHosts-1:0]               host_req_valid;
  host_req_t    [NumHosts-1:0]               host_req;
  logic         [NumHosts-1:0]               host_req_ready;
  logic         [NumHosts-1:0][NumRings-1:0] host_ring_ready;
  logic         [NumHosts-1:0]               host_cpl_valid;
  host_cpl_t    [NumHosts-1:0]               host_cpl;
  logic         [NumHosts-1:0]               host_cpl_ready;
  logic         [NumRings-1:0][NumHosts-1:0] ring_req_valid;
  host_req_t    [NumRings-1:0][NumHosts-1:0] ring_req;
  logic         [NumRings-1:0][NumHosts-1:0] ring_req_ready;
  logic         [NumRings-1:0]               ring_cpl_valid;
  host_cpl_t    [NumRings-1:0]               ring_cpl;
  logic         [NumRings-1:0]               ring_cpl_ready;
  ring_status_t [NumRings-1:0]               ring_status;
  ring_events_t [NumRings-1:0]               ring_events;
  ring_cfg_t    [NumRings-1:0]               ring_cfg;
  logic         [NumRings-1:0]               resync;
  logic         [NumRings-1:0][NumNodes-1:0] failed_clear;
  logic         [TickDivW-1:0]               tick_div;
  logic                                      irq;

  assign ring_status = '0;
  assign ring_events = '0;

  mpsn_apb_slave u_apb_slave (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .paddr_i    (paddr),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .csr_addr_o (csr_addr),
      .csr_write_o(csr_write),
      .csr_wdata_o(csr_wdata),
      .csr_read_o (csr_read),
      .csr_rdata_i(csr_rdata),
      .req_valid_o(host_req_valid[HostApb]),
      .req_o      (host_req[HostApb]),
      .req_ready_i(host_ring_ready[HostApb]),
      .cpl_valid_i(host_cpl_valid[HostApb]),
      .cpl_i      (host_cpl[HostApb]),
      .cpl_ready_o(host_cpl_ready[HostApb])
  );

  assign host_req_valid[HostTap] = 1'b0;
  assign host_req[HostTap]       = '0;
  assign host_cpl_ready[HostTap] = 1'b1;

  mpsn_csr #(
      .TapPresent  (1'b0),
      .SeqPresent  (1'b1),
      .BcastPresent(1'b1)
  ) u_csr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .csr_addr_i    (csr_addr),
      .csr_write_i   (csr_write),
      .csr_wdata_i   (csr_wdata),
      .csr_read_i    (csr_read),
      .csr_rdata_o   (csr_rdata),
      .ring_status_i (ring_status),
      .ring_events_i (ring_events),
      .ring_cfg_o    (ring_cfg),
      .resync_o      (resync),
      .failed_clear_o(failed_clear),
      .tick_div_o    (tick_div),
      .irq_o         (irq),
      .seq_rdata_i   (seq_rdata),
      .seq_done_i    (seq_done)
  );

  mpsn_seq u_seq (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .csr_addr_i (csr_addr),
      .csr_write_i(csr_write),
      .csr_wdata_i(csr_wdata),
      .csr_read_i (csr_read),
      .csr_rdata_o(seq_rdata),
      .req_valid_o(host_req_valid[HostSeq]),
      .req_o      (host_req[HostSeq]),
      .req_ready_i(host_req_ready[HostSeq]),
      .cpl_valid_i(host_cpl_valid[HostSeq]),
      .cpl_i      (host_cpl[HostSeq]),
      .cpl_ready_o(host_cpl_ready[HostSeq]),
      .done_o     (seq_done)
  );

  mpsn_host_router u_host_router (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .host_req_valid_i (host_req_valid),
      .host_req_i       (host_req),
      .host_req_ready_o (host_req_ready),
      .host_ring_ready_o(host_ring_ready),
      .ring_req_valid_o (ring_req_valid),
      .ring_req_o       (ring_req),
      .ring_req_ready_i (ring_req_ready),
      .ring_cpl_valid_i (ring_cpl_valid),
      .ring_cpl_i       (ring_cpl),
      .ring_cpl_ready_o (ring_cpl_ready),
      .host_cpl_valid_o (host_cpl_valid),
      .host_cpl_o       (host_cpl),
      .host_cpl_ready_i (host_cpl_ready)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int errors;
  int cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR   [%0d] watchdog expired", cycle);
      $display("TEST FAILED");
      $error("watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int        index;
    int        ring;
    cpl_code_e code;
    bit        has_data;
    word_t     data;
  } exp_cpl_t;

  entry_t    list_model     [ListSize];
  exp_cpl_t  exp_queue      [       $];
  int        ticket_index   [int];
  int        m_first;
  int        m_last;
  int        m_next;
  bit        m_running;
  bit        m_issue_closed;
  bit        m_held_allowed;
  bit        m_waiting_skip;
  int        m_skip_index;
  int        m_ticket;
  int        m_outstanding;
  int        m_accepted;
  int        m_delivered;
  int        m_list_base;
  int        accept_cycles  [       $];
  cpl_code_e force_code     [int];

  function automatic void model_reset();
    exp_queue.delete();
    ticket_index.delete();
    m_first        = 0;
    m_last         = ListSize - 1;
    m_next         = 0;
    m_running      = 1'b0;
    m_issue_closed = 1'b0;
    m_held_allowed = 1'b0;
    m_waiting_skip = 1'b0;
    m_skip_index   = 0;
    m_ticket       = 0;
    m_outstanding  = 0;
    m_accepted     = 0;
    m_delivered    = 0;
    m_list_base    = 0;
  endfunction

  function automatic int issued_in_list();
    return m_accepted - m_list_base;
  endfunction

  function automatic void model_start();
    m_next         = m_first;
    m_running      = 1'b1;
    m_issue_closed = 1'b0;
    m_held_allowed = 1'b0;
    m_waiting_skip = 1'b0;
    m_list_base    = m_accepted;
    accept_cycles.delete();
  endfunction

  function automatic bit same_entry(host_req_t req, entry_t e, int ring);
    return (req.op == e.op) && (ring == e.ring) && (int'(req.node) == e.node) &&
        (int'(req.addr) == e.addr) && (req.data == e.data) && (req.mask == e.mask) &&
        (int'(req.poll_interval) == e.interval) && (int'(req.poll_timeout) == e.timeout) &&
        (int'(req.ack_expected) == e.ack) && (req.host == HostSeq);
  endfunction

  // One request of host 2 taken by ring r
  function automatic void model_accept(host_req_t req, int ring);
    entry_t e;
    if (!m_running || (m_issue_closed && !m_held_allowed)) begin
      fail($sformatf("ring %0d took ticket %0d while no issue is allowed", ring, req.ticket));
      return;
    end
    m_held_allowed = 1'b0;
    if (m_waiting_skip) begin
      fail($sformatf(
           "ticket %0d issued before the skip poll %0d completed", req.ticket, m_skip_index));
    end
    if (m_next > m_last) begin
      fail($sformatf("ticket %0d issued past the last entry", req.ticket));
      return;
    end
    e = list_model[m_next];
    if (!same_entry(req, e, ring)) begin
      fail($sformatf("entry %0d issued as %p on ring %0d", m_next, req, ring));
    end
    if (int'(req.ticket) != (m_ticket % 256)) begin
      fail($sformatf("entry %0d ticket %0d, expected %0d", m_next, req.ticket, m_ticket % 256));
    end
    if ((e.fence || skips(e)) && m_outstanding != 0) begin
      fail($sformatf(
           "fenced entry %0d issued with %0d earlier entries in flight", m_next, m_outstanding));
    end
    if (ticket_index.exists(int'(req.ticket))) begin
      fail($sformatf("ticket %0d reused while in flight", req.ticket));
    end
    ticket_index[int'(req.ticket)] = m_next;
    if (skips(e)) begin
      m_waiting_skip = 1'b1;
      m_skip_index   = m_next;
    end
    m_next++;
    m_ticket++;
    m_outstanding++;
    m_accepted++;
    accept_cycles.push_back(cycle);
  endfunction

  // One completion handed to host 2
  function automatic void model_deliver(host_cpl_t cpl);
    exp_cpl_t c;
    int index;
    if (!ticket_index.exists(int'(cpl.ticket))) begin
      fail($sformatf("completion of ticket %0d, which is not in flight", cpl.ticket));
      return;
    end
    index = ticket_index[int'(cpl.ticket)];
    ticket_index.delete(int'(cpl.ticket));
    c.index    = index;
    c.ring     = int'(cpl.ring);
    c.code     = cpl.code;
    c.has_data = cpl.has_data;
    c.data     = cpl.data;
    exp_queue.push_back(c);
    m_outstanding--;
    m_delivered++;
    if (m_waiting_skip && index == m_skip_index) begin
      entry_t e;
      e = list_model[index];
      m_waiting_skip = 1'b0;
      if ((!e.skip_on_timeout && cpl.code == CplOk) ||
          (e.skip_on_timeout && cpl.code == CplPollTimeout)) begin
        m_next = index + 1 + e.skip;
      end
    end
  endfunction

  // ===========================================================================
  // Host 2 request handshake
  // ===========================================================================

  // A request offered and not taken must stay offered and unchanged
  logic      offer_held_q;
  host_req_t offer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held_q <= 1'b0;
      offer_q      <= '0;
    end else begin
      if (offer_held_q && !host_req_valid[HostSeq]) begin
        fail($sformatf("host 2 ticket %0d withdrawn while offered", offer_q.ticket));
      end else if (offer_held_q && (host_req[HostSeq] != offer_q)) begin
        fail($sformatf("host 2 ticket %0d changed while offered", offer_q.ticket));
      end
      offer_held_q <= host_req_valid[HostSeq] && !host_req_ready[HostSeq];
      offer_q      <= host_req[HostSeq];
    end
  end

  // ===========================================================================
  // Ring stand-ins
  // ===========================================================================

  typedef struct {
    host_req_t req;
    int        due;
  } held_req_t;

  held_req_t                held          [NumRings] [$];
  int                       held_level    [NumRings];
  logic      [NumRings-1:0] open_q;
  int                       ready_percent;
  int                       latency_min;
  int                       latency_max;
  int                       ok_percent;
  int                       ring_slots;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      for (int h = 0; h < NumHosts; h++) begin
        ring_req_ready[r][h] = (h == int'(HostSeq)) ? (open_q[r] && (held_level[r] < ring_slots)) :
            1'b1;
      end
    end
  end

  function automatic cpl_code_e pick_code(host_req_t req);
    int index;
    index = ticket_index.exists(int'(req.ticket)) ? ticket_index[int'(req.ticket)] : -1;
    if (force_code.exists(index)) return force_code[index];
    if (req.op == OpPoll) begin
      case ($urandom_range(
          2, 0
      ))
        0: return CplOk;
        1: return CplPollTimeout;
        default: return cpl_code_e'($urandom_range(15, 0));
      endcase
    end
    if ($urandom_range(99, 0) < ok_percent) return CplOk;
    return cpl_code_e'($urandom_range(15, 0));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRings; r++) begin
        held[r].delete();
        held_level[r] <= 0;
      end
      ring_cpl_valid <= '0;
      ring_cpl       <= '0;
      open_q         <= '0;
      model_reset();
    end else begin
      // Stop and abort hold back every entry from the cycle their write
      // completes, except one already offered and not yet taken
      if (psel && penable && pready && pwrite && (paddr == AdrSeqCtrl) && (pwdata[2] || pwdata[1]))
      begin
        if (!m_issue_closed) m_held_allowed = offer_held_q;
        m_issue_closed = 1'b1;
      end

      // Requests, checked before this cycle's completions count
      for (int r = 0; r < NumRings; r++) begin
        if (ring_req_valid[r][HostApb] || ring_req_valid[r][HostTap]) begin
          fail($sformatf("ring %0d request of a host other than the sequencer", r));
        end
        if (ring_req_valid[r][HostSeq] && ring_req_ready[r][HostSeq]) begin
          held_req_t h;
          model_accept(ring_req[r][HostSeq], r);
          h.req = ring_req[r][HostSeq];
          h.due = cycle + $urandom_range(latency_max, latency_min);
          held[r].push_back(h);
        end
      end

      // Completions handed to host 2
      if (host_cpl_valid[HostSeq] && host_cpl_ready[HostSeq]) begin
        model_deliver(host_cpl[HostSeq]);
      end
      if (host_cpl_valid[HostApb] || host_cpl_valid[HostTap]) begin
        fail("completion for a host other than the sequencer");
      end

      for (int r = 0; r < NumRings; r++) begin
        if ((!ring_cpl_valid[r] || ring_cpl_ready[r]) && held[r].size() != 0) begin
          int pick;
          pick = $urandom_range(held[r].size() - 1, 0);
          if (held[r][pick].due <= cycle) begin
            host_cpl_t c;
            host_req_t q;
            q          = held[r][pick].req;
            c.host     = HostSeq;
            c.ring     = ring_t'(r);
            c.ticket   = q.ticket;
            c.code     = pick_code(q);
            c.has_data = op_has_data(q.op);
            c.data     = $urandom();
            held[r].delete(pick);
            ring_cpl[r]       <= c;
            ring_cpl_valid[r] <= 1'b1;
          end else if (ring_cpl_valid[r]) begin
            ring_cpl_valid[r] <= 1'b0;
          end
        end else if (ring_cpl_valid[r] && ring_cpl_ready[r]) begin
          ring_cpl_valid[r] <= 1'b0;
        end
        held_level[r] <= held[r].size();
        open_q[r] <= ($urandom_range(99, 0) < ready_percent);
      end
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  int release_cycle;
  int capture_cycle;
  bit apb_busy;

  always @(posedge clk) begin
    if (rst_n && psel && !penable) capture_cycle <= cycle;
  end

  task automatic apb_xfer(input logic write, input logic [31:0] addr, input word_t wdata,
                          output word_t rdata, output logic err);
    int waits;
    // The reader and the status checks of one test share the port
    while (apb_busy) @(negedge clk);
    apb_busy = 1'b1;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 4) begin
        fail($sformatf("no PREADY at %h", addr));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [31:0] addr, input word_t data);
    word_t unused_rdata;
    logic  err;
    apb_xfer(1'b1, addr, data, unused_rdata, err);
    if (err) fail($sformatf("write %h: unexpected PSLVERR", addr));
  endtask

  task automatic reg_read(input logic [31:0] addr, output word_t data);
    logic err;
    apb_xfer(1'b0, addr, '0, data, err);
    if (err) fail($sformatf("read %h: unexpected PSLVERR", addr));
  endtask

  task automatic reg_check(input logic [31:0] addr, input word_t want, input string what);
    word_t got;
    reg_read(addr, got);
    if (got !== want) fail($sformatf("%s at %h: read %h, expected %h", what, addr, got, want));
  endtask

  // ===========================================================================
  // Sequencer helpers
  // ===========================================================================

  function automatic entry_t random_entry(int fence_percent, int skip_percent);
    entry_t e;
    case ($urandom_range(
        9, 0
    ))
      0, 1, 2: e.op = OpWrite;
      3, 4:    e.op = OpRead;
      5:       e.op = OpRmw;
      6, 7:    e.op = OpPoll;
      8:       e.op = OpBroadcast;
      default: e.op = host_op_e'($urandom_range(7, 5));
    endcase
    e.ring            = $urandom_range(NumRings - 1, 0);
    e.node            = $urandom_range(NumNodes - 1, 0);
    e.ack             = $urandom_range(127, 0);
    e.fence           = ($urandom_range(99, 0) < fence_percent);
    e.skip_on_timeout = 1'($urandom_range(1, 0));
    e.skip            = ($urandom_range(99, 0) < skip_percent) ? $urandom_range(6, 1) : 0;
    e.addr            = $urandom_range(32'hFFFF, 0);
    e.data            = $urandom();
    e.mask            = $urandom();
    e.interval        = $urandom_range(32'hFFFF, 0);
    e.timeout         = $urandom_range(32'hFFFF, 0);
    return e;
  endfunction

  // Writes only the words that differ from the staged ones, as firmware would
  word_t staged[5];

  task automatic load_entry(int index, entry_t e, bit set_addr);
    if (set_addr) reg_write(AdrSeqListAddr, word_t'(index));
    for (int w = 0; w < 5; w++) begin
      word_t v;
      v = word_of(e, w);
      if (v != staged[w]) begin
        reg_write(AdrSeqListWord + (4 * w), v);
        staged[w] = v;
      end
    end
    reg_write(AdrSeqListWrite, 32'h0);
    list_model[index] = e;
  endtask

  task automatic load_list(int first, int count, int fence_percent, int skip_percent);
    for (int i = 0; i < count; i++) begin
      load_entry((first + i) % ListSize, random_entry(fence_percent, skip_percent), i == 0);
    end
    reg_check(AdrSeqListAddr, word_t'((first + count) % ListSize), "LIST_ADDR after a load");
  endtask

  task automatic set_range(int first, int last);
    reg_write(AdrSeqRange, word_t'(first) | (word_t'(last) << 16));
    m_first = first;
    m_last  = last;
  endtask

  task automatic start_list();
    model_start();
    reg_write(AdrSeqCtrl, CtrlStart);
  endtask

  // Waits for the end of the list, then checks status and interrupt
  task automatic wait_done(int limit, bit aborted);
    word_t status;
    int waited;
    waited = 0;
    while (!irq && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!irq) begin
      fail("no sequencer-done interrupt");
      return;
    end
    if (m_outstanding != 0) fail($sformatf("done with %0d entries in flight", m_outstanding));
    if (!aborted && (m_next <= m_last || m_waiting_skip)) begin
      fail($sformatf("done at entry %0d of %0d..%0d", m_next, m_first, m_last));
    end
    m_running = 1'b0;
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != {aborted, 4'b1000}) fail($sformatf("STATUS %h at the end", status));
    if (int'(status[17:8]) != m_next) begin
      fail($sformatf("STATUS next %0d, expected %0d", status[17:8], m_next));
    end
    if (status[28:20] != 0) fail("STATUS in flight not zero at the end");
    reg_check(AdrIrqStatus, word_t'(1) << SeqDoneBit, "IRQ_STATUS at the end");
    reg_write(AdrIrqStatus, word_t'(1) << SeqDoneBit);
    reg_check(AdrIrqStatus, 32'h0, "IRQ_STATUS after clear");
  endtask

  // Reads one entry and compares it with the model
  task automatic read_one();
    word_t head;
    word_t data;
    exp_cpl_t want;
    reg_read(AdrSeqCqHead, head);
    if (!head[31]) begin
      if (exp_queue.size() != 0) fail("CQ_HEAD empty while entries are expected");
      return;
    end
    if (exp_queue.size() == 0) begin
      fail($sformatf("CQ_HEAD %h with no entry expected", head));
      return;
    end
    want = exp_queue.pop_front();
    if (int'(head[8:0]) != want.index || int'(head[21:20]) != want.ring ||
        head[27:24] != want.code || head[30] != want.has_data || head[29:28] != 0 ||
        head[23:22] != 0 || head[19:9] != 0) begin
      fail($sformatf(
           "CQ_HEAD %h, expected index %0d ring %0d code %0d data %0d",
           head,
           want.index,
           want.ring,
           want.code,
           want.has_data
           ));
    end
    if (want.has_data) begin
      reg_read(AdrSeqCqData, data);
      if (data != want.data) fail($sformatf("CQ_DATA %h, expected %h", data, want.data));
    end
  endtask

  task automatic drain_queue();
    word_t level;
    reg_read(AdrSeqCqLevel, level);
    if (int'(level[9:0]) != exp_queue.size() + 0 || level[24:16] != 9'(m_outstanding)) begin
      fail(
          $sformatf(
          "CQ_LEVEL %h, expected %0d held and %0d in flight", level, exp_queue.size(), m_outstanding
          ));
    end
    while (exp_queue.size() != 0) read_one();
    reg_check(AdrSeqCqHead, 32'h0, "CQ_HEAD when empty");
    reg_check(AdrSeqCqData, 32'h0, "CQ_DATA when empty");
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic void rings(int ready, int lat_min, int lat_max, int ok);
    ready_percent = ready;
    latency_min   = lat_min;
    latency_max   = lat_max;
    ok_percent    = ok;
    ring_slots    = RingSlots;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    word_t build;
    reg_read(AdrBuild, build);
    if (!build[1]) fail("BUILD[1] clear with the sequencer built");
    reg_check(AdrSeqCtrl, 32'h0, "SEQ_CTRL");
    reg_check(AdrSeqStatus, 32'h0, "SEQ_STATUS");
    reg_check(AdrSeqRange, 32'h01FF_0000, "SEQ_RANGE");
    reg_check(AdrSeqListAddr, 32'h0, "SEQ_LIST_ADDR");
    for (int w = 0; w < 5; w++) reg_check(AdrSeqListWord + (4 * w), 32'h0, "SEQ_LIST_WORD");
    reg_check(AdrSeqListWrite, 32'h0, "SEQ_LIST_WRITE");
    reg_check(AdrSeqCqHead, 32'h0, "SEQ_CQ_HEAD");
    reg_check(AdrSeqCqData, 32'h0, "SEQ_CQ_DATA");
    reg_check(AdrSeqCqLevel, 32'h0, "SEQ_CQ_LEVEL");
    reg_check(AdrSeqUnused, 32'h0, "unused offset 0x43C");
    reg_check(32'hFFC, 32'h0, "unused offset 0xFFC");
    for (int w = 0; w < 5; w++) staged[w] = 0;
  endtask

  task automatic test_staging();
    word_t v;
    for (int w = 0; w < 5; w++) begin
      v = $urandom();
      reg_write(AdrSeqListWord + (4 * w), v);
      reg_check(AdrSeqListWord + (4 * w), v, "SEQ_LIST_WORD readback");
      staged[w] = v;
    end
    reg_write(AdrSeqListAddr, 32'hFFFF_FE05);
    reg_check(AdrSeqListAddr, 32'h0000_0005, "SEQ_LIST_ADDR keeps nine bits");
    reg_write(AdrSeqRange, 32'hFFFF_FFFF);
    reg_check(AdrSeqRange, 32'h01FF_01FF, "SEQ_RANGE keeps nine bits a field");
  endtask

  // Random lists with random latency, readiness and codes, read while running
  task automatic test_random(int count, int fence_percent, int skip_percent);
    int first;
    first = $urandom_range(ListSize - 1, 0);
    load_list(first, count, fence_percent, skip_percent);
    set_range(first, (first + count - 1 < ListSize) ? first + count - 1 : ListSize - 1);
    rings(70, 2, 60, 80);
    start_list();
    fork
      wait_done(200000, 1'b0);
      begin
        while (m_running) begin
          if (exp_queue.size() > 3) read_one();
          else settle(5);
        end
      end
    join
    drain_queue();
  endtask

  // Rings always ready and quick: one issue a cycle
  task automatic test_back_to_back();
    int count;
    count = 64;
    for (int i = 0; i < count; i++) begin
      entry_t e;
      e       = random_entry(0, 0);
      e.fence = 1'b0;
      e.skip  = 0;
      load_entry(i, e, i == 0);
    end
    set_range(0, count - 1);
    rings(100, 1, 4, 100);
    for (int r = 0; r < NumRings; r++) begin
      // Ring queues deep enough for the burst
    end
    start_list();
    wait_done(20000, 1'b0);
    if (accept_cycles.size() != count)
      fail($sformatf("%0d of %0d issued", accept_cycles.size(), count));
    else begin
      int span;
      span = accept_cycles[count-1] - accept_cycles[0];
      $display("INFO    %0d entries issued in %0d cycles", count, span + 1);
      if (span > count - 1 + (count / RingSlots))
        fail($sformatf("back-to-back issue took %0d cycles", span + 1));
    end
    drain_queue();
  endtask

  // Every third entry fenced, with long completion times
  task automatic test_fences();
    for (int i = 0; i < 40; i++) begin
      entry_t e;
      e       = random_entry(0, 0);
      e.fence = (i % 3 == 2);
      load_entry(100 + i, e, i == 0);
    end
    set_range(100, 139);
    rings(80, 20, 120, 90);
    start_list();
    wait_done(50000, 1'b0);
    drain_queue();
  endtask

  // Skip on match, on timeout, a condition not met and a skip past the end
  task automatic test_skips();
    entry_t e;
    int base;
    base = 200;
    force_code.delete();
    for (int i = 0; i < 24; i++) begin
      e       = random_entry(0, 0);
      e.fence = 1'b0;
      e.skip  = 0;
      if (e.op == OpPoll) e.op = OpRead;
      list_model[base+i] = e;
    end
    // 200: poll, skip 3 on match, answered OK: 204 next
    e = list_model[base];
    e.op = OpPoll;
    e.skip = 3;
    e.skip_on_timeout = 1'b0;
    list_model[base] = e;
    force_code[base] = CplOk;
    // 204: poll, skip 2 on timeout, answered POLL_TIMEOUT: 207 next
    e = list_model[base+4];
    e.op = OpPoll;
    e.skip = 2;
    e.skip_on_timeout = 1'b1;
    list_model[base+4] = e;
    force_code[base+4] = CplPollTimeout;
    // 207: poll, skip 5 on match, answered POLL_TIMEOUT: no skip
    e = list_model[base+7];
    e.op = OpPoll;
    e.skip = 5;
    e.skip_on_timeout = 1'b0;
    list_model[base+7] = e;
    force_code[base+7] = CplPollTimeout;
    // 210: poll, skip 4 on timeout, answered OK: no skip
    e = list_model[base+10];
    e.op = OpPoll;
    e.skip = 4;
    e.skip_on_timeout = 1'b1;
    list_model[base+10] = e;
    force_code[base+10] = CplOk;
    // 212: poll, skip 3 on timeout, answered NODE_FAILED: no skip
    e = list_model[base+12];
    e.op = OpPoll;
    e.skip = 3;
    e.skip_on_timeout = 1'b1;
    list_model[base+12] = e;
    force_code[base+12] = CplNodeFailed;
    // 213: poll without a skip count, not fenced
    e = list_model[base+13];
    e.op = OpPoll;
    e.skip = 0;
    list_model[base+13] = e;
    // 220: poll, skip 300 on match, answered OK: the list ends
    e = list_model[base+20];
    e.op = OpPoll;
    e.skip = 300;
    e.skip_on_timeout = 1'b0;
    list_model[base+20] = e;
    force_code[base+20] = CplOk;
    for (int i = 0; i < 24; i++) load_entry(base + i, list_model[base+i], i == 0);
    set_range(base, base + 23);
    rings(90, 3, 40, 100);
    start_list();
    wait_done(50000, 1'b0);
    if (m_accepted != 0 && m_next != base + 20 + 1 + 300)
      fail($sformatf("skip past the end left next at %0d", m_next));
    begin
      int issued[$];
      int want  [$];
      foreach (exp_queue[i]) issued.push_back(exp_queue[i].index);
      issued.sort();
      want = '{200, 204, 207, 208, 209, 210, 211, 212, 213, 214, 215, 216, 217, 218, 219, 220};
      if (issued != want) fail($sformatf("entries issued %p, expected %p", issued, want));
    end
    drain_queue();
    force_code.delete();
  endtask

  // Abort with entries in flight: nothing issued from the abort on
  task automatic test_abort();
    word_t status;
    load_list(0, 200, 0, 0);
    set_range(0, 199);
    rings(100, 100, 400, 90);
    ring_slots = DeepSlots;
    start_list();
    while (issued_in_list() < 20) @(posedge clk);
    reg_write(AdrSeqCtrl, CtrlAbort);
    @(negedge clk);
    if (!m_issue_closed) fail("abort write not seen");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b10101 && m_outstanding != 0)
      fail($sformatf("STATUS %h after abort", status));
    if (m_outstanding == 0) fail("abort test has nothing in flight");
    wait_done(50000, 1'b1);
    $display("INFO    abort after %0d of 200 entries", issued_in_list());
    if (issued_in_list() >= 200) fail("abort came after the whole list");
    drain_queue();
  endtask

  // Stop, then start resumes at the next entry
  task automatic test_stop_resume();
    word_t status;
    int stopped_at;
    load_list(300, 100, 0, 0);
    set_range(300, 399);
    rings(100, 100, 300, 80);
    ring_slots = DeepSlots;
    start_list();
    while (issued_in_list() < 30) @(posedge clk);
    reg_write(AdrSeqCtrl, CtrlStop);
    @(negedge clk);
    if (!m_issue_closed) fail("stop write not seen");
    stopped_at = m_accepted;
    settle(600);
    if (m_accepted != stopped_at) fail("entries issued after stop");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b00011) fail($sformatf("STATUS %h while stopped", status));
    if (int'(status[17:8]) != m_next && !m_waiting_skip) fail("STATUS next while stopped");
    // A list write while stopped is ignored
    reg_write(AdrSeqListAddr, 32'h0);
    reg_write(AdrSeqListWrite, 32'h0);
    reg_check(AdrSeqListAddr, 32'h0, "LIST_ADDR after a refused list write");
    m_issue_closed = 1'b0;
    reg_write(AdrSeqCtrl, CtrlStart);
    wait_done(100000, 1'b0);
    drain_queue();
  endtask

  // Closes the rings and waits until host 2 holds a request offered with
  // nothing in flight, so only the held request can keep the list from ending
  task automatic hold_offer(string what);
    int waited;
    ready_percent = 0;
    waited = 0;
    while (!(offer_held_q && host_req_valid[HostSeq] && m_outstanding == 0) && waited < 400) begin
      @(posedge clk);
      waited++;
    end
    if (!offer_held_q) fail($sformatf("%s: no request held by a closed ring", what));
    if (m_outstanding != 0) fail($sformatf("%s: %0d entries still in flight", what, m_outstanding));
  endtask

  // Checks that the held request stays offered, then opens the rings
  task automatic release_offer(string what, int accepted_at_close);
    settle(40);
    if (!host_req_valid[HostSeq]) fail($sformatf("%s: held request withdrawn", what));
    if (m_accepted != accepted_at_close)
      fail($sformatf("%s: entry taken while the rings were closed", what));
    ready_percent = 100;
    settle(60);
    if (m_accepted != accepted_at_close + 1) begin
      fail($sformatf(
           "%s: %0d entries taken after the rings opened, expected the held one",
           what,
           m_accepted - accepted_at_close
           ));
    end
  endtask

  // Stop, abort, and stop then abort, each while a ring holds back an offered
  // request: the request stays offered, is taken later and completes
  task automatic test_held_offer();
    word_t status;
    int accepted_at_close;
    load_list(400, 60, 0, 0);
    set_range(400, 459);
    rings(100, 30, 90, 100);
    ring_slots = DeepSlots;

    // Stop, then resume
    start_list();
    while (issued_in_list() < 5) @(posedge clk);
    hold_offer("stop");
    accepted_at_close = m_accepted;
    reg_write(AdrSeqCtrl, CtrlStop);
    @(negedge clk);
    if (!m_held_allowed) fail("stop: no offered request seen at the stop");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b00011) fail($sformatf("STATUS %h stopped with a request held", status));
    release_offer("stop", accepted_at_close);
    settle(200);
    if (m_accepted != accepted_at_close + 1) fail("stop: entries issued after the held one");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b00011 || int'(status[17:8]) != m_next)
      fail($sformatf("STATUS %h after the held request was taken, next %0d", status, m_next));
    m_issue_closed = 1'b0;
    m_held_allowed = 1'b0;
    reg_write(AdrSeqCtrl, CtrlStart);

    // Abort while running
    while (issued_in_list() < 15) @(posedge clk);
    hold_offer("abort");
    accepted_at_close = m_accepted;
    reg_write(AdrSeqCtrl, CtrlAbort);
    @(negedge clk);
    if (!m_held_allowed) fail("abort: no offered request seen at the abort");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b10101) fail($sformatf("STATUS %h ending with a request held", status));
    if (irq) fail("abort: list done with a request still offered");
    release_offer("abort", accepted_at_close);
    wait_done(20000, 1'b1);
    drain_queue();

    // Stop, then abort while stopped
    start_list();
    while (issued_in_list() < 5) @(posedge clk);
    hold_offer("stop then abort");
    accepted_at_close = m_accepted;
    reg_write(AdrSeqCtrl, CtrlStop);
    reg_write(AdrSeqCtrl, CtrlAbort);
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b10101) fail($sformatf("STATUS %h aborted while stopped", status));
    release_offer("stop then abort", accepted_at_close);
    wait_done(20000, 1'b1);
    drain_queue();
  endtask

  // 512 completions fill the queue, so the next list waits for reads
  task automatic test_exhaustion();
    word_t status;
    int issued_before;
    load_list(0, ListSize, 0, 0);
    set_range(0, ListSize - 1);
    rings(90, 2, 30, 90);
    start_list();
    wait_done(100000, 1'b0);
    reg_check(AdrSeqCqLevel, QueueSize, "CQ_LEVEL with the queue full");
    set_range(0, 5);
    start_list();
    settle(300);
    if (issued_in_list() != 0) fail("entry issued with no free completion entry");
    reg_read(AdrSeqStatus, status);
    if (status[4:0] != 5'b00001 || status[17:8] != 0)
      fail($sformatf("STATUS %h with the queue full", status));
    issued_before = m_accepted;
    read_one();
    settle(200);
    if (m_accepted != issued_before + 1)
      fail($sformatf("%0d entries issued for one free entry", m_accepted - issued_before));
    for (int i = 0; i < 5; i++) read_one();
    wait_done(20000, 1'b0);
    drain_queue();
  endtask

  // Core reset in mid-list, then an access in the first cycle after it
  task automatic test_core_reset();
    load_list(50, 150, 10, 5);
    set_range(50, 199);
    rings(80, 20, 200, 80);
    start_list();
    while (issued_in_list() < 25) @(posedge clk);
    settle($urandom_range(7, 0));
    @(posedge clk);
    if (m_outstanding == 0) fail("core reset test has nothing in flight");
    #1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    fork
      begin
        @(negedge clk);
        rst_n         = 1'b1;
        release_cycle = cycle;
      end
      reg_check(AdrSeqStatus, 32'h0, "SEQ_STATUS in the first cycle after reset");
    join
    if (capture_cycle != release_cycle) fail("first transfer after reset not taken at once");
    reg_check(AdrSeqCqLevel, 32'h0, "CQ_LEVEL after reset");
    reg_check(AdrSeqCqHead, 32'h0, "CQ_HEAD after reset");
    reg_check(AdrSeqRange, 32'h01FF_0000, "SEQ_RANGE after reset");
    reg_check(AdrIrqStatus, 32'h0, "IRQ_STATUS after reset");
    reg_write(AdrIrqMask, word_t'(1) << SeqDoneBit);
    for (int w = 0; w < 5; w++) staged[w] = 0;

    // The list RAM keeps its entries across the reset
    set_range(50, 199);
    rings(70, 2, 60, 80);
    start_list();
    wait_done(100000, 1'b0);
    drain_queue();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors   = 0;
    cycle    = 0;
    apb_busy = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    rings(100, 2, 10, 100);
    for (int i = 0; i < ListSize; i++) list_model[i] = random_entry(0, 0);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_staging();
    reg_write(AdrIrqMask, word_t'(1) << SeqDoneBit);
    $display("INFO    registers checked");
    test_back_to_back();
    $display("INFO    back-to-back issue checked");
    test_random(120, 15, 10);
    test_random(300, 5, 3);
    $display("INFO    random lists checked, %0d completions", m_delivered);
    test_fences();
    $display("INFO    fences checked");
    test_skips();
    $display("INFO    skips checked");
    test_abort();
    $display("INFO    abort checked");
    test_stop_resume();
    $display("INFO    stop and resume checked");
    test_held_offer();
    $display("INFO    stop and abort with a request held checked");
    test_exhaustion();
    $display("INFO    completion queue exhaustion checked");
    test_core_reset();
    $display("INFO    core reset checked");

    $display("INFO    %0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule

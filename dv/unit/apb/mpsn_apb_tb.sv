// =============================================================================
// mpsn_apb_tb.sv : host side testbench with ring stand-ins
// =============================================================================

`timescale 1ns / 1ps

module mpsn_apb_tb;

  import mpsn_pkg::*;
  import mpsn_host_pkg::*;

  localparam bit BcastBuilt = 1'b1;
  localparam int WatchdogCycles = 600000;
  localparam int QueueSlots = 8;
  localparam int CplLatency = 2;
  localparam int RandomOps = 3000;

  // ===========================================================================
  // Register offsets, typed from the register table
  // ===========================================================================

  localparam logic [31:0] AdrId = 32'h000;
  localparam logic [31:0] AdrBuild = 32'h004;
  localparam logic [31:0] AdrRingCtrl = 32'h008;
  localparam logic [31:0] AdrDescOp = 32'h010;
  localparam logic [31:0] AdrDescAddr = 32'h014;
  localparam logic [31:0] AdrDescData = 32'h018;
  localparam logic [31:0] AdrDescMask = 32'h01C;
  localparam logic [31:0] AdrDescPoll = 32'h020;
  localparam logic [31:0] AdrDescPush = 32'h024;
  localparam logic [31:0] AdrTicket = 32'h028;
  localparam logic [31:0] AdrCplHead = 32'h030;
  localparam logic [31:0] AdrCplData = 32'h034;
  localparam logic [31:0] AdrCplLevel = 32'h038;
  localparam logic [31:0] AdrTickDiv = 32'h054;
  localparam logic [31:0] AdrNodeCount = 32'h070;
  localparam logic [31:0] AdrRingStatus = 32'h080;
  localparam logic [31:0] AdrFailed = 32'h100;
  localparam logic [31:0] AdrReserved = 32'h120;
  localparam logic [31:0] AdrBcastMap = 32'h180;
  localparam logic [31:0] AdrCount = 32'h200;
  localparam logic [31:0] AdrIrqStatus = 32'h300;
  localparam logic [31:0] AdrIrqMask = 32'h304;
  localparam logic [31:0] AdrFaultHead = 32'h308;
  localparam logic [31:0] AdrFaultOverflow = 32'h30C;

  typedef struct {
    logic [31:0] offset;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  function automatic void add_rw(logic [31:0] offset, logic [31:0] reset, logic [31:0] mask);
    rw_reg_t entry;
    entry.offset = offset;
    entry.reset  = reset;
    entry.mask   = mask;
    rw_regs.push_back(entry);
  endfunction

  initial begin
    add_rw(32'h040, 32'h0000_1000, 32'h00FF_FFFF);
    add_rw(32'h044, 32'h0000_0003, 32'h0000_000F);
    add_rw(32'h048, 32'h0000_1000, 32'h00FF_FFFF);
    add_rw(32'h04C, 32'h0000_0004, 32'h0000_000F);
    add_rw(32'h050, 32'h0000_0004, 32'h0000_000F);
    add_rw(32'h054, 32'd450, 32'h0000_0FFF);
    add_rw(32'h058, 32'd16, 32'h0000_001F);
    add_rw(32'h05C, 32'd32, 32'h0000_00FF);
    add_rw(32'h060, 32'h0000_0607, 32'h0000_0F0F);
    add_rw(32'h064, 32'h0001_0000, 32'h00FF_FFFF);
    add_rw(32'h070, 32'h4040_4040, 32'hFFFF_FFFF);
    add_rw(32'h304, 32'h0000_0000, 32'h0000_07FF);
    add_rw(32'h010, 32'h0000_0000, 32'h007F_3F37);
    add_rw(32'h014, 32'h0000_0000, 32'h0000_FFFF);
    add_rw(32'h018, 32'h0000_0000, 32'hFFFF_FFFF);
    add_rw(32'h01C, 32'h0000_0000, 32'hFFFF_FFFF);
    add_rw(32'h020, 32'h0000_0000, 32'hFFFF_FFFF);
  end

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
  logic                                      tick;
  logic                                      irq;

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
  assign host_req_valid[HostSeq] = 1'b0;
  assign host_req[HostSeq]       = '0;
  assign host_cpl_ready[HostSeq] = 1'b1;

  mpsn_csr #(
      .TapPresent  (1'b0),
      .SeqPresent  (1'b0),
      .BcastPresent(BcastBuilt)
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
      .irq_o         (irq)
  );

  mpsn_timebase u_timebase (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .tick_div_i(tick_div),
      .tick_o    (tick)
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

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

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
  // Reference model state
  // ===========================================================================

  typedef struct {
    host_cpl_t cpl;
    int        cycle;
  } exp_cpl_t;

  host_req_t              exp_req           [       $];
  exp_cpl_t               exp_cpl           [       $];
  int                     model_ticket;
  int                     model_used;
  int                     model_accepted;
  int                     model_delivered;
  int                     model_popped;
  ticket_map_t            model_outstanding;
  logic        [    31:0] model_rw          [logic      [31:0]];
  int                     model_count       [NumRings]          [NumCounters];
  logic        [IrqW-1:0] model_irq;
  host_req_t              desc;

  function automatic void model_reset();
    exp_req.delete();
    exp_cpl.delete();
    model_ticket      = 0;
    model_used        = 0;
    model_accepted    = 0;
    model_delivered   = 0;
    model_popped      = 0;
    model_outstanding = '0;
    model_irq         = '0;
    desc              = '0;
    foreach (rw_regs[i]) model_rw[rw_regs[i].offset] = rw_regs[i].reset;
    for (int r = 0; r < NumRings; r++) begin
      for (int k = 0; k < NumCounters; k++) model_count[r][k] = 0;
    end
  endfunction

  // A popped completion releases its ticket
  task automatic model_pop();
    exp_cpl_t done;
    done = exp_cpl.pop_front();
    if (!model_outstanding[done.cpl.ticket])
      fail($sformatf("completion of ticket %0d, which is not outstanding", done.cpl.ticket));
    model_outstanding[done.cpl.ticket] = 1'b0;
    model_used--;
    model_popped++;
  endtask

  // ===========================================================================
  // Ring stand-ins
  // ===========================================================================

  host_req_t                              ring_queue    [NumRings] [$];
  host_req_t                              ring_inflight [NumRings] [$];
  int                                     queue_level   [NumRings];
  logic      [NumRings-1:0]               stall;
  logic      [NumRings-1:0]               serve;
  logic                                   cpl_hold;
  int                                     event_rate;
  logic                                   event_pause;
  logic      [NumRings-1:0][NumNodes-1:0] clear_seen;
  logic      [NumRings-1:0]               resync_seen;
  int                                     tick_count;
  int                                     tick_last;
  int                                     tick_period;
  int                                     cpl_data_mode;
  int                                     force_cycle;
  int                                     force_ring;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      for (int h = 0; h < NumHosts; h++) begin
        ring_req_ready[r][h] = (h == int'(HostApb)) ? ((queue_level[r] < QueueSlots) && !stall[r]) : 1'b1;
      end
    end
  end

  function automatic host_cpl_t make_cpl(ticket_t ticket, ring_t ring);
    host_cpl_t c;
    c.host     = HostApb;
    c.ring     = ring;
    c.ticket   = ticket;
    c.code     = cpl_code_e'($urandom_range(15, 0));
    c.has_data = (cpl_data_mode < 0) ? ($urandom_range(1, 0) != 0) : (cpl_data_mode != 0);
    c.data     = $urandom();
    return c;
  endfunction

  function automatic logic same_req(host_req_t a, host_req_t b);
    return (a.op == b.op) && (a.ring == b.ring) && (a.node == b.node) && (a.addr == b.addr) &&
        (a.data == b.data) && (a.mask == b.mask) && (a.poll_interval == b.poll_interval) &&
        (a.poll_timeout == b.poll_timeout) && (a.ack_expected == b.ack_expected) &&
        (a.host == b.host) && (a.ticket == b.ticket);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRings; r++) begin
        ring_queue[r].delete();
        ring_inflight[r].delete();
        queue_level[r] <= 0;
      end
      ring_cpl_valid <= '0;
      ring_cpl       <= '0;
      ring_events    <= '0;
      model_reset();
    end else begin
      int taken;
      taken = 0;
      for (int r = 0; r < NumRings; r++) begin
        // Requests
        for (int h = 0; h < NumHosts; h++) begin
          if (h != int'(HostApb) && ring_req_valid[r][h])
            fail($sformatf("ring %0d request of host %0d", r, h));
        end
        if (ring_req_valid[r][HostApb] && ring_req_ready[r][HostApb]) begin
          if (exp_req.size() == 0) begin
            fail($sformatf("ring %0d unexpected request ticket %0d", r, ring_req[r][HostApb].ticket
                 ));
          end else begin
            host_req_t want;
            want = exp_req.pop_front();
            if (!same_req(ring_req[r][HostApb], want) || want.ring != ring_t'(r)) begin
              fail($sformatf("ring %0d request %p, expected %p", r, ring_req[r][HostApb], want));
            end
          end
          ring_queue[r].push_back(ring_req[r][HostApb]);
        end
        if (ring_req_valid[r][HostApb] && !ring_req_ready[r][HostApb]) begin
          fail($sformatf("ring %0d offered a request while not ready", r));
        end

        // Queue service
        if (serve[r] && ring_queue[r].size() != 0 && $urandom_range(3, 0) == 0) begin
          ring_inflight[r].push_back(ring_queue[r].pop_front());
        end
        queue_level[r] <= ring_queue[r].size();

        // Completions
        if (ring_cpl_valid[r] && ring_cpl_ready[r]) begin
          exp_cpl.push_back('{cpl: ring_cpl[r], cycle: cycle});
          model_delivered++;
          taken++;
        end
        if (ring_cpl_ready[r] && !ring_cpl_valid[r])
          fail($sformatf("ring %0d ready without valid", r));
        if ((!ring_cpl_valid[r] || ring_cpl_ready[r]) && ring_inflight[r].size() != 0 &&
            ((!cpl_hold && $urandom_range(
                2, 0
            ) == 0) || (cycle == force_cycle && r == force_ring))) begin
          int pick;
          ticket_t ticket;
          pick   = $urandom_range(ring_inflight[r].size() - 1, 0);
          ticket = ring_inflight[r][pick].ticket;
          ring_inflight[r].delete(pick);
          ring_cpl[r]       <= make_cpl(ticket, ring_t'(r));
          ring_cpl_valid[r] <= 1'b1;
        end else if (ring_cpl_valid[r] && ring_cpl_ready[r]) begin
          ring_cpl_valid[r] <= 1'b0;
        end

        // Counter events, counted when the registers sample them
        for (int k = 0; k < NumCounters; k++) begin
          logic [NumCounters-1:0] ev;
          ev = {
            ring_events[r].sync_lost,
            ring_events[r].phase_timeout,
            ring_events[r].retransmit,
            ring_events[r].unserved,
            ring_events[r].duplicate,
            ring_events[r].stale,
            ring_events[r].crc_bad,
            ring_events[r].hec_bad
          };
          if (ev[k]) model_count[r][k]++;
        end
        if (event_pause || event_rate == 0) begin
          ring_events[r] <= '0;
        end else if (event_rate < 0) begin
          ring_events[r] <= '1;
        end else begin
          ring_events[r] <= ring_events_t'(8'($urandom() & $urandom() & $urandom()));
        end
      end
      if (taken > 1) fail("two completions taken for the APB port in one cycle");
      if (host_req_valid[HostApb] && !host_req_ready[HostApb])
        fail("APB request offered while not ready");
    end
  end

  // Ring control pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_seen  <= '0;
      resync_seen <= '0;
    end else begin
      clear_seen  <= clear_seen | failed_clear;
      resync_seen <= resync_seen | resync;
    end
  end

  // Timebase
  always @(posedge clk) begin
    if (rst_n && tick) begin
      tick_period <= cycle - tick_last;
      tick_last   <= cycle;
      tick_count  <= tick_count + 1;
    end
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  // The slave may capture a transfer in its setup cycle, or in its access
  // cycle after a reset. The snapshot taken then decides the expected result.
  logic                captured;
  logic [NumRings-1:0] snap_ready;
  int                  snap_used;
  logic                snap_busy;
  int                  snap_cycle;
  logic                snap_cpl;
  logic                reset_in_xfer;
  int                  max_waits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured = 1'b0;
    end else if (psel && !captured) begin
      captured = 1'b1;
      for (int r = 0; r < NumRings; r++) snap_ready[r] = ring_req_ready[r][HostApb];
      snap_used  = model_used;
      snap_busy  = model_outstanding[ticket_t'(model_ticket)];
      snap_cycle = cycle;
      snap_cpl   = host_cpl_valid[HostApb];
    end
  end

  always @(negedge clk) begin
    if (!rst_n && pready) fail("pready high in reset");
    if (!rst_n) reset_in_xfer = 1'b1;
  end

  // Reads of the CSR page take one wait state, except at 0x010 to 0x03F
  function automatic int wait_states(logic write, logic [31:0] addr);
    if (write || addr[31:12] != 20'h0) return 0;
    if (addr[11:6] == 6'h0 && addr[5:4] != 2'b00) return 0;
    return 1;
  endfunction

  task automatic apb_xfer(input logic write, input logic [31:0] addr, input word_t wdata,
                          input logic [3:0] strb, output word_t rdata, output logic err);
    int waits;
    @(negedge clk);
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = write;
    paddr         = addr;
    pwdata        = wdata;
    pstrb         = write ? strb : 4'h0;
    captured      = 1'b0;
    reset_in_xfer = !rst_n;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
    end
    if (!reset_in_xfer && waits != wait_states(write, addr))
      fail($sformatf("%0d wait states at %h", waits, addr));
    if (!reset_in_xfer && waits > max_waits) max_waits = waits;
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(input logic [31:0] addr, input word_t data);
    word_t unused_rdata;
    logic  err;
    apb_xfer(1'b1, addr, data, 4'hF, unused_rdata, err);
    if (err) fail($sformatf("write %h: unexpected PSLVERR", addr));
  endtask

  task automatic reg_read(input logic [31:0] addr, output word_t data);
    logic err;
    apb_xfer(1'b0, addr, '0, 4'h0, data, err);
    if (err) fail($sformatf("read %h: unexpected PSLVERR", addr));
  endtask

  task automatic csr_check(input logic [31:0] addr, input word_t want, input string what);
    word_t got;
    reg_read(addr, got);
    if (got !== want) fail($sformatf("%s at %h: read %h, expected %h", what, addr, got, want));
  endtask

  // ===========================================================================
  // Pushes
  // ===========================================================================

  // The expected outcome comes from the stand-in queue and the model's entry
  // count at capture. A request expected to go is queued for the ring check
  // before the edge that hands it over.
  task automatic push_xfer(input logic [31:0] addr, input word_t wdata, input logic [3:0] strb,
                           input host_req_t req, input logic valid_push, output logic went);
    int   waits;
    logic want_err;
    @(negedge clk);
    psel          = 1'b1;
    penable       = 1'b0;
    pwrite        = 1'b1;
    paddr         = addr;
    pwdata        = wdata;
    pstrb         = strb;
    captured      = 1'b0;
    reset_in_xfer = !rst_n;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
    end
    if (!reset_in_xfer && waits != 0) fail($sformatf("%0d wait states at %h", waits, addr));
    if (!reset_in_xfer && waits > max_waits) max_waits = waits;
    want_err = !valid_push || !snap_ready[req.ring] || (snap_used >= CplDepth) || snap_busy;
    if (pslverr !== want_err) begin
      fail($sformatf(
           "push %h ring %0d: PSLVERR %b, expected %b (ready %b, used %0d, ticket %0d busy %b)",
           addr,
           req.ring,
           pslverr,
           want_err,
           snap_ready[req.ring],
           snap_used,
           ticket_t'(model_ticket),
           snap_busy
           ));
    end
    went = !want_err;
    if (!want_err) begin
      req.host   = HostApb;
      req.ticket = ticket_t'(model_ticket);
      exp_req.push_back(req);
      model_outstanding[req.ticket] = 1'b1;
      model_ticket++;
      model_used++;
      model_accepted++;
    end
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  function automatic logic [31:0] window_addr(ring_t ring, node_t node, reg_addr_t register);
    return {2'b10, 4'($urandom()), ring, node, register, 2'b00};
  endfunction

  task automatic window_write(input int ring, input int node, input int register, input word_t data,
                              output logic went);
    host_req_t req;
    req      = '0;
    req.op   = OpWrite;
    req.ring = ring_t'(ring);
    req.node = node_t'(node);
    req.addr = reg_addr_t'(register);
    req.data = data;
    push_xfer(window_addr(req.ring, req.node, req.addr), data, 4'hF, req, 1'b1, went);
  endtask

  task automatic desc_load(input host_req_t req);
    reg_write(AdrDescOp, {9'd0, req.ack_expected, 2'd0, req.node, 2'd0, req.ring, 1'b0, req.op});
    reg_write(AdrDescAddr, {16'd0, req.addr});
    reg_write(AdrDescData, req.data);
    reg_write(AdrDescMask, req.mask);
    reg_write(AdrDescPoll, {req.poll_timeout, req.poll_interval});
    model_rw[AdrDescOp] = {9'd0, req.ack_expected, 2'd0, req.node, 2'd0, req.ring, 1'b0, req.op};
    model_rw[AdrDescAddr] = {16'd0, req.addr};
    model_rw[AdrDescData] = req.data;
    model_rw[AdrDescMask] = req.mask;
    model_rw[AdrDescPoll] = {req.poll_timeout, req.poll_interval};
    desc = req;
  endtask

  task automatic desc_push(output logic went);
    push_xfer(AdrDescPush, $urandom(), 4'hF, desc, 1'b1, went);
  endtask

  function automatic host_req_t random_desc();
    host_req_t req;
    req               = '0;
    req.op            = host_op_e'($urandom_range(7, 0));
    req.ring          = ring_t'($urandom_range(3, 0));
    req.node          = node_t'($urandom());
    req.addr          = reg_addr_t'($urandom());
    req.data          = $urandom();
    req.mask          = $urandom();
    req.poll_interval = 16'($urandom());
    req.poll_timeout  = 16'($urandom());
    req.ack_expected  = 7'($urandom());
    return req;
  endfunction

  // ===========================================================================
  // Completion reads
  // ===========================================================================

  // An empty answer is allowed only while the oldest expected entry may still
  // be on its way from the ring.
  task automatic read_completion(output logic got_one);
    word_t    head;
    word_t    data;
    exp_cpl_t want;
    reg_read(AdrCplHead, head);
    got_one = head[31];
    if (!head[31]) begin
      if (head != 0) fail($sformatf("empty CPL_HEAD reads %h", head));
      if (exp_cpl.size() != 0 && exp_cpl[0].cycle + CplLatency <= snap_cycle) begin
        fail($sformatf(
             "CPL_HEAD empty, completion ticket %0d handed over at %0d",
             exp_cpl[0].cpl.ticket,
             exp_cpl[0].cycle
             ));
      end
      return;
    end
    if (exp_cpl.size() == 0) begin
      fail($sformatf("CPL_HEAD %h with no completion expected", head));
      return;
    end
    want = exp_cpl[0];
    if (head !== {1'b1, want.cpl.has_data, 2'b00, want.cpl.code, 2'b00, want.cpl.ring, 12'd0,
                  want.cpl.ticket}) begin
      fail($sformatf("CPL_HEAD %h, expected %p", head, want.cpl));
    end
    if (!want.cpl.has_data) begin
      model_pop();
      return;
    end

    // The entry stays until CPL_DATA is read
    if ($urandom_range(3, 0) == 0) begin
      word_t again;
      reg_read(AdrCplHead, again);
      if (again !== head) fail($sformatf("CPL_HEAD reread %h, expected %h", again, head));
    end
    reg_read(AdrCplData, data);
    if (data !== want.cpl.data) fail($sformatf("CPL_DATA %h, expected %h", data, want.cpl.data));
    model_pop();
  endtask

  task automatic drain_completions();
    logic got_one;
    int   idle;
    idle = 0;
    while (idle < 20) begin
      read_completion(got_one);
      idle = got_one ? 0 : idle + 1;
    end
    if (exp_cpl.size() != 0)
      fail($sformatf("%0d completions never reached CPL_HEAD", exp_cpl.size()));
  endtask

  task automatic quiesce();
    int guard;
    guard = 0;
    @(negedge clk);
    serve = '1;
    cpl_hold = 1'b0;
    while (guard < 2000) begin
      int busy;
      busy = 0;
      for (int r = 0; r < NumRings; r++) begin
        busy += ring_queue[r].size() + ring_inflight[r].size() + int'(ring_cpl_valid[r]);
      end
      if (busy == 0) break;
      @(negedge clk);
      guard++;
    end
    repeat (6) @(negedge clk);
  endtask

  task automatic check_level();
    word_t level;
    reg_read(AdrCplLevel, level);
    if (level !== {16'd0, 8'(model_accepted - model_delivered), 8'(model_delivered - model_popped)}) begin
      fail($sformatf(
           "CPL_LEVEL %h, expected held %0d reserved %0d",
           level,
           model_delivered - model_popped,
           model_accepted - model_delivered
           ));
    end
  endtask

  // ===========================================================================
  // Register checks
  // ===========================================================================

  function automatic word_t build_value();
    return {16'd0, 8'(NumTags), 4'(NumRings), 1'b0, BcastBuilt, 1'b0, 1'b0};
  endfunction

  task automatic check_reset_values();
    csr_check(AdrId, 32'h4D50_0103, "ID");
    csr_check(AdrBuild, build_value(), "BUILD");
    csr_check(AdrRingCtrl, 32'h0, "RING_CTRL");
    csr_check(AdrTicket, 32'h0, "TICKET");
    csr_check(AdrCplHead, 32'h0, "CPL_HEAD");
    csr_check(AdrCplData, 32'h0, "CPL_DATA");
    csr_check(AdrCplLevel, 32'h0, "CPL_LEVEL");
    csr_check(AdrDescPush, 32'h0, "DESC_PUSH");
    csr_check(AdrIrqStatus, 32'h0, "IRQ_STATUS");
    csr_check(AdrFaultHead, 32'h0, "FAULT_HEAD");
    csr_check(AdrFaultOverflow, 32'h0, "FAULT_OVERFLOW");
    foreach (rw_regs[i]) csr_check(rw_regs[i].offset, rw_regs[i].reset, "reset value");
  endtask

  task automatic check_cfg();
    @(negedge clk);
    for (int r = 0; r < NumRings; r++) begin
      logic [7:0] nodes;
      logic [3:0] want_rmw;
      logic [3:0] want_alpha;
      logic [3:0] want_delta;
      logic [6:0] want_nodes;
      nodes      = model_rw[AdrNodeCount][8*r+:8];
      want_nodes = (nodes == 0) ? 7'd1 : (nodes > 64) ? 7'd64 : nodes[6:0];
      want_rmw   = (model_rw[32'h050][3:0] == 0) ? 4'd1 : model_rw[32'h050][3:0];
      want_alpha = (model_rw[32'h060][3:0] == 0) ? 4'd1 : model_rw[32'h060][3:0];
      want_delta = (model_rw[32'h060][11:8] == 0) ? 4'd1 : model_rw[32'h060][11:8];
      if (ring_cfg[r].attempt_time != model_rw[32'h040][23:0] ||
          ring_cfg[r].retry_limit != model_rw[32'h044][3:0] ||
          ring_cfg[r].quarantine_time != model_rw[32'h048][23:0] ||
          ring_cfg[r].fail_limit != model_rw[32'h04C][3:0] || ring_cfg[r].rmw_limit != want_rmw ||
          ring_cfg[r].idle_min != model_rw[32'h058][4:0] ||
          ring_cfg[r].flush_len != model_rw[32'h05C][7:0] || ring_cfg[r].alpha != want_alpha ||
          ring_cfg[r].delta != want_delta || ring_cfg[r].down_time != model_rw[32'h064][23:0] ||
          ring_cfg[r].node_count != want_nodes) begin
        fail($sformatf("ring %0d configuration %p, node count %h", r, ring_cfg[r], nodes));
      end
    end
  endtask

  task automatic check_rw_registers();
    foreach (rw_regs[i]) begin
      word_t value;
      value = $urandom();
      reg_write(rw_regs[i].offset, value);
      model_rw[rw_regs[i].offset] = value & rw_regs[i].mask;
      csr_check(rw_regs[i].offset, model_rw[rw_regs[i].offset], "read back");
    end
    check_cfg();

    // Zero and out-of-range values reach the rings adjusted
    reg_write(32'h050, 0);
    model_rw[32'h050] = 0;
    reg_write(32'h060, 0);
    model_rw[32'h060] = 0;
    reg_write(AdrNodeCount, 32'h00_41_FF_01);
    model_rw[AdrNodeCount] = 32'h00_41_FF_01;
    check_cfg();

    // Read-only registers ignore writes
    reg_write(AdrId, 32'hFFFF_FFFF);
    reg_write(AdrBuild, 32'hFFFF_FFFF);
    reg_write(AdrTicket, 32'hFF);
    reg_write(AdrCplLevel, 32'hFFFF);
    csr_check(AdrId, 32'h4D50_0103, "ID after write");
    csr_check(AdrBuild, build_value(), "BUILD after write");
    csr_check(AdrTicket, word_t'(model_ticket & 32'hFF), "TICKET after write");

    // Unused offsets read zero
    csr_check(32'h00C, 32'h0, "unused offset");
    csr_check(32'h068, 32'h0, "unused offset");
    csr_check(32'h400, 32'h0, "sequencer page");
    csr_check(32'hFFC, 32'h0, "last offset");

    foreach (rw_regs[i]) begin
      reg_write(rw_regs[i].offset, rw_regs[i].reset);
      model_rw[rw_regs[i].offset] = rw_regs[i].reset;
    end
    check_cfg();
  endtask

  // ===========================================================================
  // Error responses
  // ===========================================================================

  task automatic check_errors();
    word_t unused_rdata;
    logic  err;
    int    requests_before;
    requests_before = exp_req.size();

    apb_xfer(1'b0, window_addr(1, 3, 7), '0, 4'h0, unused_rdata, err);
    if (!err) fail("window read without PSLVERR");
    apb_xfer(1'b0, 32'h0000_1000, '0, 4'h0, unused_rdata, err);
    if (!err) fail("read at 0x1000 without PSLVERR");
    apb_xfer(1'b1, 32'h4000_0000, 32'h1, 4'hF, unused_rdata, err);
    if (!err) fail("write at 0x4000_0000 without PSLVERR");
    apb_xfer(1'b0, 32'hC000_0000, '0, 4'h0, unused_rdata, err);
    if (!err) fail("read at 0xC000_0000 without PSLVERR");
    apb_xfer(1'b1, 32'hFFFF_FFFC, 32'h1, 4'hF, unused_rdata, err);
    if (!err) fail("write at 0xFFFF_FFFC without PSLVERR");

    // Strobes other than 1111
    apb_xfer(1'b1, 32'h054, 32'h7, 4'h7, unused_rdata, err);
    if (!err) fail("CSR write with strobes 0111 without PSLVERR");
    apb_xfer(1'b1, 32'h054, 32'h7, 4'h0, unused_rdata, err);
    if (!err) fail("CSR write with strobes 0000 without PSLVERR");
    csr_check(32'h054, model_rw[32'h054], "TICK_DIV after refused write");
    apb_xfer(1'b1, AdrDescData, 32'h5, 4'h1, unused_rdata, err);
    if (!err) fail("descriptor write with strobes 0001 without PSLVERR");
    csr_check(AdrDescData, model_rw[AdrDescData], "DESC_DATA after refused write");
    apb_xfer(1'b1, AdrDescPush, 32'h0, 4'hE, unused_rdata, err);
    if (!err) fail("push with strobes 1110 without PSLVERR");
    apb_xfer(1'b1, window_addr(2, 9, 1), 32'h1234, 4'h3, unused_rdata, err);
    if (!err) fail("window write with strobes 0011 without PSLVERR");
    apb_xfer(1'b1, AdrIrqStatus, 32'h7FF, 4'h8, unused_rdata, err);
    if (!err) fail("IRQ_STATUS write with strobes 1000 without PSLVERR");

    repeat (3) @(negedge clk);
    if (exp_req.size() != requests_before) fail("refused transfer left a request");
    csr_check(AdrTicket, word_t'(model_ticket & 32'hFF), "TICKET after refused transfers");
  endtask

  // ===========================================================================
  // Directed sequences
  // ===========================================================================

  task automatic test_window_and_desc();
    logic went;
    serve    = '1;
    cpl_hold = 1'b0;
    for (int r = 0; r < NumRings; r++) begin
      window_write(r, 63 - r, 32'hFFFF - r, 32'hA5A5_0000 + r, went);
      if (!went) fail("window write refused");
    end
    window_write(0, 0, 0, 32'h0, went);
    window_write(3, 63, 32'hFFFF, 32'hFFFF_FFFF, went);
    for (int op = 0; op < 8; op++) begin
      host_req_t req;
      req = random_desc();
      req.op = host_op_e'(op);
      desc_load(req);
      desc_push(went);
      if (!went) fail($sformatf("descriptor push of op %0d refused", op));
    end

    // A push reuses the staged descriptor
    desc_push(went);
    quiesce();
    drain_completions();
    check_level();
    csr_check(AdrTicket, word_t'(model_ticket & 32'hFF), "TICKET");
  endtask

  task automatic test_queue_full();
    logic went;
    serve = '0;
    for (int i = 0; i < QueueSlots; i++) begin
      window_write(2, i, i, i, went);
      if (!went) fail("window write refused requests_before the queue filled");
    end
    window_write(2, 9, 9, 9, went);
    if (went) fail("window write into a full queue accepted");
    desc_load('{op: OpRead, ring: 2'd2, node: 6'd5, default: '0});
    desc_push(went);
    if (went) fail("push into a full queue accepted");
    window_write(1, 4, 4, 4, went);
    if (!went) fail("window write to another ring refused");

    // A stalled queue refuses as well
    @(negedge clk);
    stall[3] = 1'b1;
    window_write(3, 1, 1, 1, went);
    if (went) fail("window write into a stalled queue accepted");
    stall[3] = 1'b0;
    quiesce();
    drain_completions();
    check_level();
  endtask

  task automatic test_exhaustion();
    logic went;
    int   ring;
    serve    = '1;
    cpl_hold = 1'b1;
    for (int i = 0; i < CplDepth; i++) begin
      ring = i % NumRings;
      while (queue_level[ring] >= QueueSlots - 1) @(negedge clk);
      window_write(ring, i, i, i, went);
      if (!went) fail($sformatf("push %0d refused with %0d entries", i, CplDepth));
    end
    repeat (40) @(negedge clk);
    window_write(0, 1, 1, 1, went);
    if (went) fail($sformatf("push accepted with %0d entries reserved", CplDepth));
    desc_load('{op: OpWrite, ring: 2'd1, node: 6'd2, default: '0});
    desc_push(went);
    if (went) fail($sformatf("descriptor push accepted with %0d entries reserved", CplDepth));
    check_level();

    // Completions fill the FIFO and still leave no entry free
    cpl_hold = 1'b0;
    quiesce();
    check_level();
    window_write(1, 1, 1, 1, went);
    if (went) fail($sformatf("push accepted with %0d entries held", CplDepth));

    // One read frees one entry
    begin
      logic got_one;
      read_completion(got_one);
      if (!got_one) fail("full FIFO read empty");
    end
    window_write(1, 1, 1, 1, went);
    if (!went) fail("push refused after one entry was freed");
    quiesce();
    check_level();
    drain_completions();
    check_level();
  endtask

  task automatic test_cpl_data_rules();
    logic  unused_went;
    word_t value;
    int    guard;
    serve    = '1;
    cpl_hold = 1'b0;
    window_write(0, 1, 2, 3, unused_went);
    quiesce();
    if (exp_cpl.size() != 1) fail("one completion expected");

    // CPL_DATA pops only an entry with data
    reg_read(AdrCplData, value);
    if (exp_cpl[0].cpl.has_data) begin
      if (value !== exp_cpl[0].cpl.data) fail("CPL_DATA of a data entry");
      model_pop();
    end else if (value !== 0) begin
      fail("CPL_DATA of an entry without data not zero");
    end
    drain_completions();
    csr_check(AdrCplData, 32'h0, "CPL_DATA when empty");
    check_level();

    // Back-to-back reads and pushes keep zero wait states where the table allows
    guard = 0;
    while (guard < 20) begin
      window_write(guard % NumRings, guard, guard, guard, unused_went);
      guard++;
    end
    quiesce();
    drain_completions();
  endtask

  // ===========================================================================
  // Ticket reuse
  // ===========================================================================

  // One write is held on ring 3 while 255 later requests on the other rings
  // complete and are popped. The next push would take the held ticket, so it
  // is refused while the write is in flight and while its completion waits
  // unread, and the push straight after the pop is accepted with that ticket.
  task automatic test_ticket_wrap();
    logic    went;
    logic    got_one;
    ticket_t held;
    int      ring;
    int      guard;
    cpl_data_mode = -1;
    quiesce();
    drain_completions();

    // The write that stays outstanding
    @(negedge clk);
    serve    = 4'b0111;
    stall    = '0;
    cpl_hold = 1'b0;
    held     = ticket_t'(model_ticket);
    window_write(3, 7, 32'h0123, $urandom(), went);
    if (!went) fail("held write refused");

    // 255 later requests, each followed by one completion read
    for (int i = 0; i < (1 << TicketW) - 1; i++) begin
      ring = i % (NumRings - 1);
      while (queue_level[ring] >= QueueSlots - 1) @(negedge clk);
      if (i % 5 == 0) begin
        desc_load('{op: OpRead, ring: ring_t'(ring), node: node_t'(i), addr: 16'(i), default: '0
                  });
        desc_push(went);
      end else begin
        window_write(ring, i % NumNodes, i, $urandom(), went);
      end
      if (!went) fail($sformatf("request %0d after the held write refused", i + 1));
      read_completion(got_one);
    end
    guard = 0;
    while (guard < 2000 && (ring_queue[0].size() + ring_queue[1].size() + ring_queue[2].size() +
                            ring_inflight[0].size() + ring_inflight[1].size() +
                            ring_inflight[2].size() + int'(|ring_cpl_valid)) != 0) begin
      @(negedge clk);
      guard++;
    end
    drain_completions();
    if (model_used != 1 || ticket_t'(model_ticket) != held)
      fail($sformatf("%0d requests outstanding, next ticket %0d", model_used, model_ticket));
    check_level();

    // Refused while the held write is in flight
    window_write(0, 1, 2, $urandom(), went);
    if (went) fail("window write accepted with its ticket outstanding");
    desc_push(went);
    if (went) fail("descriptor push accepted with its ticket outstanding");
    window_write(3, 2, 2, $urandom(), went);
    if (went) fail("window write to the held ring accepted with its ticket outstanding");
    csr_check(AdrTicket, word_t'(held), "TICKET after refused pushes");

    // Refused while its completion is held unread
    @(negedge clk);
    serve[3] = 1'b1;
    guard    = 0;
    while (model_delivered == model_popped && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    repeat (CplLatency + 1) @(negedge clk);
    window_write(1, 3, 4, $urandom(), went);
    if (went) fail("window write accepted with the completion of its ticket unread");
    check_level();

    // The pop frees the ticket for the very next push
    read_completion(got_one);
    if (!got_one || model_used != 0) fail("completion of the held write not popped");
    window_write(2, 9, 32'h4567, $urandom(), went);
    if (!went) fail("window write refused after its ticket was released");
    held = held + ticket_t'(1);
    csr_check(AdrTicket, word_t'(held), "TICKET after the released ticket was used");
    quiesce();
    drain_completions();
    check_level();
  endtask

  task automatic test_registers_live();
    // Status views
    for (int r = 0; r < NumRings; r++) begin
      ring_status[r].delin       = delin_state_e'(r % 3);
      ring_status[r].down        = r[0];
      ring_status[r].resync      = r[1];
      ring_status[r].tags_in_use = 5'(16 - r);
      ring_status[r].failed      = {$urandom(), $urandom()};
      ring_status[r].reserved    = {$urandom(), $urandom()};
      ring_status[r].bcast_map   = {$urandom(), $urandom()};
    end
    @(negedge clk);
    for (int r = 0; r < NumRings; r++) begin
      csr_check(AdrRingStatus + 4 * r, {
                19'd0,
                ring_status[r].tags_in_use,
                2'd0,
                ring_status[r].resync,
                ring_status[r].down,
                2'd0,
                ring_status[r].delin
                }, "RING_STATUS");
      csr_check(AdrFailed + 8 * r, ring_status[r].failed[31:0], "FAILED low");
      csr_check(AdrFailed + 8 * r + 4, ring_status[r].failed[63:32], "FAILED high");
      csr_check(AdrReserved + 8 * r, ring_status[r].reserved[31:0], "RESERVED low");
      csr_check(AdrReserved + 8 * r + 4, ring_status[r].reserved[63:32], "RESERVED high");
      csr_check(AdrBcastMap + 8 * r, ring_status[r].bcast_map[31:0], "BCAST_MAP low");
      csr_check(AdrBcastMap + 8 * r + 4, ring_status[r].bcast_map[63:32], "BCAST_MAP high");
    end

    // Interrupt causes from rings 1 and 3 going down and new failed nodes
    model_irq = 11'h0FA;
    csr_check(AdrIrqStatus, 32'(model_irq), "IRQ_STATUS after status change");
    if (irq) fail("irq with every cause masked");
    reg_write(AdrIrqMask, 32'h002);
    model_rw[AdrIrqMask] = 32'h002;
    repeat (3) @(negedge clk);
    if (!irq) fail("irq low with ring 1 down unmasked");
    reg_write(AdrIrqStatus, 32'h002);
    model_irq[1] = 1'b0;
    repeat (3) @(negedge clk);
    if (irq) fail("irq high after its cause was cleared");
    csr_check(AdrIrqStatus, 32'(model_irq), "IRQ_STATUS after clear");
    ring_status[0].failed = '0;
    ring_status[2].down   = 1'b0;
    repeat (2) @(negedge clk);
    reg_write(AdrIrqStatus, 32'h7FF);
    csr_check(AdrIrqStatus, 32'h0, "IRQ_STATUS after clearing every cause");

    // A falling status sets nothing, a rising one sets its cause
    ring_status[2].down       = 1'b1;
    ring_status[0].failed[41] = 1'b1;
    ring_status[3].down       = 1'b0;
    repeat (2) @(negedge clk);
    csr_check(AdrIrqStatus, 32'h014, "IRQ_STATUS after ring 2 down and node 41 failed");
    reg_write(AdrIrqStatus, 32'h7FF);
    reg_write(AdrIrqMask, 32'h0);
    model_rw[AdrIrqMask] = 32'h0;
    csr_check(AdrIrqStatus, 32'h0, "IRQ_STATUS cleared");

    // RW1C and RW1S pulses reach the rings
    clear_seen  = '0;
    resync_seen = '0;
    reg_write(AdrFailed + 8 * 2 + 4, 32'h8000_0001);
    reg_write(AdrFailed + 8 * 1, 32'h0000_0100);
    reg_write(AdrRingCtrl, 32'h0000_0005);
    repeat (2) @(negedge clk);
    for (int r = 0; r < NumRings; r++) begin
      logic [63:0] want;
      want = (r == 2) ? 64'h8000_0001_0000_0000 : (r == 1) ? 64'h100 : 64'h0;
      if (clear_seen[r] !== want) fail($sformatf("ring %0d failed_clear %h", r, clear_seen[r]));
    end
    if (resync_seen !== 4'b0101) fail($sformatf("resync pulses %b", resync_seen));
    csr_check(AdrRingCtrl, 32'h0, "RING_CTRL reads zero");

    for (int r = 0; r < NumRings; r++) ring_status[r] = '0;
  endtask

  task automatic read_counters(input string what);
    word_t value;
    event_pause = 1'b1;
    repeat (3) @(negedge clk);
    for (int r = 0; r < NumRings; r++) begin
      for (int k = 0; k < NumCounters; k++) begin
        int want;
        want = (model_count[r][k] > 32'hFFFF) ? 32'hFFFF : model_count[r][k];
        reg_read(AdrCount + 32 * r + 4 * k, value);
        if (value !== word_t'(want))
          fail($sformatf("%s COUNT[%0d][%0d] %h, expected %h", what, r, k, value, want));
        model_count[r][k] = 0;
      end
    end
    event_pause = 1'b0;
  endtask

  task automatic test_counters();
    word_t value;
    int    sum;
    int    total;

    // Random events, read with the events held off
    event_rate = 1;
    repeat (500) @(negedge clk);
    read_counters("random");
    repeat (300) @(negedge clk);
    read_counters("random again");
    event_rate = 0;
    repeat (3) @(negedge clk);
    read_counters("quiet");

    // Every cycle: reads under traffic lose and double nothing
    for (int r = 0; r < NumRings; r++) for (int k = 0; k < NumCounters; k++) model_count[r][k] = 0;
    event_rate = -1;
    sum = 0;
    for (int i = 0; i < 12; i++) begin
      repeat ($urandom_range(30, 1)) @(negedge clk);
      reg_read(AdrCount + 32 * 1 + 4 * 5, value);
      sum += value;
    end
    event_rate = 0;
    repeat (4) @(negedge clk);
    reg_read(AdrCount + 32 * 1 + 4 * 5, value);
    sum += value;
    total = model_count[1][5];
    if (sum != total) fail($sformatf("COUNT[1][5] reads sum to %0d, %0d events", sum, total));
    for (int r = 0; r < NumRings; r++) begin
      for (int k = 0; k < NumCounters; k++) begin
        if (!(r == 1 && k == 5)) begin
          reg_read(AdrCount + 32 * r + 4 * k, value);
        end
        model_count[r][k] = 0;
      end
    end

    // Saturation at 0xFFFF
    event_rate = -1;
    repeat (66000) @(negedge clk);
    event_rate = 0;
    read_counters("saturated");
    read_counters("after saturation");
  endtask

  task automatic test_timebase();
    int periods[5] = '{0, 1, 2, 7, 450};
    for (int i = 0; i < 5; i++) begin
      int want;
      want = (periods[i] == 0) ? 1 : periods[i];
      reg_write(AdrTickDiv, periods[i]);
      model_rw[AdrTickDiv] = periods[i];
      repeat (2 * want + 4) @(negedge clk);
      tick_count = 0;
      repeat (4 * want + 1) @(negedge clk);
      if (tick_period != want)
        fail($sformatf("TICK_DIV %0d: tick every %0d cycles", periods[i], tick_period));
      if (tick_count < 4 || tick_count > 5)
        fail($sformatf("TICK_DIV %0d: %0d ticks", periods[i], tick_count));
    end
    reg_write(AdrTickDiv, 450);
    model_rw[AdrTickDiv] = 450;
  endtask

  // ===========================================================================
  // Completion FIFO under load
  // ===========================================================================

  // Pushes count window writes over the rings and waits until every
  // completion is held
  task automatic fill_completions(input int count);
    logic went;
    int   ring;
    serve    = '1;
    cpl_hold = 1'b1;
    for (int i = 0; i < count; i++) begin
      ring = i % NumRings;
      while (queue_level[ring] >= QueueSlots - 1) @(negedge clk);
      window_write(ring, i % NumNodes, i, $urandom(), went);
      if (!went) fail($sformatf("push %0d of %0d refused", i, count));
    end
    quiesce();
    if (exp_cpl.size() != count)
      fail($sformatf("%0d completions held, %0d pushed", exp_cpl.size(), count));
  endtask

  // One pop read, CPL_HEAD for an entry without data and CPL_DATA otherwise
  task automatic pop_read(input logic by_data, output int capture_cycle);
    word_t    value;
    exp_cpl_t want;
    reg_read(by_data ? AdrCplData : AdrCplHead, value);
    capture_cycle = snap_cycle;
    if (exp_cpl.size() == 0) begin
      fail("pop read with no completion expected");
      return;
    end
    want = exp_cpl[0];
    model_pop();
    if (by_data) begin
      if (value !== want.cpl.data)
        fail($sformatf(
             "CPL_DATA %h, expected %h of ticket %0d", value, want.cpl.data, want.cpl.ticket));
    end else if (value !== {1'b1, 1'b0, 2'b00, want.cpl.code, 2'b00, want.cpl.ring, 12'd0,
                            want.cpl.ticket}) begin
      fail($sformatf("CPL_HEAD %h, expected %p", value, want.cpl));
    end
  endtask

  // A full FIFO is emptied by pops on every other cycle, the highest rate the
  // bus allows, first by CPL_HEAD and then by CPL_DATA.
  task automatic test_back_to_back_pops();
    int capture_cycle;
    int last_capture;
    for (int mode = 0; mode < 2; mode++) begin
      cpl_data_mode = mode;
      fill_completions(CplDepth);
      check_level();
      last_capture = -1;
      for (int i = 0; i < CplDepth; i++) begin
        pop_read(mode != 0, capture_cycle);
        if (last_capture >= 0 && capture_cycle != last_capture + 2)
          fail($sformatf(
               "pop %0d captured %0d cycles after the last", i, capture_cycle - last_capture));
        last_capture = capture_cycle;
      end
      csr_check(AdrCplHead, 32'h0, "CPL_HEAD after back-to-back pops");
      csr_check(AdrCplData, 32'h0, "CPL_DATA after back-to-back pops");
      check_level();
    end

    // Half full, pops racing the completions still arriving
    cpl_data_mode = -1;
    for (int i = 0; i < 3 * CplDepth / 2; i++) begin
      logic unused_went;
      logic unused_got;
      if (model_used < CplDepth && $urandom_range(1, 0) == 0) begin
        window_write(i % NumRings, i % NumNodes, i, $urandom(), unused_went);
      end else begin
        read_completion(unused_got);
      end
    end
    quiesce();
    drain_completions();
    check_level();
  endtask

  // A completion reaches the slave in the capture cycle of a CPL_HEAD pop,
  // with one to three older entries held. The completion is released at a
  // fixed cycle and the read start is swept across it.
  task automatic test_pop_meets_cpl();
    logic went;
    int   hits;
    int   unused_capture;
    int   guard;
    cpl_data_mode = 0;
    serve         = '1;
    for (int held = 0; held < 4; held++) begin
      hits = 0;
      for (int delay = 0; delay < 6; delay++) begin
        cpl_hold = 1'b1;
        for (int i = 0; i <= held; i++) begin
          window_write(0, i, i, $urandom(), went);
          if (!went) fail("push refused before a pop race");
        end
        guard = 0;
        while (ring_inflight[0].size() != held + 1 && guard < 200) begin
          @(negedge clk);
          guard++;
        end
        if (ring_inflight[0].size() != held + 1) fail("pop race requests not in flight");

        // Older entries first, one at a time
        for (int i = 0; i < held; i++) begin
          force_cycle = cycle + 1;
          while (model_delivered - model_popped < i + 1) @(negedge clk);
        end
        repeat (4) @(negedge clk);

        // The last one races the read
        force_cycle = cycle + 1;
        repeat (delay) @(negedge clk);
        if (held == 0) begin
          logic unused_got;
          read_completion(unused_got);
        end else begin
          pop_read(1'b0, unused_capture);
        end
        if (snap_cpl) hits++;
        force_cycle = -1;
        quiesce();
        drain_completions();
        check_level();
      end
      if (hits == 0) fail($sformatf("no pop met a completion with %0d entries held", held));
    end
    cpl_data_mode = -1;
  endtask

  // Core reset while the FIFO drains with most entries in the RAM. Nothing
  // of the old contents may show after the release.
  task automatic test_reset_draining();
    logic unused_went;
    logic got_one;
    logic reset_over;
    int   popped;
    cpl_data_mode = 0;
    fill_completions(CplDepth - 20);
    check_level();
    reset_over = 1'b0;
    popped     = 0;
    fork
      begin
        pulse_reset(120, 3);
        reset_over = 1'b1;
      end
      while (!reset_over) begin
        read_completion(got_one);
        if (got_one) popped++;
      end
    join
    if (popped < 20 || popped > 70) fail($sformatf("%0d pops before the reset", popped));
    csr_check(AdrCplHead, 32'h0, "CPL_HEAD after reset in mid-drain");
    check_level();

    // New entries fill the RAM over the old ones
    cpl_data_mode = -1;
    fill_completions(40);
    check_level();
    drain_completions();
    check_level();
    window_write(1, 1, 1, 1, unused_went);
    quiesce();
    drain_completions();
    check_level();
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_op();
    logic unused_went;
    logic unused_got;
    int   pick;
    pick = $urandom_range(99, 0);
    if (pick < 40) begin
      window_write($urandom_range(3, 0), $urandom_range(63, 0), $urandom_range(32'hFFFF, 0),
                   $urandom(), unused_went);
    end else if (pick < 50) begin
      desc_load(random_desc());
      desc_push(unused_went);
    end else if (pick < 55) begin
      desc_push(unused_went);
    end else if (pick < 85) begin
      read_completion(unused_got);
    end else if (pick < 90) begin
      int idx;
      idx = $urandom_range(rw_regs.size() - 1, 0);
      csr_check(rw_regs[idx].offset, model_rw[rw_regs[idx].offset], "random register read");
    end else if (pick < 94) begin
      csr_check(AdrTicket, word_t'(model_ticket & 32'hFF), "TICKET");
    end else begin
      word_t unused_rdata;
      logic  err;
      apb_xfer(1'b0, window_addr(ring_t'($urandom_range(3, 0)), 0, 0), '0, 4'h0, unused_rdata, err);
      if (!err) fail("window read without PSLVERR");
    end

    // Stand-in behaviour changes only between transfers, away from the edge
    @(negedge clk);
    if ($urandom_range(15, 0) == 0) stall = 4'($urandom());
    if ($urandom_range(15, 0) == 0) serve = 4'($urandom()) | 4'b0001;
    if ($urandom_range(31, 0) == 0) cpl_hold = !cpl_hold;
    if ($urandom_range(3, 0) == 0) repeat ($urandom_range(5, 1)) @(negedge clk);
  endtask

  task automatic test_random(input int count);
    for (int i = 0; i < count; i++) random_op();
    stall = '0;
    quiesce();
    drain_completions();
    check_level();
    csr_check(AdrTicket, word_t'(model_ticket & 32'hFF), "TICKET after random traffic");
  endtask

  // ===========================================================================
  // Reset under traffic
  // ===========================================================================

  // Reset is asserted just after a clock edge, so a transfer seen complete at
  // the falling edge has been taken by the slave.
  task automatic pulse_reset(input int delay, input int hold);
    repeat (delay) @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset();
    logic went;
    int   release_cycle;

    // Reset during a window write with completions on their way
    serve    = '1;
    cpl_hold = 1'b0;
    reg_write(AdrTickDiv, 12);
    model_rw[AdrTickDiv] = 12;
    for (int i = 0; i < 12; i++) window_write(i % NumRings, i, i, i, went);
    fork
      pulse_reset(1, 4);
      window_write(2, 17, 23, 32'hDEAD_BEEF, went);
    join
    if (!went) fail("window write across reset refused");
    csr_check(AdrTicket, 32'h1, "TICKET after reset and one write");
    csr_check(AdrTickDiv, 32'd450, "TICK_DIV after reset");
    quiesce();
    drain_completions();
    check_level();

    // Reset during a CSR read with one wait state
    for (int i = 0; i < 6; i++) window_write(i % NumRings, i, i, i, went);
    fork
      pulse_reset(2, 3);
      csr_check(AdrRingStatus, 32'h0, "RING_STATUS across reset");
    join
    check_level();

    // Reset while idle, and an access in the first cycle after it ends
    for (int i = 0; i < 6; i++) window_write(i % NumRings, i, i, i, went);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    fork
      begin
        @(negedge clk);
        rst_n         = 1'b1;
        release_cycle = cycle;
      end
      window_write(1, 2, 3, 32'h0BAD_F00D, went);
    join
    if (!went) fail("window write in the first cycle after reset refused");
    if (snap_cycle != release_cycle)
      fail("first transfer after reset not taken in its setup cycle");
    quiesce();
    drain_completions();
    check_level();

    // Reset while completions are held, then a read first
    cpl_hold = 1'b1;
    for (int i = 0; i < 10; i++) window_write(i % NumRings, i, i, i, went);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (1) @(negedge clk);
    fork
      begin
        @(negedge clk);
        rst_n         = 1'b1;
        release_cycle = cycle;
      end
      csr_check(AdrCplLevel, 32'h0, "CPL_LEVEL in the first cycle after reset");
    join
    if (snap_cycle != release_cycle) fail("first read after reset not taken in its setup cycle");
    cpl_hold = 1'b0;
    check_reset_values();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors        = 0;
    cycle         = 0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    stall         = '0;
    serve         = '1;
    cpl_hold      = 1'b0;
    event_rate    = 0;
    event_pause   = 1'b0;
    ring_status   = '0;
    tick_count    = 0;
    tick_last     = 0;
    tick_period   = 0;
    max_waits     = 0;
    cpl_data_mode = -1;
    force_cycle   = -1;
    force_ring    = 0;
    // A high start then a fall gives the asynchronous resets an edge to act
    // on, whatever value the random start gave the flops
    rst_n         = 1'b1;
    #1;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_reset_values();
    check_cfg();
    $display("INFO    reset values checked");
    check_rw_registers();
    check_errors();
    $display("INFO    registers and errors checked");
    test_window_and_desc();
    test_queue_full();
    test_cpl_data_rules();
    $display("INFO    pushes and completions checked");
    test_exhaustion();
    $display("INFO    reservation exhaustion checked");
    test_back_to_back_pops();
    test_pop_meets_cpl();
    $display("INFO    back-to-back pops and pop races checked");
    test_ticket_wrap();
    $display("INFO    ticket reuse checked");
    test_registers_live();
    test_timebase();
    $display("INFO    status, interrupt and timebase checked");
    test_counters();
    $display("INFO    counters checked");
    test_random(RandomOps);
    $display("INFO    random traffic checked, %0d requests", model_accepted);
    test_reset();
    test_reset_draining();
    $display("INFO    reset under traffic checked");
    test_random(RandomOps / 3);

    $display("INFO    %0d cycles, at most %0d wait states", cycle, max_waits);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule

// =============================================================================
// mpsn_errlog_tb.sv : error log and its registers, with ring stand-ins
// =============================================================================

`timescale 1ns / 1ps

module mpsn_errlog_tb;

  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
  import mpsn_fault_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int RandomCycles = 30000;
  localparam int Capacity = 32;
  localparam int CountMax = 65535;
  localparam int IrqRecord = 8;
  localparam int IrqOverflow = 9;

  // Register word indices, from the register table
  localparam csr_index_t AdrIrqStatus = csr_index_t'(12'h300 >> 2);
  localparam csr_index_t AdrIrqMask = csr_index_t'(12'h304 >> 2);
  localparam csr_index_t AdrFaultHead = csr_index_t'(12'h308 >> 2);
  localparam csr_index_t AdrFaultOverflow = csr_index_t'(12'h30C >> 2);

  // ===========================================================================
  // Clock, reset and stimulus
  // ===========================================================================

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = ~clk;
  end

  ring_fault_t [NumRings-1:0]               fault;
  csr_index_t                               csr_addr;
  logic                                     csr_read;
  logic                                     csr_write;
  word_t                                    csr_wdata;
  word_t                                    csr_rdata;
  logic                                     irq;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                                     fault_pop;
  word_t                                    fault_head;
  logic                                     overflow_read;
  counter_t                                 overflow;
  logic                                     written;
  logic                                     lost;
  ring_cfg_t   [NumRings-1:0]               ring_cfg;
  logic        [NumRings-1:0]               resync;
  logic        [NumRings-1:0][NumNodes-1:0] failed_clear;
  logic        [TickDivW-1:0]               tick_div;

  mpsn_error_log u_error_log (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fault_i        (fault),
      .pop_i          (fault_pop),
      .head_o         (fault_head),
      .overflow_read_i(overflow_read),
      .overflow_o     (overflow),
      .written_o      (written),
      .lost_o         (lost)
  );

  mpsn_csr u_csr (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .csr_addr_i    (csr_addr),
      .csr_write_i   (csr_write),
      .csr_wdata_i   (csr_wdata),
      .csr_read_i    (csr_read),
      .csr_rdata_o   (csr_rdata),
      .ring_status_i ('0),
      .ring_events_i ('0),
      .ring_cfg_o    (ring_cfg),
      .resync_o      (resync),
      .failed_clear_o(failed_clear),
      .tick_div_o    (tick_div),
      .irq_o         (irq),
      .seq_rdata_i   ('0),
      .seq_done_i    (1'b0),
      .fault_pop_o   (fault_pop),
      .fault_head_i  (fault_head),
      .lost_read_o   (overflow_read),
      .lost_count_i  (overflow),
      .record_irq_i  (written),
      .lost_irq_i    (lost)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // A record offered at an edge is written at that edge when the FIFO, as it
  // stood before the edge, still has room after the records of lower rings.
  typedef struct packed {
    logic [1:0] ring;
    logic [5:0] node;
    logic [3:0] tag;
    logic [3:0] cause;
  } model_rec_t;

  model_rec_t model_q         [$];
  int         model_overflow;
  int         errors;

  // Interrupt bits are checked with two cycles of slack on their latency
  int         event_last      [2];
  int         event_first     [2];
  int         clear_cycle     [2];

  // Statistics that the test must reach
  int         stat_written;
  int         stat_refused;
  int         stat_dropped;
  int         stat_pops;
  int         stat_full;
  int         stat_four;
  int         stat_saturated;
  int         stat_head_reads;

  function automatic void fail(string text);
    errors++;
    $display("ERROR   [cycle %0d] %s", cycle, text);
  endfunction

  function automatic word_t head_image(model_rec_t rec);
    word_t value;
    value        = '0;
    value[31]    = 1'b1;
    value[25:24] = rec.ring;
    value[21:16] = rec.node;
    value[11:8]  = rec.tag;
    value[3:0]   = rec.cause;
    return value;
  endfunction

  function automatic void model_reset();
    model_q.delete();
    model_overflow = 0;
    for (int b = 0; b < 2; b++) begin
      event_last[b]  = -100;
      event_first[b] = -1;
      clear_cycle[b] = cycle;
    end
  endfunction

  function automatic void irq_event(int b);
    event_last[b] = cycle;
    if (event_first[b] < 0 && cycle >= clear_cycle[b] + 1) begin
      event_first[b] = cycle;
    end
  endfunction

  function automatic void irq_check(word_t value);
    int bits[2];
    bits[0] = IrqRecord;
    bits[1] = IrqOverflow;
    if (value[7:0] != '0 || value[31:10] != '0) begin
      fail($sformatf("IRQ_STATUS %08h has causes that nothing raised", value));
    end
    for (int b = 0; b < 2; b++) begin
      if (event_first[b] >= 0 && event_first[b] <= cycle - 2 && !value[bits[b]]) begin
        fail($sformatf(
             "IRQ_STATUS[%0d] clear, event at cycle %0d after the clear at %0d",
             bits[b],
             event_first[b],
             clear_cycle[b]
             ));
      end
      if (event_last[b] < clear_cycle[b] - 2 && value[bits[b]]) begin
        fail($sformatf(
             "IRQ_STATUS[%0d] set, last event at cycle %0d before the clear at %0d",
             bits[b],
             event_last[b],
             clear_cycle[b]
             ));
      end
    end
  endfunction

  always @(posedge clk) begin
    int pre_size;
    int accepted;
    int lost_now;
    bit any_written;
    model_rec_t incoming[$];

    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR   watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      model_reset();
    end else begin
      // Reads of this cycle see the state before the edge
      if (csr_read) begin
        case (csr_addr)
          AdrFaultHead: begin
            word_t expect_value;
            stat_head_reads++;
            expect_value = (model_q.size() > 0) ? head_image(model_q[0]) : '0;
            if (csr_rdata !== expect_value) begin
              fail($sformatf(
                   "FAULT_HEAD %08h, expected %08h (%0d held)",
                   csr_rdata,
                   expect_value,
                   model_q.size()
                   ));
            end
          end
          AdrFaultOverflow: begin
            if (csr_rdata !== word_t'(model_overflow)) begin
              fail($sformatf("FAULT_OVERFLOW %08h, expected %08h", csr_rdata, model_overflow));
            end
          end
          AdrIrqStatus: irq_check(csr_rdata);
          default: ;
        endcase
      end

      // Records offered in ring order
      incoming.delete();
      pre_size = model_q.size();
      accepted = 0;
      lost_now = 0;
      for (int r = 0; r < NumRings; r++) begin
        if (fault[r].valid) begin
          if (pre_size + accepted < Capacity) begin
            incoming.push_back('{ring: 2'(r), node: fault[r].rec.node, tag: fault[r].rec.tag,
                               cause: fault[r].rec.cause});
            accepted++;
          end else begin
            lost_now++;
            stat_refused++;
          end
          lost_now += int'(fault[r].dropped);
          stat_dropped += int'(fault[r].dropped);
        end
      end
      if (fault[0].valid && fault[1].valid && fault[2].valid && fault[3].valid) begin
        stat_four++;
      end
      if (pre_size == Capacity) begin
        stat_full++;
      end
      stat_written += accepted;
      any_written = accepted > 0;

      if (csr_read && csr_addr == AdrFaultHead && pre_size > 0) begin
        void'(model_q.pop_front());
        stat_pops++;
      end
      foreach (incoming[i]) begin
        model_q.push_back(incoming[i]);
      end

      if (csr_read && csr_addr == AdrFaultOverflow) begin
        model_overflow = lost_now;
      end else begin
        model_overflow = model_overflow + lost_now;
      end
      if (model_overflow >= CountMax) begin
        model_overflow = CountMax;
        stat_saturated++;
      end

      if (csr_write && csr_addr == AdrIrqStatus) begin
        for (int b = 0; b < 2; b++) begin
          if (csr_wdata[IrqRecord+b]) begin
            clear_cycle[b] = cycle;
            event_first[b] = -1;
          end
        end
      end
      if (any_written) begin
        irq_event(0);
      end
      if (lost_now > 0) begin
        irq_event(1);
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic ring_fault_t random_record(int drop_percent);
    ring_fault_t value;
    value           = '0;
    value.valid     = 1'b1;
    value.rec.cause = fault_cause_e'($urandom_range(1, 8));
    value.rec.node  = node_t'($urandom);
    value.rec.tag   = tag_t'($urandom);
    if ($urandom_range(99) < drop_percent) begin
      value.dropped = DroppedW'($urandom_range(1, FaultSources - 1));
    end
    return value;
  endfunction

  task automatic idle_inputs();
    fault     = '0;
    csr_read  = 1'b0;
    csr_write = 1'b0;
    csr_addr  = '0;
    csr_wdata = '0;
  endtask

  // One cycle with the given records and an optional register access
  task automatic step(ring_fault_t [NumRings-1:0] records, bit read, bit write, csr_index_t addr,
                      word_t wdata);
    @(negedge clk);
    fault     = records;
    csr_read  = read;
    csr_write = write;
    csr_addr  = addr;
    csr_wdata = wdata;
  endtask

  task automatic quiet(int cycles);
    for (int i = 0; i < cycles; i++) begin
      step('0, 1'b0, 1'b0, '0, '0);
    end
  endtask

  task automatic read_reg(csr_index_t addr);
    step('0, 1'b1, 1'b0, addr, '0);
  endtask

  task automatic write_reg(csr_index_t addr, word_t value);
    step('0, 1'b0, 1'b1, addr, value);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    idle_inputs();
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while (model_q.size() > 0 && guard < 4 * Capacity) begin
      read_reg(AdrFaultHead);
      guard++;
    end
    read_reg(AdrFaultHead);
    quiet(1);
  endtask

  // ===========================================================================
  // Directed parts
  // ===========================================================================

  task automatic test_reset_values();
    read_reg(AdrFaultHead);
    read_reg(AdrFaultOverflow);
    read_reg(AdrIrqStatus);
    quiet(1);
  endtask

  // Every cause from every ring, alone, then read back
  task automatic test_single();
    ring_fault_t [NumRings-1:0] records;
    for (int r = 0; r < NumRings; r++) begin
      for (int c = 1; c <= 8; c++) begin
        records = '0;
        records[r] = random_record(0);
        records[r].rec.cause = fault_cause_e'(c);
        step(records, 1'b0, 1'b0, '0, '0);
        quiet($urandom_range(0, 2));
        read_reg(AdrFaultHead);
      end
    end
    read_reg(AdrFaultHead);
    read_reg(AdrFaultOverflow);
    quiet(1);
  endtask

  // Four rings in one cycle, with and without dropped records, and a pop in
  // the same cycle as a write to an empty FIFO
  task automatic test_simultaneous();
    ring_fault_t [NumRings-1:0] records;
    for (int k = 0; k < 6; k++) begin
      for (int r = 0; r < NumRings; r++) begin
        records[r] = random_record(k % 2 == 0 ? 0 : 60);
      end
      step(records, k == 0, 1'b0, AdrFaultHead, '0);
    end
    read_reg(AdrFaultOverflow);
    drain();
    read_reg(AdrFaultOverflow);
  endtask

  // Full FIFO, records refused, interrupt causes under the mask
  task automatic test_full_and_irq();
    ring_fault_t [NumRings-1:0] records;

    write_reg(AdrIrqStatus, 32'h300);
    write_reg(AdrIrqMask, 32'h100);
    quiet(3);
    if (irq !== 1'b0) begin
      fail("irq_o high with no cause set");
    end
    read_reg(AdrIrqStatus);

    // One record raises the record cause and irq_o
    records = '0;
    records[2] = random_record(0);
    step(records, 1'b0, 1'b0, '0, '0);
    quiet(4);
    read_reg(AdrIrqStatus);
    quiet(1);
    if (irq !== 1'b1) begin
      fail("irq_o low with the fault record cause set and enabled");
    end
    write_reg(AdrIrqStatus, 32'h100);
    quiet(3);
    if (irq !== 1'b0) begin
      fail("irq_o high after the fault record cause was cleared");
    end
    read_reg(AdrIrqStatus);

    // Burst past the capacity with no reads
    write_reg(AdrIrqMask, 32'h200);
    for (int k = 0; k < 12; k++) begin
      for (int r = 0; r < NumRings; r++) begin
        records[r] = random_record(0);
      end
      step(records, 1'b0, 1'b0, '0, '0);
    end
    quiet(4);
    if (irq !== 1'b1) begin
      fail("irq_o low with the overflow cause set and enabled");
    end
    read_reg(AdrIrqStatus);
    read_reg(AdrFaultOverflow);
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);

    // A record that finds the FIFO full sets only the overflow cause
    records = '0;
    records[1] = random_record(0);
    step(records, 1'b0, 1'b0, '0, '0);
    quiet(4);
    read_reg(AdrIrqStatus);

    // A record offered with the pop that frees its place
    step(records, 1'b1, 1'b0, AdrFaultHead, '0);
    quiet(1);
    read_reg(AdrFaultOverflow);
    write_reg(AdrIrqMask, 32'h0);
    drain();
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);
    read_reg(AdrIrqStatus);
  endtask

  // The counter saturates and a read restarts it with the loss of its cycle
  task automatic test_saturation();
    ring_fault_t [NumRings-1:0] records;
    for (int r = 0; r < NumRings; r++) begin
      records[r] = random_record(0);
    end
    for (int k = 0; k < 10; k++) begin
      step(records, 1'b0, 1'b0, '0, '0);
    end
    for (int r = 0; r < NumRings; r++) begin
      records[r].dropped = DroppedW'(FaultSources - 1);
    end
    for (int k = 0; k < 3400; k++) begin
      step(records, 1'b0, 1'b0, '0, '0);
    end
    read_reg(AdrFaultOverflow);
    read_reg(AdrFaultOverflow);
    step(records, 1'b1, 1'b0, AdrFaultOverflow, '0);
    read_reg(AdrFaultOverflow);
    drain();
    read_reg(AdrFaultOverflow);
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic test_random(int cycles);
    ring_fault_t [NumRings-1:0] records;
    int burst_left;
    int rate;
    int read_rate;
    int pick;
    bit read;
    bit write;
    csr_index_t addr;
    word_t wdata;

    burst_left = 0;
    rate = 2;
    read_rate = 40;
    for (int i = 0; i < cycles; i++) begin
      if (burst_left == 0) begin
        burst_left = $urandom_range(5, 120);
        case ($urandom_range(
            3
        ))
          0: begin
            rate = 1;
            read_rate = 70;
          end
          1: begin
            rate = 10;
            read_rate = 40;
          end
          2: begin
            rate = 40;
            read_rate = 20;
          end
          default: begin
            burst_left = $urandom_range(2, 16);
            rate = 100;
            read_rate = 5;
          end
        endcase
      end
      burst_left--;

      for (int r = 0; r < NumRings; r++) begin
        records[r] = ($urandom_range(99) < rate) ? random_record(15) : '0;
      end

      read  = 1'b0;
      write = 1'b0;
      addr  = '0;
      wdata = '0;
      pick  = $urandom_range(99);
      if (pick < read_rate) begin
        read = 1'b1;
        addr = AdrFaultHead;
      end else if (pick < read_rate + 3) begin
        read = 1'b1;
        addr = AdrFaultOverflow;
      end else if (pick < read_rate + 6) begin
        read = 1'b1;
        addr = AdrIrqStatus;
      end else if (pick < read_rate + 8) begin
        write = 1'b1;
        addr  = AdrIrqStatus;
        wdata = word_t'($urandom_range(3)) << IrqRecord;
      end
      step(records, read, write, addr, wdata);

      // Reset in mid-traffic, then an access and records in its first cycle
      if (i == cycles / 2) begin
        apply_reset($urandom_range(1, 4));
        for (int r = 0; r < NumRings; r++) begin
          records[r] = random_record(30);
        end
        step(records, 1'b1, 1'b0, AdrFaultHead, '0);
        read_reg(AdrFaultHead);
      end
    end
    step('0, 1'b0, 1'b0, '0, '0);
    drain();
    read_reg(AdrFaultOverflow);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    errors = 0;
    cycle  = 0;
    rst_n  = 1'b0;
    idle_inputs();
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_single();
    $display("INFO    single records checked");
    test_simultaneous();
    $display("INFO    simultaneous records checked");
    test_full_and_irq();
    $display("INFO    full FIFO and interrupt causes checked");
    test_saturation();
    $display("INFO    overflow saturation checked");
    test_random(RandomCycles);
    $display("INFO    random traffic checked");

    $display("INFO    %0d written, %0d refused, %0d dropped, %0d pops, %0d head reads",
             stat_written, stat_refused, stat_dropped, stat_pops, stat_head_reads);
    $display("INFO    %0d cycles full, %0d cycles with four records, %0d saturated", stat_full,
             stat_four, stat_saturated);
    if (stat_refused == 0 || stat_dropped == 0 || stat_full < 10 || stat_four < 10 ||
        stat_saturated == 0 || stat_pops < 1000) begin
      fail("random traffic missed a case it must reach");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule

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
  localparam int StageCapacity = 8;
  localparam int Sources = 5;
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

  // Each edge the oldest record of every staging queue moves, rings 0 to 3,
  // and is written when the FIFO as it stood before the edge still has room
  // after the records of lower rings. The records offered at the edge then
  // enter their staging queue by cause, ties by source, while it has room.
  // The records lost at an edge are added to FAULT_OVERFLOW at the next
  // edge, and a read restarts the count with them.
  typedef struct packed {
    logic [1:0] ring;
    logic [5:0] node;
    logic [3:0] tag;
    logic [3:0] cause;
  } model_rec_t;

  model_rec_t model_q           [       $];
  model_rec_t stage_q           [NumRings] [$];
  int         model_overflow;
  int         model_lost;
  int         errors;

  // Cycles of lost records and of FAULT_OVERFLOW reads, with the value read
  int         loss_cycle        [       $];
  int         read_cycle        [       $];
  int         read_value        [       $];

  // Interrupt bits are checked with two cycles of slack on their latency
  int         event_last        [       2];
  int         event_first       [       2];
  int         clear_cycle       [       2];

  // Statistics that the test must reach
  int         stat_written;
  int         stat_refused;
  int         stat_stage_lost;
  int         stat_read_refused;
  int         stat_pops;
  int         stat_full;
  int         stat_stage_full;
  int         stat_meet;
  int         stat_five;
  int         stat_four;
  int         stat_saturated;
  int         stat_head_reads;

  function automatic void fail(string text);
    errors++;
    $error("[cycle %0d] %s", cycle, text);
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
    for (int r = 0; r < NumRings; r++) begin
      stage_q[r].delete();
    end
    model_overflow = 0;
    model_lost     = 0;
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

  // Records of one ring and cycle in the order they enter the staging queue
  function automatic void ordered(ring_fault_t records, int ring, ref model_rec_t list[$]);
    list.delete();
    for (int cause = 1; cause < 16; cause++) begin
      for (int s = 0; s < Sources; s++) begin
        if (records.valid[s] && int'(records.rec[s].cause) == cause) begin
          list.push_back('{ring: 2'(ring), node: records.rec[s].node, tag: records.rec[s].tag,
                         cause: records.rec[s].cause});
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    int pre_size;
    int accepted;
    int lost_now;
    int offered_rings;
    bit any_written;
    bit head_read;
    model_rec_t incoming[$];
    model_rec_t arriving[$];

    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR   watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      model_reset();
    end else begin
      head_read = csr_read && csr_addr == AdrFaultHead;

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
            read_cycle.push_back(cycle);
            read_value.push_back(int'(csr_rdata));
            if (csr_rdata !== word_t'(model_overflow)) begin
              fail($sformatf("FAULT_OVERFLOW %08h, expected %08h", csr_rdata, model_overflow));
            end
          end
          AdrIrqStatus: irq_check(csr_rdata);
          default: ;
        endcase
      end

      // Moves in ring order
      incoming.delete();
      pre_size = model_q.size();
      accepted = 0;
      lost_now = 0;
      if (pre_size == Capacity) begin
        stat_full++;
      end
      for (int r = 0; r < NumRings; r++) begin
        if (stage_q[r].size() == StageCapacity) begin
          stat_stage_full++;
        end
        if (stage_q[r].size() > 0) begin
          model_rec_t rec;
          rec = stage_q[r].pop_front();
          if (pre_size + accepted < Capacity) begin
            incoming.push_back(rec);
            accepted++;
          end else begin
            lost_now++;
            stat_refused++;
            if (head_read) begin
              stat_read_refused++;
            end
          end
        end
      end

      // Records of this cycle enter behind the moves
      offered_rings = 0;
      for (int r = 0; r < NumRings; r++) begin
        ordered(fault[r], r, arriving);
        if (arriving.size() > 0) begin
          offered_rings++;
        end
        if (arriving.size() > 1) begin
          stat_meet++;
        end
        if (arriving.size() == Sources) begin
          stat_five++;
        end
        foreach (arriving[i]) begin
          if (stage_q[r].size() < StageCapacity) begin
            stage_q[r].push_back(arriving[i]);
          end else begin
            lost_now++;
            stat_stage_lost++;
          end
        end
      end
      if (offered_rings == NumRings) begin
        stat_four++;
      end
      stat_written += accepted;
      any_written = accepted > 0;

      if (head_read && pre_size > 0) begin
        void'(model_q.pop_front());
        stat_pops++;
      end
      foreach (incoming[i]) begin
        model_q.push_back(incoming[i]);
      end

      if (csr_read && csr_addr == AdrFaultOverflow) begin
        model_overflow = model_lost;
      end else begin
        model_overflow = model_overflow + model_lost;
      end
      if (model_overflow >= CountMax) begin
        model_overflow = CountMax;
        stat_saturated++;
      end
      model_lost = lost_now;
      repeat (lost_now) loss_cycle.push_back(cycle);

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

  // Causes that each source can give
  function automatic fault_cause_e cause_of(int source);
    case (source)
      SourceDeadline: begin
        case ($urandom_range(
            2
        ))
          0: return FaultTimeout;
          1: return FaultNotSent;
          default: return FaultPartial;
        endcase
      end
      SourceAnswer: begin
        case ($urandom_range(
            2
        ))
          0: return FaultNoRecord;
          1: return FaultPartial;
          default: return FaultBridge;
        endcase
      end
      SourceFailed: return FaultNodeFailed;
      SourceDown: return FaultRingDown;
      default: return FaultSyncLost;
    endcase
  endfunction

  function automatic ring_fault_t add_record(ring_fault_t records, int source, fault_cause_e cause);
    records.valid[source]     = 1'b1;
    records.rec[source].cause = cause;
    records.rec[source].node  = node_t'($urandom);
    records.rec[source].tag   = tag_t'($urandom);
    return records;
  endfunction

  // Each source gives a record with the given chance
  function automatic ring_fault_t random_records(int percent);
    ring_fault_t records;
    records = '0;
    for (int s = 0; s < Sources; s++) begin
      if ($urandom_range(99) < percent) begin
        records = add_record(records, s, cause_of(s));
      end
    end
    return records;
  endfunction

  function automatic ring_fault_t every_source();
    return random_records(100);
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

  function automatic int staged();
    int count;
    count = 0;
    for (int r = 0; r < NumRings; r++) begin
      count += stage_q[r].size();
    end
    return count;
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while ((model_q.size() > 0 || staged() > 0) && guard < 4 * (Capacity + 4 * StageCapacity)) begin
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
    int source[9];
    source = '{
        0,
        SourceDeadline,
        SourceDeadline,
        SourceFailed,
        SourceDown,
        SourceSync,
        SourceAnswer,
        SourceDeadline,
        SourceAnswer
    };
    for (int r = 0; r < NumRings; r++) begin
      for (int c = 1; c <= 8; c++) begin
        records = '0;
        records[r] =
            add_record('0, (c == 7 && r % 2 == 1) ? SourceAnswer : source[c], fault_cause_e'(c));
        step(records, 1'b0, 1'b0, '0, '0);
        quiet($urandom_range(1, 3));
        read_reg(AdrFaultHead);
      end
    end
    read_reg(AdrFaultHead);
    read_reg(AdrFaultOverflow);
    quiet(1);
  endtask

  // Records of one ring that meet in one cycle: a node failure with another
  // tag's timeout, a partial broadcast after the failure by cause, two
  // records of one cause, and all five sources. None may be lost.
  task automatic test_meet_one_ring();
    ring_fault_t [NumRings-1:0] records;
    for (int r = 0; r < NumRings; r++) begin
      records = '0;
      records[r] = add_record(records[r], SourceDeadline, FaultTimeout);
      records[r] = add_record(records[r], SourceFailed, FaultNodeFailed);
      step(records, 1'b0, 1'b0, '0, '0);

      records = '0;
      records[r] = add_record(records[r], SourceDeadline, FaultPartial);
      records[r] = add_record(records[r], SourceFailed, FaultNodeFailed);
      records[r] = add_record(records[r], SourceAnswer, FaultNoRecord);
      step(records, 1'b0, 1'b0, '0, '0);

      records = '0;
      records[r] = add_record(records[r], SourceAnswer, FaultPartial);
      records[r] = add_record(records[r], SourceDeadline, FaultPartial);
      step(records, 1'b0, 1'b0, '0, '0);

      records = '0;
      records[r] = every_source();
      step(records, 1'b0, 1'b0, '0, '0);
      quiet(12);
      read_reg(AdrFaultOverflow);
      drain();
    end
    read_reg(AdrIrqStatus);
    write_reg(AdrIrqStatus, 32'h300);
  endtask

  // Five records on every ring in one cycle, then again with a read of
  // FAULT_HEAD in each cycle the records move
  task automatic test_meet_all_rings();
    ring_fault_t [NumRings-1:0] records;
    for (int k = 0; k < 2; k++) begin
      for (int r = 0; r < NumRings; r++) begin
        records[r] = every_source();
      end
      step(records, 1'b0, 1'b0, '0, '0);
      for (int i = 0; i < 8; i++) begin
        step('0, k == 1, 1'b0, AdrFaultHead, '0);
      end
      read_reg(AdrFaultOverflow);
      drain();
      read_reg(AdrFaultOverflow);
    end
  endtask

  // Staging queue of one ring overrun with the FIFO far from full, then on
  // all four rings
  task automatic test_staging_full();
    ring_fault_t [NumRings-1:0] records;
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);
    read_reg(AdrIrqStatus);
    for (int r = 0; r < NumRings; r++) begin
      for (int k = 0; k < 4; k++) begin
        records = '0;
        records[r] = every_source();
        step(records, 1'b0, 1'b0, '0, '0);
      end
      quiet(3);
      read_reg(AdrIrqStatus);
      read_reg(AdrFaultOverflow);
      write_reg(AdrIrqStatus, 32'h300);
      drain();
    end
    for (int k = 0; k < 3; k++) begin
      for (int r = 0; r < NumRings; r++) begin
        records[r] = every_source();
      end
      step(records, 1'b1, 1'b0, AdrFaultHead, '0);
    end
    quiet(3);
    read_reg(AdrIrqStatus);
    read_reg(AdrFaultOverflow);
    drain();
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);
    read_reg(AdrIrqStatus);
  endtask

  // Full FIFO, records refused as they move, interrupt causes under the mask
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
    records[2] = random_records(0);
    records[2] = add_record(records[2], SourceFailed, FaultNodeFailed);
    step(records, 1'b0, 1'b0, '0, '0);
    quiet(5);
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
        records[r] = random_records(40);
        records[r] = add_record(records[r], SourceDeadline, FaultTimeout);
      end
      step(records, 1'b0, 1'b0, '0, '0);
    end
    quiet(12);
    if (irq !== 1'b1) begin
      fail("irq_o low with the overflow cause set and enabled");
    end
    read_reg(AdrIrqStatus);
    read_reg(AdrFaultOverflow);
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);

    // A record that finds the FIFO full sets only the overflow cause
    records = '0;
    records[1] = add_record('0, SourceSync, FaultSyncLost);
    step(records, 1'b0, 1'b0, '0, '0);
    quiet(4);
    read_reg(AdrIrqStatus);

    // A read in the cycle a record moves makes no room for it, and a read
    // in the cycle before does
    step(records, 1'b0, 1'b0, '0, '0);
    read_reg(AdrFaultHead);
    quiet(2);
    step(records, 1'b1, 1'b0, AdrFaultHead, '0);
    quiet(2);
    read_reg(AdrFaultOverflow);
    write_reg(AdrIrqMask, 32'h0);
    drain();
    write_reg(AdrIrqStatus, 32'h300);
    quiet(3);
    read_reg(AdrIrqStatus);
  endtask

  // The counter saturates, and a read amid losses restarts it
  task automatic test_saturation();
    ring_fault_t [NumRings-1:0] records;
    for (int r = 0; r < NumRings; r++) begin
      records[r] = every_source();
    end
    for (int k = 0; k < 3600; k++) begin
      step(records, 1'b0, 1'b0, '0, '0);
    end
    read_reg(AdrFaultOverflow);
    read_reg(AdrFaultOverflow);
    step(records, 1'b1, 1'b0, AdrFaultOverflow, '0);
    read_reg(AdrFaultOverflow);
    drain();
    read_reg(AdrFaultOverflow);
  endtask

  // A record lost in the cycle before a read of FAULT_OVERFLOW, in it or after
  // it is counted once, in the value read or in the next read
  task automatic test_read_edge();
    ring_fault_t [NumRings-1:0] records;
    ring_fault_t [NumRings-1:0] one;
    int                         total;

    // A full FIFO refuses every later record as it moves
    drain();
    for (int k = 0; k < Capacity / NumRings; k++) begin
      for (int r = 0; r < NumRings; r++) begin
        records[r] = add_record('0, SourceDeadline, FaultTimeout);
      end
      step(records, 1'b0, 1'b0, '0, '0);
    end
    quiet(4);
    read_reg(AdrFaultOverflow);
    quiet(2);

    one    = '0;
    one[1] = add_record('0, SourceSync, FaultSyncLost);
    for (int offset = -1; offset <= 1; offset++) begin
      loss_cycle.delete();
      read_cycle.delete();
      read_value.delete();

      // The record is offered in step offset + 1 and lost in the next
      for (int i = 0; i < 3; i++) begin
        step((i == offset + 1) ? one : '0, i == 2, 1'b0, (i == 2) ? AdrFaultOverflow : '0, '0);
      end
      quiet(4);
      read_reg(AdrFaultOverflow);
      quiet(1);

      if (loss_cycle.size() != 1 || read_cycle.size() != 2 ||
          loss_cycle[0] - read_cycle[0] != offset) begin
        fail($sformatf(
             "%0d records lost and %0d FAULT_OVERFLOW reads, expected one loss %0d cycles from a read",
             loss_cycle.size(),
             read_cycle.size(),
             offset
             ));
      end else begin
        total = read_value[0] + read_value[1];
        if (total != 1) begin
          fail($sformatf(
               "record lost %0d cycles from a FAULT_OVERFLOW read counted %0d times (%0d, then %0d)",
               offset,
               total,
               read_value[0],
               read_value[1]
               ));
        end
      end
    end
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
            rate = 5;
            read_rate = 60;
          end
          2: begin
            rate = 15;
            read_rate = 30;
          end
          default: begin
            burst_left = $urandom_range(2, 16);
            rate = 60;
            read_rate = 5;
          end
        endcase
      end
      burst_left--;

      for (int r = 0; r < NumRings; r++) begin
        records[r] = random_records(rate);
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
          records[r] = random_records(50);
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
    test_meet_one_ring();
    $display("INFO    records meeting on one ring checked");
    test_meet_all_rings();
    $display("INFO    records meeting on all rings checked");
    test_staging_full();
    $display("INFO    full staging queues checked");
    test_full_and_irq();
    $display("INFO    full FIFO and interrupt causes checked");
    test_saturation();
    $display("INFO    overflow saturation checked");
    test_read_edge();
    $display("INFO    records lost beside an overflow read checked");
    test_random(RandomCycles);
    $display("INFO    random traffic checked");

    $display("INFO    %0d written, %0d refused (%0d beside a read), %0d lost in staging",
             stat_written, stat_refused, stat_read_refused, stat_stage_lost);
    $display("INFO    %0d pops, %0d head reads", stat_pops, stat_head_reads);
    $display("INFO    %0d cycles FIFO full, %0d ring cycles staging full, %0d saturated",
             stat_full, stat_stage_full, stat_saturated);
    $display(
        "INFO    %0d ring cycles with records meeting, %0d with five, %0d cycles on four rings",
        stat_meet, stat_five, stat_four);
    if (stat_refused == 0 || stat_stage_lost == 0 || stat_read_refused == 0 || stat_full < 10 ||
        stat_stage_full < 10 || stat_meet < 100 || stat_five < 10 || stat_four < 10 ||
        stat_saturated == 0 || stat_pops < 1000) begin
      fail("the test missed a case it must reach");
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

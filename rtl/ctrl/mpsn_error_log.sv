// =============================================================================
// mpsn_error_log.sv : fault-record FIFO and overflow counter
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_error_log
  import mpsn_pkg::*;
  import mpsn_fault_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ring_fault_t [ NumRings-1:0] fault_i,
    input  logic                        pop_i,
    output word_t                       head_o,
    input  logic                        overflow_read_i,
    output logic        [OverflowW-1:0] overflow_o,
    output logic                        written_o,
    output logic                        lost_o
);

  localparam logic [FaultLevelW-1:0] Depth = FaultLevelW'(FaultDepth);
  localparam logic [OverflowW-1:0] OverflowMax = '1;

  // ===========================================================================
  // Merge
  // ===========================================================================

  // Every record of a cycle that fits is written, in ring order, so a burst
  // on all four rings is lost only once the FIFO is full.
  logic [FaultLevelW-1:0]                level_q;
  logic [  FaultPtrW-1:0]                wr_ptr_q;
  logic [  FaultPtrW-1:0]                rd_ptr_q;
  logic [FaultLevelW-1:0]                room;
  logic [   NumRings-1:0]                offered;
  logic [   NumRings-1:0]                accept;
  logic [   NumRings-1:0][FaultPtrW-1:0] slot;
  logic [FaultLevelW-1:0]                written;
  logic [      LostW-1:0]                dropped;
  logic [      LostW-1:0]                refused;
  logic [      LostW-1:0]                lost;

  assign room = Depth - level_q;

  always_comb begin
    logic [FaultLevelW-1:0] preceding;
    preceding = '0;
    written   = '0;
    dropped   = '0;
    refused   = '0;
    for (int r = 0; r < NumRings; r++) begin
      offered[r] = fault_i[r].valid;
      accept[r]  = offered[r] && (preceding < room);
      slot[r]    = wr_ptr_q + preceding[FaultPtrW-1:0];
      preceding  = preceding + FaultLevelW'(offered[r]);
      written    = written + FaultLevelW'(accept[r]);
      dropped    = dropped + LostW'(fault_i[r].dropped);
      refused    = refused + LostW'(offered[r] && !accept[r]);
    end
  end

  assign lost = dropped + refused;

  // ===========================================================================
  // Storage
  // ===========================================================================

  fault_entry_t [FaultDepth-1:0] entry_q;
  logic                          pop;

  assign pop = pop_i && (level_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int e = 0; e < FaultDepth; e++) begin
        for (int r = 0; r < NumRings; r++) begin
          if (accept[r] && (slot[r] == FaultPtrW'(e))) begin
            entry_q[e].ring <= ring_t'(r);
            entry_q[e].rec  <= fault_i[r].rec;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      level_q  <= level_q + written - FaultLevelW'(pop);
      wr_ptr_q <= wr_ptr_q + written[FaultPtrW-1:0];
      rd_ptr_q <= rd_ptr_q + FaultPtrW'(pop);
    end
  end

  // ===========================================================================
  // Head register image
  // ===========================================================================

  fault_entry_t head;

  assign head = entry_q[rd_ptr_q];

  always_comb begin
    head_o = '0;
    if (level_q != '0) begin
      head_o[31]    = 1'b1;
      head_o[25:24] = head.ring;
      head_o[21:16] = head.rec.node;
      head_o[11:8]  = head.rec.tag;
      head_o[3:0]   = head.rec.cause;
    end
  end

  // ===========================================================================
  // Overflow counter and interrupt causes
  // ===========================================================================

  // A read restarts the count with the records lost in its own cycle
  logic [OverflowW-1:0] overflow_q;
  logic [  OverflowW:0] overflow_sum;
  logic                 written_q;
  logic                 lost_q;

  assign overflow_sum = {1'b0, overflow_q} + (OverflowW + 1)'(lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
      written_q  <= 1'b0;
      lost_q     <= 1'b0;
    end else begin
      if (overflow_read_i) begin
        overflow_q <= OverflowW'(lost);
      end else if (overflow_sum[OverflowW]) begin
        overflow_q <= OverflowMax;
      end else begin
        overflow_q <= overflow_sum[OverflowW-1:0];
      end
      written_q <= written != '0;
      lost_q    <= lost != '0;
    end
  end

  assign overflow_o = overflow_q;
  assign written_o  = written_q;
  assign lost_o     = lost_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [LostW-1:0] offered_count;
  logic [FaultPtrW-1:0] pointer_gap;

  assign pointer_gap = wr_ptr_q - rd_ptr_q;

  always_comb begin
    offered_count = '0;
    for (int r = 0; r < NumRings; r++) begin
      offered_count = offered_count + LostW'(offered[r]) + LostW'(fault_i[r].dropped);
    end
  end

  `MPSN_ASSERT(LevelInRange, level_q <= Depth, clk_i, rst_ni)
  `MPSN_ASSERT(PointersMatchLevel, pointer_gap == level_q[FaultPtrW-1:0], clk_i, rst_ni)
  `MPSN_ASSERT(NoPushWhenFull, level_q == Depth |-> accept == '0, clk_i, rst_ni)
  `MPSN_ASSERT(PushWithinRoom, level_q + written <= Depth, clk_i, rst_ni)
  `MPSN_ASSERT(NoPopWhenEmpty, level_q == '0 |-> !pop, clk_i, rst_ni)
  `MPSN_ASSERT(WrittenOrCounted, offered_count == LostW'(written) + lost, clk_i, rst_ni)
  `MPSN_ASSERT(RefusedOnlyWhenFull, refused != '0 |-> level_q + written == Depth, clk_i, rst_ni)
  `MPSN_ASSERT(AcceptInRingOrder, (accept & ~offered) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(
      OverflowCounts,
      !overflow_read_i && (overflow_sum <= (OverflowW + 1)'(OverflowMax)) |=> overflow_q == $past
      (overflow_sum[OverflowW-1:0]), clk_i, rst_ni)

  for (genvar r = 0; r < NumRings; r++) begin : g_ring_checks
    `MPSN_ASSERT(DroppedOnlyWithRecord, fault_i[r].dropped != '0 |-> fault_i[r].valid, clk_i,
                 rst_ni)
    `MPSN_ASSERT(CauseNamed,
                 fault_i[r].valid |-> fault_i[r].rec.cause inside {[FaultTimeout : FaultBridge]},
                 clk_i, rst_ni)
  end
  `MPSN_ASSERT_KNOWN(FaultValidKnown, offered, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(PopKnown, pop_i, clk_i, rst_ni)

endmodule

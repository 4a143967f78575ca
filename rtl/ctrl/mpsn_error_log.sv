// =============================================================================
// mpsn_error_log.sv : fault-record staging queues, FIFO and overflow count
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
  localparam logic [StageLevelW-1:0] StageFull = StageLevelW'(StageDepth);
  localparam logic [OverflowW-1:0] OverflowMax = '1;

  // ===========================================================================
  // Staging queues
  // ===========================================================================

  logic       [NumRings-1:0]                   move;
  fault_rec_t [NumRings-1:0]                   move_rec;
  logic       [NumRings-1:0][FaultSources-1:0] enter;
  logic       [NumRings-1:0][     SourceW-1:0] stage_lost;

  for (genvar r = 0; r < NumRings; r++) begin : g_stage
    logic       [ StageLevelW-1:0]                stage_level_q;
    logic       [   StagePtrW-1:0]                stage_wr_q;
    logic       [   StagePtrW-1:0]                stage_rd_q;
    fault_rec_t [  StageDepth-1:0]                stage_q;
    logic       [FaultSources-1:0][StagePtrW-1:0] rank;
    logic       [ StageLevelW-1:0]                stage_room;
    logic       [     SourceW-1:0]                entered;
    logic       [     SourceW-1:0]                offered;

    // Place of each record among those of its cycle, by cause and then by
    // source. The place is unique, so the slots written never collide.
    always_comb begin
      for (int s = 0; s < FaultSources; s++) begin
        rank[s] = '0;
        for (int t = 0; t < FaultSources; t++) begin
          if (t != s && fault_i[r].valid[t]) begin
            if ((t < s) ? (fault_i[r].rec[t].cause <= fault_i[r].rec[s].cause)
                        : (fault_i[r].rec[t].cause < fault_i[r].rec[s].cause)) begin
              rank[s] = rank[s] + 1'b1;
            end
          end
        end
      end
    end

    // The oldest record leaves every cycle, and its place is free for the
    // records that arrive in the same cycle
    assign move[r]     = stage_level_q != '0;
    assign move_rec[r] = stage_q[stage_rd_q];
    assign stage_room  = StageFull - stage_level_q + StageLevelW'(move[r]);

    always_comb begin
      entered       = '0;
      offered       = '0;
      stage_lost[r] = '0;
      for (int s = 0; s < FaultSources; s++) begin
        enter[r][s]   = fault_i[r].valid[s] && (StageLevelW'(rank[s]) < stage_room);
        entered       = entered + SourceW'(enter[r][s]);
        offered       = offered + SourceW'(fault_i[r].valid[s]);
        stage_lost[r] = stage_lost[r] + SourceW'(fault_i[r].valid[s] && !enter[r][s]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        for (int e = 0; e < StageDepth; e++) begin
          for (int s = 0; s < FaultSources; s++) begin
            if (enter[r][s] && (stage_wr_q + rank[s] == StagePtrW'(e))) begin
              stage_q[e] <= fault_i[r].rec[s];
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_level_q <= '0;
        stage_wr_q <= '0;
        stage_rd_q <= '0;
      end else begin
        stage_level_q <= stage_level_q - StageLevelW'(move[r]) + StageLevelW'(entered);
        stage_wr_q <= stage_wr_q + entered;
        stage_rd_q <= stage_rd_q + StagePtrW'(move[r]);
      end
    end

    // Staging checks
    logic [StagePtrW-1:0] stage_gap;

    assign stage_gap = stage_wr_q - stage_rd_q;

    `MPSN_ASSERT(a_stage_level_in_range, stage_level_q <= StageFull, clk_i, rst_ni)
    `MPSN_ASSERT(a_stage_pointers_match_level, stage_gap == stage_level_q[StagePtrW-1:0], clk_i, rst_ni)
    `MPSN_ASSERT(a_stage_every_record_counted, offered == entered + stage_lost[r], clk_i, rst_ni)
    `MPSN_ASSERT(a_stage_lost_only_when_full,
                 stage_lost[r] != '0 |-> stage_level_q - StageLevelW'(move[r]) + StageLevelW'(entered)
                 == StageFull,
                 clk_i, rst_ni)
`ifndef SYNTHESIS
    logic [StagePtrW-1:0] check_rd_q;
    logic                 check_move_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_rd_q   <= '0;
        check_move_q <= 1'b0;
      end else begin
        check_rd_q   <= stage_rd_q;
        check_move_q <= stage_level_q != '0;
      end
    end

    `MPSN_ASSERT(a_stage_one_move_per_cycle, stage_rd_q == check_rd_q + StagePtrW'(check_move_q), clk_i,
                 rst_ni)
`endif
    `MPSN_ASSERT(a_stage_moves_when_held, stage_level_q != '0 |-> move[r], clk_i, rst_ni)

    for (genvar s = 0; s < FaultSources; s++) begin : g_source
      `MPSN_ASSERT(
          a_cause_named,
          fault_i[r].valid[s] |-> fault_i[r].rec[s].cause inside {[FaultTimeout : FaultBridge]},
          clk_i, rst_ni)
      for (genvar t = 0; t < FaultSources; t++) begin : g_pair
        if (s != t) begin : g_other
          `MPSN_ASSERT(a_order_kept,
                       fault_i[r].valid[s] && fault_i[r].valid[t] &&
                       (fault_i[r].rec[s].cause < fault_i[r].rec[t].cause) |->
                       rank[s] < rank[t],
                       clk_i, rst_ni)
          `MPSN_ASSERT(a_places_distinct,
                       fault_i[r].valid[s] && fault_i[r].valid[t] |-> rank[s] != rank[t], clk_i,
                       rst_ni)
          `MPSN_ASSERT(a_lost_after_entered,
                       enter[r][s] && fault_i[r].valid[t] && (rank[t] < rank[s]) |-> enter[r][t],
                       clk_i, rst_ni)
        end
      end
    end
    `MPSN_ASSERT_KNOWN(a_source_valid_known, fault_i[r].valid, clk_i, rst_ni)
  end

  // ===========================================================================
  // Merge
  // ===========================================================================

  // The moving records are written in ring order. A pop of the same cycle
  // frees no place for them, so the head path stays off the write path.
  logic [FaultLevelW-1:0]                level_q;
  logic [  FaultPtrW-1:0]                wr_ptr_q;
  logic [  FaultPtrW-1:0]                rd_ptr_q;
  logic [FaultLevelW-1:0]                room;
  logic [   NumRings-1:0]                accept;
  logic [   NumRings-1:0][FaultPtrW-1:0] slot;
  logic [FaultLevelW-1:0]                written;
  logic [      LostW-1:0]                staged_lost;
  logic [      LostW-1:0]                refused;
  logic [      LostW-1:0]                lost;

  assign room = Depth - level_q;

  always_comb begin
    logic [FaultLevelW-1:0] preceding;
    preceding   = '0;
    written     = '0;
    staged_lost = '0;
    refused     = '0;
    for (int r = 0; r < NumRings; r++) begin
      accept[r]   = move[r] && (preceding < room);
      slot[r]     = wr_ptr_q + preceding[FaultPtrW-1:0];
      preceding   = preceding + FaultLevelW'(move[r]);
      written     = written + FaultLevelW'(accept[r]);
      staged_lost = staged_lost + LostW'(stage_lost[r]);
      refused     = refused + LostW'(move[r] && !accept[r]);
    end
  end

  assign lost = staged_lost + refused;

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
            entry_q[e].rec  <= move_rec[r];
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

  // The loss of each cycle is registered before the counter adds it, to keep
  // the staging decision and the sum over the rings out of the counter's add
  // and saturation. A read restarts the count with the registered loss, and
  // the loss of the read's own cycle is added in the cycle after it.
  logic [OverflowW-1:0] overflow_q;
  logic [  OverflowW:0] overflow_sum;
  logic [    LostW-1:0] lost_q;
  logic                 written_q;

  assign overflow_sum = {1'b0, overflow_q} + (OverflowW + 1)'(lost_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
      lost_q     <= '0;
      written_q  <= 1'b0;
    end else begin
      if (overflow_read_i) begin
        overflow_q <= OverflowW'(lost_q);
      end else if (overflow_sum[OverflowW]) begin
        overflow_q <= OverflowMax;
      end else begin
        overflow_q <= overflow_sum[OverflowW-1:0];
      end
      lost_q    <= lost;
      written_q <= written != '0;
    end
  end

  assign overflow_o = overflow_q;
  assign written_o  = written_q;
  assign lost_o     = lost_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [    LostW-1:0] moved;
  logic [FaultPtrW-1:0] pointer_gap;

  assign pointer_gap = wr_ptr_q - rd_ptr_q;

  always_comb begin
    moved = '0;
    for (int r = 0; r < NumRings; r++) begin
      moved = moved + LostW'(move[r]);
    end
  end

  `MPSN_ASSERT(a_level_in_range, level_q <= Depth, clk_i, rst_ni)
  `MPSN_ASSERT(a_pointers_match_level, pointer_gap == level_q[FaultPtrW-1:0], clk_i, rst_ni)
  `MPSN_ASSERT(a_no_push_when_full, level_q == Depth |-> accept == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_push_within_room, level_q + written <= Depth, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_pop_when_empty, level_q == '0 |-> !pop, clk_i, rst_ni)
  `MPSN_ASSERT(a_moved_written_or_counted, moved == LostW'(written) + refused, clk_i, rst_ni)
  `MPSN_ASSERT(a_refused_only_when_full, refused != '0 |-> level_q + written == Depth, clk_i, rst_ni)
  `MPSN_ASSERT(a_accept_only_moved, (accept & ~move) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_overflow_counts,
      !overflow_read_i && (overflow_sum <= (OverflowW + 1)'(OverflowMax)) |=> overflow_q == $past
      (overflow_sum[OverflowW-1:0]), clk_i, rst_ni)
  `MPSN_ASSERT(a_read_restarts_count, overflow_read_i |=> overflow_q == OverflowW'($past(lost_q)),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_loss_raises_cause, lost != '0 |=> lost_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)

endmodule

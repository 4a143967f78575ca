// =============================================================================
// mpsn_csr.sv : controller registers, counters and interrupt
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_csr
  import mpsn_pkg::*;
  import mpsn_host_pkg::*;
#(
    parameter bit TapPresent   = 1'b0,
    parameter bit SeqPresent   = 1'b0,
    parameter bit BcastPresent = 1'b1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  csr_index_t                                csr_addr_i,
    input  logic                                      csr_write_i,
    input  word_t                                     csr_wdata_i,
    input  logic                                      csr_read_i,
    output word_t                                     csr_rdata_o,
    input  ring_status_t [NumRings-1:0]               ring_status_i,
    input  ring_events_t [NumRings-1:0]               ring_events_i,
    output ring_cfg_t    [NumRings-1:0]               ring_cfg_o,
    output logic         [NumRings-1:0]               resync_o,
    output logic         [NumRings-1:0][NumNodes-1:0] failed_clear_o,
    output logic         [TickDivW-1:0]               tick_div_o,
    output logic                                      irq_o,
    input  word_t                                     seq_rdata_i = '0,
    input  logic                                      seq_done_i = 1'b0,
    output logic                                      fault_pop_o,
    input  word_t                                     fault_head_i = '0,
    output logic                                      lost_read_o,
    input  counter_t                                  lost_count_i = '0,
    input  logic                                      record_irq_i = 1'b0,
    input  logic                                      lost_irq_i = 1'b0
);

  localparam int unsigned HalfNodes = NumNodes / 2;
  localparam logic [NodeCountW-1:0] NodesMax = NodeCountW'(NumNodes);

  // The sequencer decodes its own registers from word index 0x100 up
  localparam csr_index_t SeqRegBase = 10'h100;

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic       [   TimeW-1:0]                 attempt_time_q;
  logic       [         3:0]                 retry_limit_q;
  logic       [   TimeW-1:0]                 quarantine_time_q;
  logic       [         3:0]                 fail_limit_q;
  logic       [         3:0]                 rmw_limit_q;
  logic       [TickDivW-1:0]                 tick_div_q;
  logic       [         4:0]                 idle_min_q;
  logic       [         7:0]                 flush_len_q;
  logic       [         3:0]                 alpha_q;
  logic       [         3:0]                 delta_q;
  logic       [   TimeW-1:0]                 down_time_q;
  logic       [NumRings-1:0][NodeCountW-1:0] node_count_q;
  irq_cause_t                                irq_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_time_q    <= AttemptTimeDefault;
      retry_limit_q     <= RetryLimitDefault;
      quarantine_time_q <= QuarantineDefault;
      fail_limit_q      <= FailLimitDefault;
      rmw_limit_q       <= RmwLimitDefault;
      tick_div_q        <= TickDivDefault;
      idle_min_q        <= IdleMinDefault;
      flush_len_q       <= FlushLenDefault;
      alpha_q           <= AlphaDefault;
      delta_q           <= DeltaDefault;
      down_time_q       <= DownTimeDefault;
      node_count_q      <= {NumRings{NodeCountDefault}};
      irq_mask_q        <= '0;
    end else if (csr_write_i) begin
      case (csr_addr_i)
        RegAttemptTime:    attempt_time_q <= csr_wdata_i[TimeW-1:0];
        RegRetryLimit:     retry_limit_q <= csr_wdata_i[3:0];
        RegQuarantineTime: quarantine_time_q <= csr_wdata_i[TimeW-1:0];
        RegFailLimit:      fail_limit_q <= csr_wdata_i[3:0];
        RegRmwLimit:       rmw_limit_q <= csr_wdata_i[3:0];
        RegTickDiv:        tick_div_q <= csr_wdata_i[TickDivW-1:0];
        RegIdleMin:        idle_min_q <= csr_wdata_i[4:0];
        RegFlushLen:       flush_len_q <= csr_wdata_i[7:0];
        RegDelin: begin
          alpha_q <= csr_wdata_i[3:0];
          delta_q <= csr_wdata_i[11:8];
        end
        RegDownTime:       down_time_q <= csr_wdata_i[TimeW-1:0];
        RegNodeCount:      node_count_q <= csr_wdata_i;
        RegIrqMask:        irq_mask_q <= csr_wdata_i[IrqW-1:0];
        default:           ;
      endcase
    end
  end

  // ===========================================================================
  // Ring control pulses
  // ===========================================================================

  logic [NumRings-1:0]               resync_q;
  logic [NumRings-1:0][NumNodes-1:0] failed_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q       <= '0;
      failed_clear_q <= '0;
    end else begin
      resync_q       <= '0;
      failed_clear_q <= '0;
      if (csr_write_i && (csr_addr_i == RegRingCtrl)) begin
        resync_q <= csr_wdata_i[NumRings-1:0];
      end
      if (csr_write_i && (csr_addr_i[CsrIndexW-1:3] == RegFailed[CsrIndexW-1:3])) begin
        if (csr_addr_i[0]) begin
          failed_clear_q[csr_addr_i[2:1]][NumNodes-1:HalfNodes] <= csr_wdata_i;
        end else begin
          failed_clear_q[csr_addr_i[2:1]][HalfNodes-1:0] <= csr_wdata_i;
        end
      end
    end
  end

  assign resync_o       = resync_q;
  assign failed_clear_o = failed_clear_q;

  // ===========================================================================
  // Ring configuration
  // ===========================================================================

  logic [3:0] rmw_limit;
  logic [3:0] alpha;
  logic [3:0] delta;

  assign rmw_limit  = (rmw_limit_q == '0) ? 4'd1 : rmw_limit_q;
  assign alpha      = (alpha_q == '0) ? 4'd1 : alpha_q;
  assign delta      = (delta_q == '0) ? 4'd1 : delta_q;
  assign tick_div_o = tick_div_q;

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      ring_cfg_o[r].attempt_time    = attempt_time_q;
      ring_cfg_o[r].retry_limit     = retry_limit_q;
      ring_cfg_o[r].quarantine_time = quarantine_time_q;
      ring_cfg_o[r].fail_limit      = fail_limit_q;
      ring_cfg_o[r].rmw_limit       = rmw_limit;
      ring_cfg_o[r].idle_min        = idle_min_q;
      ring_cfg_o[r].flush_len       = flush_len_q;
      ring_cfg_o[r].alpha           = alpha;
      ring_cfg_o[r].delta           = delta;
      ring_cfg_o[r].down_time       = down_time_q;

      // Node count outside 1 to 64 is clamped
      if (node_count_q[r] == '0) begin
        ring_cfg_o[r].node_count = CountW'(1);
      end else if (node_count_q[r] > NodesMax) begin
        ring_cfg_o[r].node_count = CountW'(NumNodes);
      end else begin
        ring_cfg_o[r].node_count = node_count_q[r][CountW-1:0];
      end
    end
  end

  // ===========================================================================
  // Ring counters
  // ===========================================================================

  logic     [NumRings-1:0][NumCounters-1:0] event_vec;
  logic     [NumRings-1:0][NumCounters-1:0] count_clear;
  counter_t [NumRings-1:0][NumCounters-1:0] count_q;
  logic                                     count_read;

  assign count_read = csr_read_i && (csr_addr_i[CsrIndexW-1:5] == RegCount[CsrIndexW-1:5]);

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      event_vec[r][0] = ring_events_i[r].hec_bad;
      event_vec[r][1] = ring_events_i[r].crc_bad;
      event_vec[r][2] = ring_events_i[r].stale;
      event_vec[r][3] = ring_events_i[r].duplicate;
      event_vec[r][4] = ring_events_i[r].unserved;
      event_vec[r][5] = ring_events_i[r].retransmit;
      event_vec[r][6] = ring_events_i[r].phase_timeout;
      event_vec[r][7] = ring_events_i[r].sync_lost;
      for (int k = 0; k < NumCounters; k++) begin
        count_clear[r][k] = count_read && (csr_addr_i[4:3] == r[1:0]) && (csr_addr_i[2:0] == k[2:0]);
      end
    end
  end

  // A read clears its counter and keeps an event of the same cycle, so no
  // event is lost or counted twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        for (int k = 0; k < NumCounters; k++) begin
          if (count_clear[r][k]) begin
            count_q[r][k] <= counter_t'(event_vec[r][k]);
          end else if (event_vec[r][k] && (count_q[r][k] != '1)) begin
            count_q[r][k] <= count_q[r][k] + 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic       [NumRings-1:0]               down_seen_q;
  logic       [NumRings-1:0][NumNodes-1:0] failed_seen_q;
  irq_cause_t                              irq_set;
  irq_cause_t                              irq_status_q;
  irq_cause_t                              irq_clear;
  logic                                    irq_q;

  always_comb begin
    irq_set = '0;
    for (int r = 0; r < NumRings; r++) begin
      irq_set.ring_down[r]   = ring_status_i[r].down && !down_seen_q[r];
      irq_set.node_failed[r] = |(ring_status_i[r].failed & ~failed_seen_q[r]);
    end
    irq_set.seq_done       = SeqPresent && seq_done_i;
    irq_set.fault_record   = record_irq_i;
    irq_set.fault_overflow = lost_irq_i;
  end

  assign irq_clear = (csr_write_i && (csr_addr_i == RegIrqStatus)) ? csr_wdata_i[IrqW-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_seen_q   <= '0;
      failed_seen_q <= '0;
      irq_status_q  <= '0;
      irq_q         <= 1'b0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        down_seen_q[r]   <= ring_status_i[r].down;
        failed_seen_q[r] <= ring_status_i[r].failed;
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_mask_q);
    end
  end

  assign irq_o       = irq_q;

  // ===========================================================================
  // Fault log reads
  // ===========================================================================

  assign fault_pop_o = csr_read_i && (csr_addr_i == RegFaultHead);
  assign lost_read_o = csr_read_i && (csr_addr_i == RegFaultOverflow);

  // ===========================================================================
  // Read data
  // ===========================================================================

  ring_t ring_sel;
  logic  upper;

  assign ring_sel = csr_addr_i[2:1];
  assign upper    = csr_addr_i[0];

  always_comb begin
    csr_rdata_o = '0;
    if (csr_addr_i >= SeqRegBase) begin
      csr_rdata_o = SeqPresent ? seq_rdata_i : '0;
    end else if (csr_addr_i[CsrIndexW-1:2] == RegRingStatus[CsrIndexW-1:2]) begin
      csr_rdata_o[1:0]  = ring_status_i[csr_addr_i[1:0]].delin;
      csr_rdata_o[4]    = ring_status_i[csr_addr_i[1:0]].down;
      csr_rdata_o[5]    = ring_status_i[csr_addr_i[1:0]].resync;
      csr_rdata_o[12:8] = ring_status_i[csr_addr_i[1:0]].tags_in_use;
    end else if (csr_addr_i[CsrIndexW-1:3] == RegFailed[CsrIndexW-1:3]) begin
      csr_rdata_o = upper ? ring_status_i[ring_sel].failed[NumNodes-1:HalfNodes]
                          : ring_status_i[ring_sel].failed[HalfNodes-1:0];
    end else if (csr_addr_i[CsrIndexW-1:3] == RegReserved[CsrIndexW-1:3]) begin
      csr_rdata_o = upper ? ring_status_i[ring_sel].reserved[NumNodes-1:HalfNodes]
                          : ring_status_i[ring_sel].reserved[HalfNodes-1:0];
    end else if (csr_addr_i[CsrIndexW-1:3] == RegBcastMap[CsrIndexW-1:3]) begin
      csr_rdata_o = upper ? ring_status_i[ring_sel].bcast_map[NumNodes-1:HalfNodes]
                          : ring_status_i[ring_sel].bcast_map[HalfNodes-1:0];
    end else if (csr_addr_i[CsrIndexW-1:5] == RegCount[CsrIndexW-1:5]) begin
      csr_rdata_o[CounterW-1:0] = count_q[csr_addr_i[4:3]][csr_addr_i[2:0]];
    end else begin
      case (csr_addr_i)
        RegId:             csr_rdata_o = IdValue;
        RegBuild: begin
          csr_rdata_o[0]    = TapPresent;
          csr_rdata_o[1]    = SeqPresent;
          csr_rdata_o[2]    = BcastPresent;
          csr_rdata_o[7:4]  = 4'(NumRings);
          csr_rdata_o[15:8] = 8'(NumTags);
        end
        RegAttemptTime:    csr_rdata_o[TimeW-1:0] = attempt_time_q;
        RegRetryLimit:     csr_rdata_o[3:0] = retry_limit_q;
        RegQuarantineTime: csr_rdata_o[TimeW-1:0] = quarantine_time_q;
        RegFailLimit:      csr_rdata_o[3:0] = fail_limit_q;
        RegRmwLimit:       csr_rdata_o[3:0] = rmw_limit_q;
        RegTickDiv:        csr_rdata_o[TickDivW-1:0] = tick_div_q;
        RegIdleMin:        csr_rdata_o[4:0] = idle_min_q;
        RegFlushLen:       csr_rdata_o[7:0] = flush_len_q;
        RegDelin: begin
          csr_rdata_o[3:0]  = alpha_q;
          csr_rdata_o[11:8] = delta_q;
        end
        RegDownTime:       csr_rdata_o[TimeW-1:0] = down_time_q;
        RegNodeCount:      csr_rdata_o = node_count_q;
        RegIrqStatus:      csr_rdata_o[IrqW-1:0] = irq_status_q;
        RegIrqMask:        csr_rdata_o[IrqW-1:0] = irq_mask_q;
        RegFaultHead:      csr_rdata_o = fault_head_i;
        RegFaultOverflow:  csr_rdata_o[CounterW-1:0] = lost_count_i;
        default:           ;
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_no_read_and_write, !(csr_read_i && csr_write_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_irq_follows_status, irq_o == $past(|(irq_status_q & irq_mask_q)), clk_i, rst_ni)
  `MPSN_ASSERT(a_unbuilt_causes_clear, SeqPresent || !irq_status_q.seq_done, clk_i, rst_ni)
  `MPSN_ASSERT(a_fault_pop_on_read, fault_pop_o |-> !csr_write_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_clear_after_write,
               |failed_clear_o |-> $past
               (csr_write_i && (csr_addr_i[CsrIndexW-1:3] == RegFailed[CsrIndexW-1:3])), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_resync_after_write, |resync_o |-> $past(csr_write_i && (csr_addr_i == RegRingCtrl)),
               clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_access_known, {csr_read_i, csr_write_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_events_known, ring_events_i, clk_i, rst_ni)

endmodule

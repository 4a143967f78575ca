// =============================================================================
// mpsn_wlock_regs.sv : APB4 slave, registers and window operations
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_regs
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned AdcW        = 12
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic         [   ApbAddrW-1:0] paddr_i,
    input  logic                           psel_i,
    input  logic                           penable_i,
    input  logic                           pwrite_i,
    input  word_t                          pwdata_i,
    input  logic         [            3:0] pstrb_i,
    input  logic         [            2:0] pprot_i,
    output word_t                          prdata_o,
    output logic                           pready_o,
    output logic                           pslverr_o,
    output logic                           run_o,
    output logic         [      SlotW-1:0] slot_cycles_o,
    output logic         [   TimeoutW-1:0] adc_timeout_o,
    output profile_t     [NumProfiles-1:0] profiles_o,
    output logic                           host_valid_o,
    output host_op_t                       host_op_o,
    input  logic                           host_ready_i,
    input  logic                           host_done_i,
    input  word_t                          host_rdata_i,
    input  logic                           init_done_i,
    input  sched_count_t                   counts_i,
    input  logic                           hold_i,
    input  logic                           dac_waiting_i,
    output logic                           ev_clear_valid_o,
    output chan_t                          ev_clear_chan_o,
    output events_t                        ev_clear_bits_o,
    input  events_t                        events_i        [NumChannels],
    input  logic         [NumChannels-1:0] pending_i,
    input  logic         [NumChannels-1:0] locked_i,
    output logic         [NumChannels-1:0] irq_enable_o,
    output events_t                        irq_event_mask_o
);

  localparam int unsigned NumCounters = 7;
  localparam int unsigned HalfChannels = MaxChannels / 2;
  localparam int unsigned FrameW = SlotW + ChanW + 1;
  localparam int unsigned WindowShift = $clog2(WindowStride);
  localparam int unsigned ProfileShift = $clog2(ProfileStride);
  localparam int unsigned RegionShift = $clog2(NumProfiles * ProfileStride);
  localparam int unsigned WinSlotW = ApbAddrW - WindowShift;

  localparam logic [SlotW-1:0] SlotMin = SlotW'(MinSlotCycles);
  localparam logic [TimeoutW-1:0] TimeoutMax = '1;
  localparam logic [3:0] StrobeFull = 4'hF;
  localparam logic [WinSlotW-1:0] WinSlotBase = WindowBase[ApbAddrW-1:WindowShift];

  // Timeout limit after reset, F - 1 with F = NumChannels x 16
  localparam int unsigned FrameReset = NumChannels * MinSlotCycles;
  localparam logic [TimeoutW-1:0] LimitReset =
      (FrameReset - 1 > 32'(TimeoutMax)) ? TimeoutMax : TimeoutW'(FrameReset - 1);

  typedef enum logic [4:0] {
    SelNone       = 5'd0,
    SelId         = 5'd1,
    SelParams     = 5'd2,
    SelCtrl       = 5'd3,
    SelSlotCycles = 5'd4,
    SelAdcTimeout = 5'd5,
    SelStatus     = 5'd6,
    SelEventMask  = 5'd7,
    SelPendingLo  = 5'd8,
    SelPendingHi  = 5'd9,
    SelEnableLo   = 5'd10,
    SelEnableHi   = 5'd11,
    SelLockedLo   = 5'd12,
    SelLockedHi   = 5'd13,
    SelCounter    = 5'd14,
    SelProfile    = 5'd15,
    SelEvent      = 5'd16,
    SelWindow     = 5'd17
  } sel_e;

  // ===========================================================================
  // Profile fields
  // ===========================================================================

  function automatic word_t profile_read(profile_t prof, logic [ProfileShift-1:0] offset);
    word_t data;
    data = '0;
    case (offset)
      ProfGainP: begin
        data[15:0]  = prof.kp;
        data[20:16] = prof.kp_shift;
      end
      ProfGainI: begin
        data[15:0]  = prof.ki;
        data[20:16] = prof.ki_shift;
      end
      ProfDither: begin
        data[15:0]  = prof.amp;
        data[19:16] = prof.blank;
        data[22:20] = prof.k_log2;
        data[26:24] = prof.n_log2;
        data[31:28] = prof.err_shift;
      end
      ProfLock: begin
        data[15:0]  = prof.lock_thresh;
        data[23:16] = prof.lock_count;
      end
      ProfUnlock: begin
        data[15:0]  = prof.unlock_thresh;
        data[23:16] = prof.unlock_count;
      end
      ProfLoss: begin
        data[3:0]   = prof.loss_shift;
        data[15:8]  = prof.loss_count;
        data[23:16] = prof.rail_count;
      end
      ProfMotion: begin
        data[15:0]  = prof.slew;
        data[31:16] = prof.move_step;
      end
      ProfSweep: begin
        data[15:0]  = prof.sweep_step;
        data[31:16] = prof.min_peak;
      end
      ProfLimits: begin
        data[7:0]  = prof.reacq_limit;
        data[15:8] = prof.miss_limit;
      end
      default: ;
    endcase
    return data;
  endfunction

  function automatic profile_t profile_written(profile_t prof, logic [ProfileShift-1:0] offset,
                                               word_t data);
    profile_t next;
    next = prof;
    case (offset)
      ProfGainP: begin
        next.kp       = data[15:0];
        next.kp_shift = data[20:16];
      end
      ProfGainI: begin
        next.ki       = data[15:0];
        next.ki_shift = data[20:16];
      end
      ProfDither: begin
        next.amp       = data[15:0];
        next.blank     = data[19:16];
        next.k_log2    = data[22:20];
        next.n_log2    = data[26:24];
        next.err_shift = data[31:28];
      end
      ProfLock: begin
        next.lock_thresh = data[15:0];
        next.lock_count  = data[23:16];
      end
      ProfUnlock: begin
        next.unlock_thresh = data[15:0];
        next.unlock_count  = data[23:16];
      end
      ProfLoss: begin
        next.loss_shift = data[3:0];
        next.loss_count = data[15:8];
        next.rail_count = data[23:16];
      end
      ProfMotion: begin
        next.slew      = data[15:0];
        next.move_step = data[31:16];
      end
      ProfSweep: begin
        next.sweep_step = data[15:0];
        next.min_peak   = data[31:16];
      end
      ProfLimits: begin
        next.reacq_limit = data[7:0];
        next.miss_limit  = data[15:8];
      end
      default: ;
    endcase
    return next;
  endfunction

  // A write is refused when it would leave a profile that the engine can
  // not run: an accumulator too narrow for K x N, or a move or sweep that
  // never advances.
  function automatic logic profile_refused(logic [ProfileShift-1:0] offset, word_t data);
    logic refused;
    refused = 1'b0;
    case (offset)
      ProfDither: refused = (data[22:20] > 3'(MaxKLog2)) || (data[26:24] > 3'(MaxNLog2));
      ProfMotion: refused = (data[31:16] == '0);
      ProfSweep:  refused = (data[15:0] == '0);
      default:    ;
    endcase
    return refused;
  endfunction

  // ===========================================================================
  // Access decode
  // ===========================================================================

  localparam int unsigned DecodeBus = 0;
  localparam int unsigned DecodeHeld = 1;
  localparam int unsigned NumDecodes = 2;

  logic                                 run_q;
  logic                                 first_q;
  logic                                 after_reset_q;
  sel_e                                 sel_q;
  logic                                 error_q;
  logic                                 window_q;
  logic                                 write_q;
  logic  [  ApbAddrW-1:0]               addr_q;
  word_t                                wdata_q;
  logic                                 bus_write_q;
  logic  [           3:0]               bus_strobe_q;
  logic  [NumDecodes-1:0][ApbAddrW-1:0] decode_addr;
  word_t [NumDecodes-1:0]               decode_wdata;
  logic  [NumDecodes-1:0]               decode_write;
  logic  [NumDecodes-1:0][         3:0] decode_strobe;
  sel_e  [NumDecodes-1:0]               decode_sel;
  logic  [NumDecodes-1:0]               decode_error;

  // Decode of the bus, and of the bus held from the cycle before
  assign decode_addr[DecodeBus]    = paddr_i;
  assign decode_wdata[DecodeBus]   = pwdata_i;
  assign decode_write[DecodeBus]   = pwrite_i;
  assign decode_strobe[DecodeBus]  = pstrb_i;
  assign decode_addr[DecodeHeld]   = addr_q;
  assign decode_wdata[DecodeHeld]  = wdata_q;
  assign decode_write[DecodeHeld]  = bus_write_q;
  assign decode_strobe[DecodeHeld] = bus_strobe_q;

  for (genvar d = 0; d < NumDecodes; d++) begin : g_decode
    sel_e                    sel;
    logic                    read_only;
    logic                    run_guarded;
    logic                    aligned;
    logic     [ApbAddrW-1:0] word_addr;
    logic     [WinSlotW-1:0] win_slot;
    win_reg_e                win_reg;
    logic                    command_refused;
    logic                    profile_invalid;
    logic                    error;

    assign aligned   = (decode_addr[d][1:0] == 2'b00);
    assign word_addr = {decode_addr[d][ApbAddrW-1:2], 2'b00};
    assign win_slot  = decode_addr[d][ApbAddrW-1:WindowShift] - WinSlotBase;
    assign win_reg   = win_reg_e'(decode_addr[d][WindowShift-1:2]);

    always_comb begin
      sel         = SelNone;
      read_only   = 1'b0;
      run_guarded = 1'b0;
      if (decode_addr[d][ApbAddrW-1:RegionShift] == '0) begin
        case (word_addr)
          AddrId: begin
            sel       = SelId;
            read_only = 1'b1;
          end
          AddrParams: begin
            sel       = SelParams;
            read_only = 1'b1;
          end
          AddrCtrl:                                                     sel = SelCtrl;
          AddrSlotCycles: begin
            sel         = SelSlotCycles;
            run_guarded = 1'b1;
          end
          AddrAdcTimeout: begin
            sel         = SelAdcTimeout;
            run_guarded = 1'b1;
          end
          AddrStatus:                                                   sel = SelStatus;
          AddrIrqEventMask:                                             sel = SelEventMask;
          AddrIrqPendingLo: begin
            sel       = SelPendingLo;
            read_only = 1'b1;
          end
          AddrIrqPendingHi: begin
            sel       = SelPendingHi;
            read_only = 1'b1;
          end
          AddrIrqEnableLo:                                              sel = SelEnableLo;
          AddrIrqEnableHi:                                              sel = SelEnableHi;
          AddrLockedLo: begin
            sel       = SelLockedLo;
            read_only = 1'b1;
          end
          AddrLockedHi: begin
            sel       = SelLockedHi;
            read_only = 1'b1;
          end
          AddrRspDropped, AddrRspFlagged, AddrAdcTimeouts, AddrSkipDac: sel = SelCounter;
          AddrSkipBusy, AddrSkipPort, AddrDiscarded:                    sel = SelCounter;
          default:                                                      ;
        endcase
      end else if (decode_addr[d][ApbAddrW-1:RegionShift] ==
                   ProfileBase[ApbAddrW-1:RegionShift]) begin
        if (word_addr[ProfileShift-1:0] <= ProfLimits) begin
          sel = SelProfile;
        end
      end else if (decode_addr[d][ApbAddrW-1:RegionShift] ==
                   EventBase[ApbAddrW-1:RegionShift]) begin
        if (32'(decode_addr[d][ChanW+1:2]) < NumChannels) begin
          sel = SelEvent;
        end
      end else if (decode_addr[d] >= WindowBase) begin
        if (32'(win_slot) < NumChannels) begin
          sel       = SelWindow;
          read_only = (win_reg >= WinStatus);
        end
      end
    end

    assign command_refused = (win_reg == WinCommand) &&
        !(decode_wdata[d][2:0] inside {CmdEnable, CmdDisable, CmdHold, CmdRelease, CmdManual,
                                       CmdRestart});
    assign profile_invalid = profile_refused(word_addr[ProfileShift-1:0], decode_wdata[d]);

    always_comb begin
      error = !aligned || (sel == SelNone);
      if (decode_write[d]) begin
        if ((decode_strobe[d] != StrobeFull) || read_only || (run_guarded && run_q)) begin
          error = 1'b1;
        end
        if ((sel == SelProfile) && profile_invalid) begin
          error = 1'b1;
        end
        if ((sel == SelWindow) && command_refused) begin
          error = 1'b1;
        end
      end
    end

    assign decode_sel[d]   = sel;
    assign decode_error[d] = error;
  end

  // An access phase in the first cycle after reset had its setup cycle in
  // reset, so first_q leaves reset set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q       <= 1'b1;
      after_reset_q <= 1'b1;
      sel_q         <= SelNone;
      error_q       <= 1'b1;
      window_q      <= 1'b0;
      write_q       <= 1'b0;
    end else begin
      first_q       <= psel_i && !penable_i;
      after_reset_q <= 1'b0;
      sel_q         <= decode_sel[DecodeBus];
      error_q       <= decode_error[DecodeBus];
      window_q      <= (decode_sel[DecodeBus] == SelWindow) && !decode_error[DecodeBus];
      write_q       <= pwrite_i;
    end
  end

  // Bus of the previous cycle, loaded in reset as well
  always_ff @(posedge clk_i) begin
    addr_q       <= paddr_i;
    wdata_q      <= pwdata_i;
    bus_write_q  <= pwrite_i;
    bus_strobe_q <= pstrb_i;
  end

  // The decode registers leave reset empty, so in the first cycle after reset
  // the access is decoded again from the bus held from the cycle before, which
  // the access phase keeps stable. The held bus is decoded, not the live one,
  // to keep the decode off the paths from the bus to pready_o and prdata_o.
  sel_e access_sel;
  logic access_error;
  logic access_window;
  logic access_write;

  always_comb begin
    if (after_reset_q) begin
      access_sel    = decode_sel[DecodeHeld];
      access_error  = decode_error[DecodeHeld];
      access_window = (decode_sel[DecodeHeld] == SelWindow) && !decode_error[DecodeHeld];
      access_write  = bus_write_q;
    end else begin
      access_sel    = sel_q;
      access_error  = error_q;
      access_window = window_q;
      access_write  = write_q;
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  logic  access;
  logic  start;
  logic  reply;
  logic  commit;
  logic  read;
  logic  answer_q;
  word_t answer_data_q;
  logic  window_start;
  word_t read_word;

  assign access       = psel_i && penable_i;
  assign start        = rst_ni && first_q;
  assign reply        = start && !access_window;
  assign commit       = access && reply && access_write && !access_error;
  assign read         = reply && !access_write && !access_error;
  assign window_start = access && start && access_window;

  assign pready_o     = access && (reply || answer_q);
  assign pslverr_o    = access && reply && access_error;

  always_comb begin
    if (answer_q) begin
      prdata_o = answer_data_q;
    end else if (read) begin
      prdata_o = read_word;
    end else begin
      prdata_o = '0;
    end
  end

  // ===========================================================================
  // Window operations
  // ===========================================================================

  logic     host_valid_q;
  logic     taken_q;
  host_op_t op_q;
  host_op_t op_d;
  word_t    answer_data_d;

  always_comb begin
    op_d           = '0;
    op_d.chan      = chan_t'(addr_q[ApbAddrW-1:WindowShift] - WinSlotBase);
    op_d.reg_index = win_reg_e'(addr_q[WindowShift-1:2]);
    op_d.wdata     = wdata_q;
    if (!access_write) begin
      op_d.kind = OpRead;
    end else if (op_d.reg_index == WinCommand) begin
      op_d.kind = OpCommand;
    end else begin
      op_d.kind = OpWrite;
    end
  end

  // COMMAND reads as zero, and a write returns no data
  assign answer_data_d = ((op_q.kind == OpRead) && (op_q.reg_index != WinCommand)) ?
      host_rdata_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_valid_q  <= 1'b0;
      taken_q       <= 1'b0;
      answer_q      <= 1'b0;
      op_q          <= '0;
      answer_data_q <= '0;
    end else begin
      answer_q <= host_done_i && taken_q;
      if (window_start) begin
        host_valid_q <= 1'b1;
        op_q         <= op_d;
      end
      if (host_valid_q && host_ready_i) begin
        host_valid_q <= 1'b0;
        taken_q      <= 1'b1;
      end else if (host_done_i) begin
        taken_q <= 1'b0;
      end
      if (host_done_i && taken_q) begin
        answer_data_q <= answer_data_d;
      end
    end
  end

  assign host_valid_o = host_valid_q;
  assign host_op_o    = op_q;

  // ===========================================================================
  // Frame settings
  // ===========================================================================

  logic [   SlotW-1:0] slot_q;
  logic [TimeoutW-1:0] timeout_raw_q;
  logic [TimeoutW-1:0] limit_q;
  logic [TimeoutW-1:0] timeout_q;
  logic [   SlotW-1:0] slot_written;
  logic [  FrameW-1:0] frame_written;
  logic [  FrameW-1:0] last_written;
  logic [TimeoutW-1:0] limit_written;
  logic [TimeoutW-1:0] timeout_slot_written;
  logic [TimeoutW-1:0] timeout_written;
  logic                slot_commit;
  logic                timeout_commit;

  function automatic logic [TimeoutW-1:0] timeout_limited(logic [TimeoutW-1:0] value,
                                                          logic [TimeoutW-1:0] limit);
    if (value == '0) begin
      return TimeoutW'(1);
    end else if (value > limit) begin
      return limit;
    end
    return value;
  endfunction

  // The timeout in use is kept in a register of its own. Both candidates
  // are formed from registers, and the late commit only picks one, so a
  // write is in force from the next cycle on.
  assign slot_written = (wdata_q[SlotW-1:0] < SlotMin) ? SlotMin : wdata_q[SlotW-1:0];
  assign frame_written = FrameW'(slot_written) * FrameW'(NumChannels);
  assign last_written = frame_written - FrameW'(1);
  assign limit_written = (last_written > FrameW'(TimeoutMax)) ? TimeoutMax :
      last_written[TimeoutW-1:0];
  assign timeout_slot_written = timeout_limited(timeout_raw_q, limit_written);
  assign timeout_written = timeout_limited(wdata_q[TimeoutW-1:0], limit_q);

  assign slot_commit = commit && (access_sel == SelSlotCycles);
  assign timeout_commit = commit && (access_sel == SelAdcTimeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      slot_q        <= SlotMin;
      timeout_raw_q <= TimeoutMax;
      limit_q       <= LimitReset;
      timeout_q     <= LimitReset;
    end else begin
      if (commit && (access_sel == SelCtrl)) begin
        run_q <= wdata_q[0];
      end
      if (slot_commit) begin
        slot_q    <= slot_written;
        limit_q   <= limit_written;
        timeout_q <= timeout_slot_written;
      end
      if (timeout_commit) begin
        timeout_raw_q <= wdata_q[TimeoutW-1:0];
        timeout_q     <= timeout_written;
      end
    end
  end

  assign run_o         = run_q;
  assign slot_cycles_o = slot_q;
  assign adc_timeout_o = timeout_q;

  // ===========================================================================
  // Interrupt control and skip flags
  // ===========================================================================

  events_t                   mask_q;
  logic    [NumChannels-1:0] enable_q;
  logic    [NumChannels-1:0] enable_d;
  logic    [            2:0] skipped_q;
  logic    [            2:0] skipped_set;
  logic    [            2:0] skipped_clear;

  always_comb begin
    enable_d = enable_q;
    for (int c = 0; c < NumChannels; c++) begin
      if ((c < HalfChannels) && commit && (access_sel == SelEnableLo)) begin
        enable_d[c] = wdata_q[c%HalfChannels];
      end
      if ((c >= HalfChannels) && commit && (access_sel == SelEnableHi)) begin
        enable_d[c] = wdata_q[c%HalfChannels];
      end
    end
  end

  // A skip in the cycle of a clearing write leaves its flag set
  assign skipped_set   = {counts_i.skip_port, counts_i.skip_busy, counts_i.skip_dac};
  assign skipped_clear = (commit && (access_sel == SelStatus)) ? wdata_q[2:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q    <= '1;
      enable_q  <= '0;
      skipped_q <= '0;
    end else begin
      enable_q  <= enable_d;
      skipped_q <= (skipped_q & ~skipped_clear) | skipped_set;
      if (commit && (access_sel == SelEventMask)) begin
        mask_q <= wdata_q[NumEvents-1:0];
      end
    end
  end

  assign irq_enable_o     = enable_q;
  assign irq_event_mask_o = mask_q;

  // ===========================================================================
  // Event clearing
  // ===========================================================================

  assign ev_clear_valid_o = commit && (access_sel == SelEvent);
  assign ev_clear_chan_o  = addr_q[ChanW+1:2];
  assign ev_clear_bits_o  = wdata_q[NumEvents-1:0];

  // ===========================================================================
  // Counters
  // ===========================================================================

  // A count in the cycle of a clearing write is lost
  logic [NumCounters-1:0]               count_pulse;
  logic [NumCounters-1:0][CounterW-1:0] count_q;
  logic [            2:0]               count_index;

  assign count_pulse = {
    counts_i.discarded,
    counts_i.skip_port,
    counts_i.skip_busy,
    counts_i.skip_dac,
    counts_i.timeout,
    counts_i.flagged,
    counts_i.dropped
  };
  assign count_index = addr_q[4:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int k = 0; k < NumCounters; k++) begin
        if (commit && (access_sel == SelCounter) && (count_index == 3'(k))) begin
          count_q[k] <= '0;
        end else if (count_pulse[k] && (count_q[k] != '1)) begin
          count_q[k] <= count_q[k] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Profiles
  // ===========================================================================

  profile_t [ NumProfiles-1:0] profile_q;
  logic     [    ProfileW-1:0] profile_index;
  logic     [ProfileShift-1:0] profile_offset;

  assign profile_index  = addr_q[RegionShift-1:ProfileShift];
  assign profile_offset = {addr_q[ProfileShift-1:2], 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumProfiles; p++) begin
        profile_q[p] <= ProfileDefault;
      end
    end else if (commit && (access_sel == SelProfile)) begin
      profile_q[profile_index] <=
          profile_written(profile_q[profile_index], profile_offset, wdata_q);
    end
  end

  assign profiles_o = profile_q;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic    [MaxChannels-1:0] pending_wide;
  logic    [MaxChannels-1:0] enable_wide;
  logic    [MaxChannels-1:0] locked_wide;
  events_t                   event_word;

  always_comb begin
    pending_wide                  = '0;
    enable_wide                   = '0;
    locked_wide                   = '0;
    pending_wide[NumChannels-1:0] = pending_i;
    enable_wide[NumChannels-1:0]  = enable_q;
    locked_wide[NumChannels-1:0]  = locked_i;
  end

  always_comb begin
    event_word = '0;
    for (int c = 0; c < NumChannels; c++) begin
      event_word |= events_i[c] & {NumEvents{addr_q[ChanW+1:2] == chan_t'(c)}};
    end
  end

  always_comb begin
    read_word = '0;
    case (access_sel)
      SelId:         read_word = {BlockId, ReleaseMajor, ReleaseMinor};
      SelParams: begin
        read_word[6:0]  = 7'(NumChannels);
        read_word[12:8] = 5'(AdcW);
      end
      SelCtrl:       read_word[0] = run_q;
      SelSlotCycles: read_word[SlotW-1:0] = slot_q;
      SelAdcTimeout: read_word[TimeoutW-1:0] = timeout_q;
      SelStatus: begin
        read_word[2:0] = skipped_q;
        read_word[8]   = hold_i;
        read_word[9]   = dac_waiting_i;
        read_word[10]  = init_done_i;
      end
      SelEventMask:  read_word[NumEvents-1:0] = mask_q;
      SelPendingLo:  read_word = pending_wide[HalfChannels-1:0];
      SelPendingHi:  read_word = pending_wide[MaxChannels-1:HalfChannels];
      SelEnableLo:   read_word = enable_wide[HalfChannels-1:0];
      SelEnableHi:   read_word = enable_wide[MaxChannels-1:HalfChannels];
      SelLockedLo:   read_word = locked_wide[HalfChannels-1:0];
      SelLockedHi:   read_word = locked_wide[MaxChannels-1:HalfChannels];
      SelCounter:    read_word = (32'(count_index) < NumCounters) ? count_q[count_index] : '0;
      SelProfile:    read_word = profile_read(profile_q[profile_index], profile_offset);
      SelEvent:      read_word[NumEvents-1:0] = event_word;
      default:       ;
    endcase
  end

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, addr_q[ApbAddrW-1:ChanW+2], addr_q[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)

  // APB master rules
  `MPSN_ASSERT(a_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_access_held, access && !pready_o |=> access && $stable
                              ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)
  `MPSN_ASSERT(a_enable_selected, penable_i |-> psel_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_held_after_reset, after_reset_q && access |-> $stable({paddr_i, pwrite_i,
                                                                        pwdata_i, pstrb_i}), clk_i,
               rst_ni)

  // Slave rules
  `MPSN_ASSERT(a_ready_in_access, pready_o |-> access, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_start_idle, access && start |-> !host_valid_q && !taken_q && !answer_q, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_window_answered, answer_q |-> access && !pslverr_o, clk_i, rst_ni)

  // Engine handshake
  `MPSN_ASSERT(a_host_held, host_valid_o && !host_ready_i |=> host_valid_o && $stable(host_op_o),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_host_one_op, host_valid_o |-> !taken_q && !answer_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_done_taken, host_done_i |-> taken_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_op_channel, host_valid_o |-> 32'(host_op_o.chan) < NumChannels, clk_i, rst_ni)

  // Settings
  `MPSN_ASSERT(a_slot_min, slot_cycles_o >= SlotMin, clk_i, rst_ni)
  `MPSN_ASSERT(a_timeout_in_use, adc_timeout_o == timeout_limited(timeout_raw_q, limit_q), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_clear_channel, ev_clear_valid_o |-> 32'(ev_clear_chan_o) < NumChannels, clk_i,
               rst_ni)

  `MPSN_ASSERT_KNOWN(a_apb_in_known, {psel_i, penable_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_apb_out_known, {pready_o, pslverr_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_host_known, {host_ready_i, host_done_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_counts_known, counts_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_rdata_known, pready_o ? prdata_o : '0, clk_i, rst_ni)

endmodule

// =============================================================================
// mpsn_adcseq_regs.sv : APB4 slave, registers, windows and counters
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_regs
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 4,
    parameter int unsigned MuxW        = 5,
    parameter int unsigned NumChannels = 32,
    parameter int unsigned NumLasers   = 16,
    parameter int unsigned AdcW        = 12,
    parameter int unsigned LockDepth   = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic         [ApbAddrW-1:0] paddr_i,
    input  logic                        psel_i,
    input  logic                        penable_i,
    input  logic                        pwrite_i,
    input  word_t                       pwdata_i,
    input  logic         [         3:0] pstrb_i,
    input  logic         [         2:0] pprot_i,
    output word_t                       prdata_o,
    output logic                        pready_o,
    output logic                        pslverr_o,
    output logic                        run_o,
    output logic                        scan_run_o,
    output scan_len_t                   scan_length_o,
    output period_t                     scan_period_o,
    output cycles_t                     settle_o,
    output cycles_t                     conv_min_o         [NumConv],
    output cycles_t                     conv_max_o         [NumConv],
    output fail_t                       fail_limit_o,
    output share_t                      lock_share_o,
    output logic         [ NumConv-1:0] restart_o,
    output logic                        route_wr_o,
    output src_t                        route_wr_src_o,
    output route_t                      route_wr_data_o,
    output logic                        route_wr_flip_o,
    output src_t                        route_rd_src_o,
    input  route_entry_t                route_rd_entry_i,
    output logic                        list_wr_o,
    output scan_idx_t                   list_wr_index_o,
    output scan_entry_t                 list_wr_data_o,
    output scan_idx_t                   list_rd_index_o,
    input  scan_entry_t                 list_rd_data_i,
    output logic                        cal_rd_o,
    output logic                        cal_wr_o,
    output logic         [    SrcW-1:0] cal_index_o,
    output cal_t                        cal_wdata_o,
    output logic                        cal_flip_o,
    input  logic                        cal_rd_valid_i,
    input  cal_entry_t                  cal_rd_data_i,
    input  logic                        cal_init_i,
    input  logic                        idle_i,
    input  logic                        scan_active_i,
    input  logic         [ NumConv-1:0] conv_busy_i,
    input  logic         [ NumConv-1:0] conv_failed_i,
    input  logic         [ NumConv-1:0] conv_timeout_i,
    input  logic         [ NumConv-1:0] conv_spurious_i,
    input  logic         [ NumConv-1:0] conv_failed_enter_i,
    input  logic                        overrun_i,
    input  logic                        lock_parity_i,
    input  logic                        scan_parity_i,
    input  logic                        cal_parity_i,
    input  logic                        lock_error_i,
    input  logic                        scan_error_i,
    input  logic                        clamp_i,
    output logic                        irq_o
);

  localparam logic [3:0] StrobeFull = 4'hF;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned CountIdxW = 3;
  localparam int unsigned IncW = $clog2(MaxConv + 1);

  // Address regions: calibration 0x800, route 0x400, scan list 0x200
  localparam int unsigned WindowShift = $clog2(CalDepth * 4);
  localparam int unsigned ListShift = $clog2(ScanDepth * 4);
  localparam int unsigned ConvShift = 6;
  localparam int unsigned SrcNumW = SrcW - 2;

  localparam scan_len_t ScanLengthMax = ScanLenW'(ScanDepth);

  // Event bits of converters that are not built stay zero
  function automatic logic [NumEvents-1:0] event_mask();
    logic [NumEvents-1:0] mask;
    mask = '0;
    for (int k = 0; k < NumConv; k++) begin
      mask[EvTimeout+k] = 1'b1;
      mask[EvFailed+k]  = 1'b1;
    end
    mask[NumEvents-1:EvSpurious] = '1;
    return mask;
  endfunction

  localparam logic [NumEvents-1:0] EventMask = event_mask();

  typedef enum logic [4:0] {
    SelNone       = 5'd0,
    SelId         = 5'd1,
    SelBuild      = 5'd2,
    SelBuildDepth = 5'd3,
    SelCtrl       = 5'd4,
    SelStatus     = 5'd5,
    SelCommand    = 5'd6,
    SelParityFlip = 5'd7,
    SelScanCtrl   = 5'd8,
    SelScanLength = 5'd9,
    SelScanPeriod = 5'd10,
    SelSettle     = 5'd11,
    SelFailLimit  = 5'd12,
    SelLockShare  = 5'd13,
    SelEvents     = 5'd14,
    SelIrqEnable  = 5'd15,
    SelIrqPending = 5'd16,
    SelCounter    = 5'd17,
    SelConvMin    = 5'd18,
    SelConvMax    = 5'd19,
    SelList       = 5'd20,
    SelRoute      = 5'd21,
    SelCal        = 5'd22
  } sel_e;

  // Counter order, from TIMEOUTS at 0x060
  localparam int unsigned CntTimeouts = 0;
  localparam int unsigned CntSpurious = 1;
  localparam int unsigned CntOverruns = 2;
  localparam int unsigned CntParity = 3;
  localparam int unsigned CntLockErrors = 4;
  localparam int unsigned CntScanErrors = 5;
  localparam int unsigned CntClamps = 6;

  function automatic logic source_present(src_t src);
    logic [SrcNumW-1:0] number;
    number = src[SrcNumW-1:0];
    case (src_kind_e'(src[SrcW-1:SrcNumW]))
      SrcLock:              return 32'(number) < NumChannels;
      SrcPower, SrcCurrent: return 32'(number) < NumLasers;
      default:              return 1'b0;
    endcase
  endfunction

  function automatic cycles_t at_least(cycles_t value, cycles_t floor);
    return (value < floor) ? floor : value;
  endfunction

  // ===========================================================================
  // Register state
  // ===========================================================================

  logic                      run_q;
  logic                      scan_run_q;
  logic                      flip_route_q;
  logic                      flip_cal_q;
  scan_len_t                 scan_length_q;
  period_t                   scan_period_q;
  period_t                   period_used_q;
  cycles_t                   settle_q;
  fail_t                     fail_limit_q;
  fail_t                     limit_used_q;
  share_t                    lock_share_q;
  cycles_t                   conv_min_q    [    NumConv];
  cycles_t                   conv_max_q    [    NumConv];
  cycles_t                   window_min_q  [    NumConv];
  cycles_t                   window_max_q  [    NumConv];
  logic      [NumEvents-1:0] events_q;
  logic      [NumEvents-1:0] irq_enable_q;
  logic                      irq_q;
  counter_t                  count_q       [NumCounters];

  // ===========================================================================
  // Setup-phase decode
  // ===========================================================================

  logic      [ ApbAddrW-1:0] word_addr;
  logic                      aligned;
  sel_e                      sel;
  logic                      absent_conv;
  logic                      absent_route;
  logic                      read_only;
  logic                      idle_guarded;
  logic                      scan_guarded;
  src_t                      route_src;
  conv_id_t                  conv_index;

  assign word_addr  = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign aligned    = (paddr_i[1:0] == 2'b00);
  assign route_src  = paddr_i[WindowShift-1:2];
  assign conv_index = paddr_i[ConvShift-1:3];

  always_comb begin
    sel          = SelNone;
    absent_conv  = 1'b0;
    absent_route = 1'b0;
    read_only    = 1'b0;
    idle_guarded = 1'b0;
    scan_guarded = 1'b0;
    if (paddr_i[ApbAddrW-1:WindowShift] == RegCalBase[ApbAddrW-1:WindowShift]) begin
      sel          = SelCal;
      idle_guarded = 1'b1;
    end else if (paddr_i[ApbAddrW-1:WindowShift] == RegRouteBase[ApbAddrW-1:WindowShift]) begin
      if (source_present(route_src)) begin
        sel          = SelRoute;
        idle_guarded = 1'b1;
      end else begin
        absent_route = 1'b1;
      end
    end else if (paddr_i[ApbAddrW-1:ListShift] == RegScanBase[ApbAddrW-1:ListShift]) begin
      sel          = SelList;
      idle_guarded = 1'b1;
    end else if (paddr_i[ApbAddrW-1:ConvShift] == RegConvBase[ApbAddrW-1:ConvShift]) begin
      if (32'(conv_index) < NumConv) begin
        sel          = paddr_i[2] ? SelConvMax : SelConvMin;
        idle_guarded = 1'b1;
      end else begin
        absent_conv = 1'b1;
      end
    end else begin
      case (word_addr)
        RegId: begin
          sel       = SelId;
          read_only = 1'b1;
        end
        RegBuild: begin
          sel       = SelBuild;
          read_only = 1'b1;
        end
        RegBuildDepth: begin
          sel       = SelBuildDepth;
          read_only = 1'b1;
        end
        RegCtrl:                                              sel = SelCtrl;
        RegStatus: begin
          sel       = SelStatus;
          read_only = 1'b1;
        end
        RegCommand:                                           sel = SelCommand;
        RegParityFlip:                                        sel = SelParityFlip;
        RegScanCtrl:                                          sel = SelScanCtrl;
        RegScanLength: begin
          sel          = SelScanLength;
          scan_guarded = 1'b1;
        end
        RegScanPeriod: begin
          sel          = SelScanPeriod;
          scan_guarded = 1'b1;
        end
        RegSettle: begin
          sel          = SelSettle;
          idle_guarded = 1'b1;
        end
        RegFailLimit: begin
          sel          = SelFailLimit;
          idle_guarded = 1'b1;
        end
        RegLockShare: begin
          sel          = SelLockShare;
          idle_guarded = 1'b1;
        end
        RegEvents:                                            sel = SelEvents;
        RegIrqEnable:                                         sel = SelIrqEnable;
        RegIrqPending: begin
          sel       = SelIrqPending;
          read_only = 1'b1;
        end
        RegTimeouts, RegSpurious, RegOverruns, RegParityErrs: sel = SelCounter;
        RegLockErrors, RegScanErrors, RegClamps:              sel = SelCounter;
        default:                                              ;
      endcase
    end
  end

  // ===========================================================================
  // Refusals
  // ===========================================================================

  // The block state is taken in the setup-phase cycle, because the answer
  // leaves from flops at the edge that ends it.
  logic stopped;
  logic err_unaligned;
  logic err_unmapped;
  logic err_absent;
  logic err_read_only;
  logic err_strobe;
  logic err_running;
  logic err_scan;
  logic err_length;
  logic err_init;
  logic refused;

  assign stopped = !run_q && idle_i;
  assign err_unaligned = !aligned;
  assign err_absent = absent_conv || absent_route;
  assign err_unmapped = (sel == SelNone) && !err_absent;
  assign err_read_only = pwrite_i && read_only;
  assign err_strobe = pwrite_i && (pstrb_i != StrobeFull);
  assign err_running = pwrite_i && idle_guarded && !stopped;
  assign err_scan = pwrite_i && scan_guarded && scan_run_q && !stopped;

  assign err_length = pwrite_i && (sel == SelScanLength) &&
      (pwdata_i[ScanLenW-1:0] > ScanLengthMax);
  assign err_init = cal_init_i &&
      ((sel == SelCal) || (pwrite_i && (sel == SelCtrl) && pwdata_i[0]));

  assign refused = err_unaligned || err_unmapped || err_absent || err_read_only || err_strobe ||
      err_running || err_scan || err_length || err_init;

  // ===========================================================================
  // Setup-phase read data
  // ===========================================================================

  word_t                  read_word;
  word_t                  route_word;
  word_t                  list_word;
  counter_t               count_read;
  cycles_t                conv_read;
  logic     [MaxConv-1:0] busy_wide;
  logic     [MaxConv-1:0] failed_wide;

  assign route_rd_src_o  = route_src;
  assign list_rd_index_o = paddr_i[ListShift-1:2];

  always_comb begin
    busy_wide = '0;
    failed_wide = '0;
    busy_wide[NumConv-1:0] = conv_busy_i;
    failed_wide[NumConv-1:0] = conv_failed_i;
  end

  always_comb begin
    route_word        = '0;
    route_word[0]     = route_rd_entry_i.route.enable;
    route_word[6:4]   = route_rd_entry_i.route.conv;
    route_word[13:8]  = route_rd_entry_i.route.mux;
    route_word[17:16] = route_rd_entry_i.route.avg;
    route_word[31]    = ^route_rd_entry_i;
  end

  always_comb begin
    list_word      = '0;
    list_word[5:0] = list_rd_data_i.laser;
    list_word[8]   = list_rd_data_i.kind;
  end

  // Counter and converter picks
  always_comb begin
    count_read = '0;
    for (int n = 0; n < NumCounters; n++) begin
      if (paddr_i[4:2] == CountIdxW'(n)) begin
        count_read = count_q[n];
      end
    end
  end

  always_comb begin
    conv_read = '0;
    for (int k = 0; k < NumConv; k++) begin
      if (conv_index == conv_id_t'(k)) begin
        conv_read = paddr_i[2] ? conv_max_q[k] : conv_min_q[k];
      end
    end
  end

  always_comb begin
    read_word = '0;
    case (sel)
      SelId:                  read_word = IdValue;
      SelBuild: begin
        read_word[3:0]   = 4'(NumConv);
        read_word[6:4]   = 3'(MuxW);
        read_word[14:8]  = 7'(NumChannels);
        read_word[22:16] = 7'(NumLasers);
        read_word[28:24] = 5'(AdcW);
      end
      SelBuildDepth:          read_word[6:0] = 7'(LockDepth);
      SelCtrl:                read_word[0] = run_q;
      SelStatus: begin
        read_word[0]     = idle_i;
        read_word[1]     = cal_init_i;
        read_word[2]     = scan_active_i;
        read_word[15:8]  = busy_wide;
        read_word[23:16] = failed_wide;
      end
      SelParityFlip:          read_word[1:0] = {flip_cal_q, flip_route_q};
      SelScanCtrl:            read_word[0] = scan_run_q;
      SelScanLength:          read_word[ScanLenW-1:0] = scan_length_q;
      SelScanPeriod:          read_word[PeriodW-1:0] = scan_period_q;
      SelSettle:              read_word[CycleW-1:0] = settle_q;
      SelFailLimit:           read_word[FailW-1:0] = fail_limit_q;
      SelLockShare:           read_word[ShareW-1:0] = lock_share_q;
      SelEvents:              read_word[NumEvents-1:0] = events_q;
      SelIrqEnable:           read_word[NumEvents-1:0] = irq_enable_q;
      SelIrqPending:          read_word[NumEvents-1:0] = events_q & irq_enable_q;
      SelCounter:             read_word[CounterW-1:0] = count_read;
      SelConvMin, SelConvMax: read_word[CycleW-1:0] = conv_read;
      SelList:                read_word = list_word;
      SelRoute:               read_word = route_word;
      default:                ;
    endcase
  end

  // ===========================================================================
  // Capture and answer
  // ===========================================================================

  // An access is captured in its setup cycle. One whose setup cycle fell in
  // reset is captured in its first access cycle instead and answers a cycle
  // later, because pready_o leaves from a flop that was held in reset.
  logic                 capture;
  logic                 accept_write;
  logic                 cal_read;
  logic                 ready_q;
  logic                 error_q;
  word_t                rdata_q;
  logic                 cal_rd_q;
  logic                 commit_q;
  sel_e                 sel_q;
  logic  [ApbAddrW-1:0] addr_q;
  word_t                wdata_q;

  assign capture      = psel_i && !ready_q && !cal_rd_q;
  assign accept_write = capture && pwrite_i && !refused;
  assign cal_read     = capture && !pwrite_i && !refused && (sel == SelCal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      error_q  <= 1'b0;
      rdata_q  <= '0;
      cal_rd_q <= 1'b0;
      commit_q <= 1'b0;
      sel_q    <= SelNone;
      addr_q   <= '0;
      wdata_q  <= '0;
    end else begin
      ready_q  <= (capture && !cal_read) || (cal_rd_q && cal_rd_valid_i);
      error_q  <= capture && refused;
      commit_q <= accept_write;
      if (capture && !pwrite_i && !refused && !cal_read) begin
        rdata_q <= read_word;
      end else if (cal_rd_q && cal_rd_valid_i) begin
        rdata_q <= word_t'(cal_rd_data_i.cal);
      end else begin
        rdata_q <= '0;
      end
      if (cal_read) begin
        cal_rd_q <= 1'b1;
      end else if (cal_rd_valid_i) begin
        cal_rd_q <= 1'b0;
      end
      if (capture) begin
        sel_q   <= sel;
        addr_q  <= paddr_i;
        wdata_q <= pwdata_i;
      end
    end
  end

  assign pready_o  = ready_q;
  assign pslverr_o = error_q;
  assign prdata_o  = rdata_q;

  // ===========================================================================
  // Window and command requests
  // ===========================================================================

  logic               route_wr_q;
  logic               list_wr_q;
  logic               cal_wr_q;
  logic [NumConv-1:0] restart_q;

  // Raised at the setup edge, so each request is high in the access cycle
  // and acts at the edge that ends it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_wr_q <= 1'b0;
      list_wr_q  <= 1'b0;
      cal_wr_q   <= 1'b0;
      restart_q  <= '0;
    end else begin
      route_wr_q <= accept_write && (sel == SelRoute);
      list_wr_q  <= accept_write && (sel == SelList);
      cal_wr_q   <= accept_write && (sel == SelCal);
      restart_q  <= (accept_write && (sel == SelCommand)) ? pwdata_i[NumConv-1:0] : '0;
    end
  end

  assign route_wr_o             = route_wr_q;
  assign route_wr_src_o         = addr_q[WindowShift-1:2];
  assign route_wr_data_o.enable = wdata_q[0];
  assign route_wr_data_o.conv   = wdata_q[6:4];
  assign route_wr_data_o.mux    = wdata_q[13:8];
  assign route_wr_data_o.avg    = wdata_q[17:16];
  assign route_wr_flip_o        = flip_route_q;

  assign list_wr_o              = list_wr_q;
  assign list_wr_index_o        = addr_q[ListShift-1:2];
  assign list_wr_data_o.laser   = wdata_q[5:0];
  assign list_wr_data_o.kind    = kind_e'(wdata_q[8]);

  assign cal_rd_o               = cal_rd_q;
  assign cal_wr_o               = cal_wr_q;
  assign cal_index_o            = addr_q[WindowShift-1:2];
  assign cal_wdata_o            = cal_t'(wdata_q);
  assign cal_flip_o             = flip_cal_q;

  assign restart_o              = restart_q;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic     commit_conv_min;
  logic     commit_conv_max;
  conv_id_t commit_conv;
  cycles_t  written_cycles;
  cycles_t  written_min;

  assign commit_conv_min = commit_q && (sel_q == SelConvMin);
  assign commit_conv_max = commit_q && (sel_q == SelConvMax);
  assign commit_conv     = addr_q[ConvShift-1:3];
  assign written_cycles  = wdata_q[CycleW-1:0];
  assign written_min     = at_least(written_cycles, CycleW'(MinConvTime));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      scan_run_q    <= 1'b0;
      flip_route_q  <= 1'b0;
      flip_cal_q    <= 1'b0;
      scan_length_q <= '0;
      scan_period_q <= ScanPeriodInit;
      period_used_q <= ScanPeriodInit;
      settle_q      <= SettleInit;
      fail_limit_q  <= FailLimitInit;
      limit_used_q  <= FailLimitInit;
      lock_share_q  <= LockShareInit;
    end else if (commit_q) begin
      case (sel_q)
        SelCtrl:       run_q <= wdata_q[0];
        SelScanCtrl:   scan_run_q <= wdata_q[0];
        SelParityFlip: begin
          flip_route_q <= wdata_q[0];
          flip_cal_q   <= wdata_q[1];
        end
        SelScanLength: scan_length_q <= wdata_q[ScanLenW-1:0];
        SelScanPeriod: begin
          scan_period_q <= wdata_q[PeriodW-1:0];
          period_used_q <= (wdata_q[PeriodW-1:0] == '0) ? PeriodW'(1) : wdata_q[PeriodW-1:0];
        end
        SelSettle:     settle_q <= wdata_q[CycleW-1:0];
        SelFailLimit: begin
          fail_limit_q <= wdata_q[FailW-1:0];
          limit_used_q <= (wdata_q[FailW-1:0] == '0) ? FailW'(1) : wdata_q[FailW-1:0];
        end
        SelLockShare:  lock_share_q <= wdata_q[ShareW-1:0];
        default:       ;
      endcase
    end
  end

  // Window of each converter, the values written and the window in use
  for (genvar k = 0; k < NumConv; k++) begin : g_conv
    logic commit_min;
    logic commit_max;

    assign commit_min = commit_conv_min && (commit_conv == conv_id_t'(k));
    assign commit_max = commit_conv_max && (commit_conv == conv_id_t'(k));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        conv_min_q[k]   <= ConvMinInit;
        conv_max_q[k]   <= ConvMaxInit;
        window_min_q[k] <= at_least(ConvMinInit, CycleW'(MinConvTime));
        window_max_q[k] <= at_least(ConvMaxInit, at_least(ConvMinInit, CycleW'(MinConvTime)));
      end else if (commit_min) begin
        conv_min_q[k]   <= written_cycles;
        window_min_q[k] <= written_min;
        window_max_q[k] <= at_least(conv_max_q[k], written_min);
      end else if (commit_max) begin
        conv_max_q[k]   <= written_cycles;
        window_max_q[k] <= at_least(written_cycles, window_min_q[k]);
      end
    end

    assign conv_min_o[k] = window_min_q[k];
    assign conv_max_o[k] = window_max_q[k];
  end

  assign run_o         = run_q;
  assign scan_run_o    = scan_run_q;
  assign scan_length_o = scan_length_q;
  assign scan_period_o = period_used_q;
  assign settle_o      = settle_q;
  assign fail_limit_o  = limit_used_q;
  assign lock_share_o  = lock_share_q;

  // ===========================================================================
  // Events and interrupt
  // ===========================================================================

  logic [NumEvents-1:0] events_set;
  logic [NumEvents-1:0] events_clear;
  logic [NumEvents-1:0] events_d;
  logic [NumEvents-1:0] irq_enable_d;

  always_comb begin
    events_set                     = '0;
    events_set[EvTimeout+:NumConv] = conv_timeout_i;
    events_set[EvFailed+:NumConv]  = conv_failed_enter_i;
    events_set[EvSpurious]         = |conv_spurious_i;
    events_set[EvOverrun]          = overrun_i;
    events_set[EvParity]           = lock_parity_i || scan_parity_i || cal_parity_i;
    events_set[EvLockError]        = lock_error_i;
    events_set[EvScanError]        = scan_error_i;
  end

  // A set in the cycle of its clearing write wins
  assign events_clear = (commit_q && (sel_q == SelEvents)) ? wdata_q[NumEvents-1:0] : '0;
  assign events_d = (events_q & ~events_clear) | events_set;
  assign irq_enable_d = (commit_q && (sel_q == SelIrqEnable)) ?
      (wdata_q[NumEvents-1:0] & EventMask) : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      events_q     <= events_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(events_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  // Causes of one cycle are added together, after a clear in that cycle
  logic [NumCounters-1:0][IncW-1:0] count_inc;
  logic [NumCounters-1:0]           count_clear;

  function automatic logic [IncW-1:0] ones(logic [NumConv-1:0] bits);
    logic [IncW-1:0] total;
    total = '0;
    for (int k = 0; k < NumConv; k++) begin
      total += IncW'(bits[k]);
    end
    return total;
  endfunction

  always_comb begin
    count_inc                = '0;
    count_inc[CntTimeouts]   = ones(conv_timeout_i);
    count_inc[CntSpurious]   = ones(conv_spurious_i);
    count_inc[CntOverruns]   = IncW'(overrun_i);
    count_inc[CntParity]     = IncW'(lock_parity_i) + IncW'(scan_parity_i) + IncW'(cal_parity_i);
    count_inc[CntLockErrors] = IncW'(lock_error_i);
    count_inc[CntScanErrors] = IncW'(scan_error_i);
    count_inc[CntClamps]     = IncW'(clamp_i);
  end

  always_comb begin
    count_clear = '0;
    for (int n = 0; n < NumCounters; n++) begin
      count_clear[n] = commit_q && (sel_q == SelCounter) && (addr_q[4:2] == CountIdxW'(n));
    end
  end

  for (genvar n = 0; n < NumCounters; n++) begin : g_count
    counter_t              base;
    logic     [CounterW:0] total;

    assign base  = count_clear[n] ? '0 : count_q[n];
    assign total = {1'b0, base} + (CounterW + 1)'(count_inc[n]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[n] <= '0;
      end else begin
        count_q[n] <= total[CounterW] ? '1 : total[CounterW-1:0];
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, cal_rd_data_i.parity, addr_q[ApbAddrW-1:WindowShift],
                           addr_q[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_conv, NumConv >= 1 && NumConv <= MaxConv)
  `MPSN_ASSERT_INIT(c_mux_width, MuxW >= 1 && MuxW <= MaxMuxW)
  `MPSN_ASSERT_INIT(c_num_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_num_lasers, NumLasers >= 1 && NumLasers <= MaxLasers)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)
  `MPSN_ASSERT_INIT(c_lock_depth, LockDepth >= 2 && LockDepth <= 64)

  logic access;
  assign access = psel_i && penable_i;

  // APB master rules
  `MPSN_ASSERT(a_setup_then_access, psel_i && !penable_i |=> access, clk_i, rst_ni)
  `MPSN_ASSERT(a_enable_selected, penable_i |-> psel_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_setup_stable, psel_i && !penable_i |=> $stable({paddr_i, pwrite_i, pwdata_i,
                                                                 pstrb_i}), clk_i, rst_ni)
  `MPSN_ASSERT(a_access_held, access && !pready_o |=> access && $stable
                              ({paddr_i, pwrite_i, pwdata_i, pstrb_i}), clk_i, rst_ni)

  // Slave rules
  `MPSN_ASSERT(a_ready_in_access, pready_o |-> access, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_with_ready, pslverr_o |-> pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_error_read_zero, pslverr_o || !pready_o || pwrite_i |-> prdata_o == '0, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_no_wait, access && $past(psel_i && !penable_i && rst_ni) && !cal_rd_o |-> pready_o,
               clk_i, rst_ni)

  // Calibration read port
  `MPSN_ASSERT(a_cal_valid_asked, cal_rd_valid_i |-> cal_rd_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_cal_read_held, cal_rd_o && !cal_rd_valid_i |=> cal_rd_o && $stable(cal_index_o),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_cal_read_in_access, cal_rd_o |-> access && !pwrite_i && !pready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_cal_read_bound, $rose(cal_rd_o) |-> ##[0:NumConv+1] cal_rd_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_cal_not_in_init, cal_rd_o || cal_wr_o |-> !$past(cal_init_i), clk_i, rst_ni)

  // Writes
  logic [NumConv+2:0] requests;
  assign requests = {route_wr_o, list_wr_o, cal_wr_o, restart_o};

  `MPSN_ASSERT(a_one_request, $onehot0({route_wr_o, list_wr_o, cal_wr_o, restart_o != '0}), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_request_in_write, requests != '0 |-> access && pwrite_i && pready_o && !pslverr_o,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_commit_in_write, commit_q |-> access && pwrite_i && pready_o && !pslverr_o, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_tables_stopped, route_wr_o || list_wr_o || cal_wr_o |-> !run_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_route_present, route_wr_o |-> source_present(route_wr_src_o), clk_i, rst_ni)

  // Settings in use
  for (genvar k = 0; k < NumConv; k++) begin : g_window_checks
    `MPSN_ASSERT(a_window_min, conv_min_o[k] >= CycleW'(MinConvTime), clk_i, rst_ni)
    `MPSN_ASSERT(a_window_max, conv_max_o[k] >= conv_min_o[k], clk_i, rst_ni)
    `MPSN_ASSERT(a_window_values, conv_min_o[k] == at_least(conv_min_q[k], CycleW'(MinConvTime)
                 ) && conv_max_o[k] == at_least(conv_max_q[k], conv_min_o[k]), clk_i, rst_ni)
  end

  `MPSN_ASSERT(a_period_used,
               scan_period_o != '0 && (scan_period_q == '0 || scan_period_o == scan_period_q),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_limit_used,
               fail_limit_o != '0 && (fail_limit_q == '0 || fail_limit_o == fail_limit_q), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_length_max, scan_length_o <= ScanLengthMax, clk_i, rst_ni)
  `MPSN_ASSERT(a_irq_pending, irq_o == |(events_q & irq_enable_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_enable_mask, (irq_enable_q & ~EventMask) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_events_mask, (events_q & ~EventMask) == '0, clk_i, rst_ni)

  `MPSN_ASSERT_KNOWN(a_apb_in_known, {psel_i, penable_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_apb_out_known, {pready_o, pslverr_o, prdata_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_requests_known, {requests, cal_rd_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_causes_known, {conv_timeout_i, conv_spurious_i, conv_failed_enter_i,
                                      overrun_i, lock_parity_i, scan_parity_i, cal_parity_i,
                                      lock_error_i, scan_error_i, clamp_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_cal_valid_known, cal_rd_valid_i, clk_i, rst_ni)

endmodule

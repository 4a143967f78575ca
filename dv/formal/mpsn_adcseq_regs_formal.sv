// =============================================================================
// mpsn_adcseq_regs_formal.sv : Access rule proof harness of mpsn_adcseq_regs
// =============================================================================

module mpsn_adcseq_regs_formal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 2,
    parameter int unsigned NumChannels = 2,
    parameter int unsigned NumLasers   = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic         [ApbAddrW-1:0] paddr_i,
    input logic                        psel_i,
    input logic                        penable_i,
    input logic                        pwrite_i,
    input word_t                       pwdata_i,
    input logic         [         3:0] pstrb_i,
    input logic         [         2:0] pprot_i,
    input route_entry_t                route_rd_entry_i,
    input scan_entry_t                 list_rd_data_i,
    input logic                        cal_rd_valid_i,
    input cal_entry_t                  cal_rd_data_i,
    input logic                        cal_init_i,
    input logic                        idle_i,
    input logic                        scan_active_i,
    input logic         [ NumConv-1:0] conv_busy_i,
    input logic         [ NumConv-1:0] conv_failed_i,
    input logic         [ NumConv-1:0] conv_timeout_i,
    input logic         [ NumConv-1:0] conv_spurious_i,
    input logic         [ NumConv-1:0] conv_failed_enter_i,
    input logic                        overrun_i,
    input logic                        lock_parity_i,
    input logic                        scan_parity_i,
    input logic                        cal_parity_i,
    input logic                        lock_error_i,
    input logic                        scan_error_i,
    input logic                        clamp_i
);

  localparam int unsigned MuxW = 2;
  localparam int unsigned AdcW = 10;
  localparam int unsigned LockDepth = 2;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned WaitW = 4;

  word_t                     prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      run;
  logic                      scan_run;
  scan_len_t                 scan_length;
  period_t                   scan_period;
  cycles_t                   settle;
  cycles_t                   conv_min      [NumConv];
  cycles_t                   conv_max      [NumConv];
  fail_t                     fail_limit;
  share_t                    lock_share;
  logic        [NumConv-1:0] restart;
  logic                      route_wr;
  src_t                      route_wr_src;
  route_t                    route_wr_data;
  logic                      route_wr_flip;
  src_t                      route_rd_src;
  logic                      list_wr;
  scan_idx_t                 list_wr_index;
  scan_entry_t               list_wr_data;
  scan_idx_t                 list_rd_index;
  logic                      cal_rd;
  logic                      cal_wr;
  logic        [   SrcW-1:0] cal_index;
  cal_t                      cal_wdata;
  logic                      cal_flip;
  logic                      irq;

  mpsn_adcseq_regs #(
      .NumConv    (NumConv),
      .MuxW       (MuxW),
      .NumChannels(NumChannels),
      .NumLasers  (NumLasers),
      .AdcW       (AdcW),
      .LockDepth  (LockDepth)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .run_o              (run),
      .scan_run_o         (scan_run),
      .scan_length_o      (scan_length),
      .scan_period_o      (scan_period),
      .settle_o           (settle),
      .conv_min_o         (conv_min),
      .conv_max_o         (conv_max),
      .fail_limit_o       (fail_limit),
      .lock_share_o       (lock_share),
      .restart_o          (restart),
      .route_wr_o         (route_wr),
      .route_wr_src_o     (route_wr_src),
      .route_wr_data_o    (route_wr_data),
      .route_wr_flip_o    (route_wr_flip),
      .route_rd_src_o     (route_rd_src),
      .route_rd_entry_i   (route_rd_entry_i),
      .list_wr_o          (list_wr),
      .list_wr_index_o    (list_wr_index),
      .list_wr_data_o     (list_wr_data),
      .list_rd_index_o    (list_rd_index),
      .list_rd_data_i     (list_rd_data_i),
      .cal_rd_o           (cal_rd),
      .cal_wr_o           (cal_wr),
      .cal_index_o        (cal_index),
      .cal_wdata_o        (cal_wdata),
      .cal_flip_o         (cal_flip),
      .cal_rd_valid_i     (cal_rd_valid_i),
      .cal_rd_data_i      (cal_rd_data_i),
      .cal_init_i         (cal_init_i),
      .idle_i             (idle_i),
      .scan_active_i      (scan_active_i),
      .conv_busy_i        (conv_busy_i),
      .conv_failed_i      (conv_failed_i),
      .conv_timeout_i     (conv_timeout_i),
      .conv_spurious_i    (conv_spurious_i),
      .conv_failed_enter_i(conv_failed_enter_i),
      .overrun_i          (overrun_i),
      .lock_parity_i      (lock_parity_i),
      .scan_parity_i      (scan_parity_i),
      .cal_parity_i       (cal_parity_i),
      .lock_error_i       (lock_error_i),
      .scan_error_i       (scan_error_i),
      .clamp_i            (clamp_i),
      .irq_o              (irq)
  );

  // ===========================================================================
  // APB master and calibration port
  // ===========================================================================

  // The master follows APB4 and is never reset. An access phase follows
  // each setup cycle and holds its address, direction, data and strobes
  // until pready. Reset may be asserted at any cycle after the first.
  localparam int unsigned BusW = ApbAddrW + 1 + $bits(word_t) + 4;

  logic             started_q = 1'b0;
  logic             setup_q = 1'b0;
  logic             waiting_q = 1'b0;
  logic [ BusW-1:0] bus_q;
  logic [ BusW-1:0] bus;
  logic             access;
  logic [WaitW-1:0] cal_age_q;

  assign bus    = {paddr_i, pwrite_i, pwdata_i, pstrb_i};
  assign access = psel_i && penable_i;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    setup_q   <= psel_i && !penable_i;
    waiting_q <= access && !pready;
    bus_q     <= bus;
  end

  // The table answers a host read in the cycle after it takes the read port,
  // which the result pipeline holds for at most NumConv cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_age_q <= '0;
    end else if (!cal_rd || cal_rd_valid_i) begin
      cal_age_q <= '0;
    end else begin
      cal_age_q <= cal_age_q + 1'b1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!penable_i || psel_i);
    if (setup_q || waiting_q) begin
      assume (access && (bus == bus_q));
    end else begin
      assume (!penable_i);
    end
    assume (!cal_rd_valid_i || cal_rd);
    assume (!(cal_rd && (32'(cal_age_q) == NumConv + 1)) || cal_rd_valid_i);
  end

  // ===========================================================================
  // Reference register map
  // ===========================================================================

  typedef enum logic [3:0] {
    KindNone,
    KindRo,
    KindCtrl,
    KindCommand,
    KindFlip,
    KindScanCtrl,
    KindScanLength,
    KindScanPeriod,
    KindConfig,
    KindEvents,
    KindEnable,
    KindCounter,
    KindList,
    KindRoute,
    KindCal
  } kind_t;

  int unsigned                 address;
  int unsigned                 entry;
  kind_t                       kind;
  logic                        error;
  word_t                       answer;

  logic                        run_r;
  logic                        scan_run_r;
  logic                        flip_route_r;
  logic                        flip_cal_r;
  logic        [ ScanLenW-1:0] length_r;
  logic        [  PeriodW-1:0] period_r;
  logic        [   CycleW-1:0] settle_r;
  logic        [    FailW-1:0] fail_r;
  logic        [   ShareW-1:0] share_r;
  logic        [   CycleW-1:0] min_r        [    NumConv];
  logic        [   CycleW-1:0] max_r        [    NumConv];
  logic        [   CycleW-1:0] win_min_r    [    NumConv];
  logic        [   CycleW-1:0] win_max_r    [    NumConv];
  logic        [NumEvents-1:0] events_r;
  logic        [NumEvents-1:0] enable_r;
  counter_t                    count_r      [NumCounters];

  assign address = 32'(paddr_i);
  assign entry   = (address % 4096) / 4;

  function automatic logic present(int unsigned source);
    if (source < 64) begin
      return source < NumChannels;
    end else if (source < 192) begin
      return (source % 64) < NumLasers;
    end
    return 1'b0;
  endfunction

  always_comb begin
    kind = KindNone;
    if (address >= 'h800 && address < 'hC00) begin
      kind = KindCal;
    end else if (address >= 'h400 && address < 'h700) begin
      kind = present((address - 'h400) / 4) ? KindRoute : KindNone;
    end else if (address >= 'h200 && address < 'h400) begin
      kind = KindList;
    end else if (address >= 'h080 && address < 'h0C0) begin
      kind = ((address - 'h080) / 8 < NumConv) ? KindConfig : KindNone;
    end else begin
      case (address & ~32'h3)
        'h000, 'h004, 'h008, 'h014, 'h048: kind = KindRo;
        'h010: kind = KindCtrl;
        'h018: kind = KindCommand;
        'h01C: kind = KindFlip;
        'h020: kind = KindScanCtrl;
        'h024: kind = KindScanLength;
        'h028: kind = KindScanPeriod;
        'h030, 'h034, 'h038: kind = KindConfig;
        'h040: kind = KindEvents;
        'h044: kind = KindEnable;
        'h060, 'h064, 'h068, 'h06C, 'h070, 'h074, 'h078: kind = KindCounter;
        default: kind = KindNone;
      endcase
    end
  end

  // Each refusal of the register map, with the block state of the setup cycle
  always_comb begin
    error = (address % 4 != 0) || (kind == KindNone);
    if (pwrite_i) begin
      if (kind == KindRo || pstrb_i != 4'hF) begin
        error = 1'b1;
      end
      if ((kind inside {KindConfig, KindList, KindRoute, KindCal}) && (run_r || !idle_i)) begin
        error = 1'b1;
      end
      if ((kind inside {KindScanLength, KindScanPeriod}) && scan_run_r && (run_r || !idle_i)) begin
        error = 1'b1;
      end
      if (kind == KindScanLength && pwdata_i[7:0] > 128) begin
        error = 1'b1;
      end
      if (kind == KindCtrl && pwdata_i[0] && cal_init_i) begin
        error = 1'b1;
      end
    end
    if (kind == KindCal && cal_init_i) begin
      error = 1'b1;
    end
  end

  function automatic logic [CycleW-1:0] window_min(logic [CycleW-1:0] value);
    return (value < 20) ? 16'd20 : value;
  endfunction

  function automatic logic [CycleW-1:0] window_max(logic [CycleW-1:0] low, logic [CycleW-1:0] high);
    return (high < window_min(low)) ? window_min(low) : high;
  endfunction

  // Read word of the setup cycle
  always_comb begin
    answer = '0;
    case (address & ~32'h3)
      'h000: answer = 32'h4153_0103;
      'h004: answer = NumConv | (MuxW << 4) | (NumChannels << 8) | (NumLasers << 16) | (AdcW << 24);
      'h008: answer = LockDepth;
      'h010: answer = 32'(run_r);
      'h014: begin
        answer = {
          8'(0), 8'(conv_failed_i), 8'(conv_busy_i), 5'(0), scan_active_i, cal_init_i, idle_i
        };
      end
      'h01C: answer = {flip_cal_r, flip_route_r};
      'h020: answer = 32'(scan_run_r);
      'h024: answer = 32'(length_r);
      'h028: answer = 32'(period_r);
      'h030: answer = 32'(settle_r);
      'h034: answer = 32'(fail_r);
      'h038: answer = 32'(share_r);
      'h040: answer = 32'(events_r);
      'h044: answer = 32'(enable_r);
      'h048: answer = 32'(events_r & enable_r);
      default: ;
    endcase
    for (int n = 0; n < NumCounters; n++) begin
      if ((address & ~32'h3) == 'h060 + 4 * n) begin
        answer = 32'(count_r[n]);
      end
    end
    for (int k = 0; k < NumConv; k++) begin
      if ((address & ~32'h3) == 'h080 + 8 * k) begin
        answer = 32'(min_r[k]);
      end
      if ((address & ~32'h3) == 'h084 + 8 * k) begin
        answer = 32'(max_r[k]);
      end
    end
    if (kind == KindList) begin
      answer = {23'(0), list_rd_data_i.kind, 2'(0), list_rd_data_i.laser};
    end
    if (kind == KindRoute) begin
      answer = {
        ^route_rd_entry_i,
        13'(0),
        route_rd_entry_i.route.avg,
        2'(0),
        route_rd_entry_i.route.mux,
        1'b0,
        route_rd_entry_i.route.conv,
        3'(0),
        route_rd_entry_i.route.enable
      };
    end
  end

  // ===========================================================================
  // Access tracking
  // ===========================================================================

  logic                 open_q;
  logic                 start;
  logic                 first_q;
  logic                 error_q;
  logic                 write_q;
  logic                 cal_read_q;
  logic                 cal_wait_q;
  logic                 valid_last_q;
  kind_t                kind_q;
  logic  [ApbAddrW-1:0] addr_q;
  word_t                wdata_q;
  word_t                answer_q;
  word_t                cal_answer_q;
  logic  [   WaitW-1:0] waits_q;
  logic                 commit;

  assign start  = rst_ni && psel_i && !open_q;
  assign commit = first_q && write_q && !error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      first_q      <= 1'b0;
      error_q      <= 1'b0;
      write_q      <= 1'b0;
      cal_read_q   <= 1'b0;
      cal_wait_q   <= 1'b0;
      valid_last_q <= 1'b0;
      kind_q       <= KindNone;
      addr_q       <= '0;
      wdata_q      <= '0;
      answer_q     <= '0;
      cal_answer_q <= '0;
      waits_q      <= '0;
    end else begin
      first_q      <= start;
      valid_last_q <= cal_rd_valid_i;
      if (start) begin
        open_q     <= 1'b1;
        error_q    <= error;
        write_q    <= pwrite_i;
        cal_read_q <= !pwrite_i && !error && (kind == KindCal);
        cal_wait_q <= !pwrite_i && !error && (kind == KindCal);
        kind_q     <= kind;
        addr_q     <= paddr_i;
        wdata_q    <= pwdata_i;
        answer_q   <= (pwrite_i || error) ? '0 : answer;
        waits_q    <= '0;
      end else if (access && pready) begin
        open_q     <= 1'b0;
        cal_read_q <= 1'b0;
      end else if (access && waits_q != '1) begin
        waits_q <= waits_q + 1'b1;
      end
      if (cal_rd_valid_i) begin
        cal_wait_q   <= 1'b0;
        cal_answer_q <= word_t'(cal_rd_data_i.cal);
      end
    end
  end

  // ===========================================================================
  // Reference registers
  // ===========================================================================

  logic [NumEvents-1:0] events_set;
  logic [NumEvents-1:0] events_clear;
  logic [          3:0] causes       [NumCounters];

  logic [NumEvents-1:0] built_events;

  always_comb begin
    built_events = 21'h1F_0000;
    for (int k = 0; k < NumConv; k++) begin
      built_events[k]   = 1'b1;
      built_events[8+k] = 1'b1;
    end
  end

  always_comb begin
    events_set = '0;
    for (int k = 0; k < NumConv; k++) begin
      events_set[k]   = conv_timeout_i[k];
      events_set[8+k] = conv_failed_enter_i[k];
    end
    events_set[16] = |conv_spurious_i;
    events_set[17] = overrun_i;
    events_set[18] = lock_parity_i || scan_parity_i || cal_parity_i;
    events_set[19] = lock_error_i;
    events_set[20] = scan_error_i;
    events_clear = (commit && kind_q == KindEvents) ? wdata_q[NumEvents-1:0] : '0;
    causes[0] = 4'($countones(conv_timeout_i));
    causes[1] = 4'($countones(conv_spurious_i));
    causes[2] = 4'(overrun_i);
    causes[3] = 4'(lock_parity_i) + 4'(scan_parity_i) + 4'(cal_parity_i);
    causes[4] = 4'(lock_error_i);
    causes[5] = 4'(scan_error_i);
    causes[6] = 4'(clamp_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_r        <= 1'b0;
      scan_run_r   <= 1'b0;
      flip_route_r <= 1'b0;
      flip_cal_r   <= 1'b0;
      length_r     <= '0;
      period_r     <= 24'd45000;
      settle_r     <= 16'd16;
      fail_r       <= 8'd4;
      share_r      <= 8'd1;
      for (int k = 0; k < NumConv; k++) begin
        min_r[k]     <= 16'd20;
        max_r[k]     <= 16'd4000;
        win_min_r[k] <= 16'd20;
        win_max_r[k] <= 16'd4000;
      end
      events_r <= '0;
      enable_r <= '0;
      for (int n = 0; n < NumCounters; n++) begin
        count_r[n] <= '0;
      end
    end else begin
      if (commit) begin
        case (32'(addr_q) & ~32'h3)
          'h010:   run_r <= wdata_q[0];
          'h01C:   {flip_cal_r, flip_route_r} <= wdata_q[1:0];
          'h020:   scan_run_r <= wdata_q[0];
          'h024:   length_r <= wdata_q[7:0];
          'h028:   period_r <= wdata_q[23:0];
          'h030:   settle_r <= wdata_q[15:0];
          'h034:   fail_r <= wdata_q[7:0];
          'h038:   share_r <= wdata_q[7:0];
          'h044:   enable_r <= wdata_q[NumEvents-1:0] & built_events;
          default: ;
        endcase
        for (int k = 0; k < NumConv; k++) begin
          if ((32'(addr_q) & ~32'h3) == 'h080 + 8 * k) begin
            min_r[k]     <= wdata_q[15:0];
            win_min_r[k] <= window_min(wdata_q[15:0]);
            win_max_r[k] <= window_max(wdata_q[15:0], max_r[k]);
          end
          if ((32'(addr_q) & ~32'h3) == 'h084 + 8 * k) begin
            max_r[k]     <= wdata_q[15:0];
            win_max_r[k] <= window_max(min_r[k], wdata_q[15:0]);
          end
        end
      end
      events_r <= (events_r & ~events_clear) | events_set;
      for (int n = 0; n < NumCounters; n++) begin
        if (commit && (32'(addr_q) & ~32'h3) == 'h060 + 4 * n) begin
          count_r[n] <= 16'(causes[n]);
        end else if (32'(count_r[n]) + 32'(causes[n]) > 'hFFFF) begin
          count_r[n] <= 16'hFFFF;
        end else begin
          count_r[n] <= count_r[n] + 16'(causes[n]);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic  answered;
  word_t expected_rdata;
  logic  route_expected;
  logic  list_expected;
  logic  cal_expected;
  logic  restart_expected;

  assign answered         = first_q ? !cal_read_q : (cal_read_q && valid_last_q);
  assign expected_rdata   = (cal_read_q && !first_q) ? cal_answer_q : answer_q;
  assign route_expected   = commit && kind_q == KindRoute;
  assign list_expected    = commit && kind_q == KindList;
  assign cal_expected     = commit && kind_q == KindCal;
  assign restart_expected = commit && kind_q == KindCommand;

  logic route_fields;
  logic list_fields;
  logic cal_fields;

  assign route_fields = (route_wr_src == addr_q[9:2]) && (route_wr_flip == flip_route_r) &&
      (route_wr_data.enable == wdata_q[0]) && (route_wr_data.conv == wdata_q[6:4]) &&
      (route_wr_data.mux == wdata_q[13:8]) && (route_wr_data.avg == wdata_q[17:16]);
  assign list_fields = (list_wr_index == addr_q[8:2]) && (list_wr_data.laser == wdata_q[5:0]) &&
      (list_wr_data.kind == wdata_q[8]);
  assign cal_fields = (cal_index == addr_q[9:2]) && (cal_wdata == wdata_q) &&
      (cal_flip == flip_cal_r);

  always_comb begin
    if (started_q && rst_ni) begin
      // Answers
      p_ready_in_access : assert (!pready || (access && open_q));
      p_answer_when_due : assert (pready == (open_q && answered));
      p_error_expected : assert (!pready || pslverr == error_q);
      p_error_with_ready : assert (!pslverr || pready);
      p_read_data : assert (!pready || prdata == expected_rdata);
      p_idle_data : assert (pready || prdata == '0);
      p_wait_bound : assert (!(access && pready) || 32'(waits_q) <= NumConv + 2);
      p_route_address : assert (!(start && kind == KindRoute) || route_rd_src == entry[7:0]);
      p_list_address : assert (!(start && kind == KindList) || list_rd_index == entry[6:0]);

      // Calibration read port
      p_cal_read : assert (cal_rd == cal_wait_q);
      p_cal_index : assert (!cal_rd || cal_index == addr_q[9:2]);

      // Table and command requests, only from accepted writes
      p_route_write : assert (route_wr == route_expected);
      p_route_fields : assert (!route_wr || route_fields);
      p_list_write : assert (list_wr == list_expected);
      p_list_fields : assert (!list_wr || list_fields);
      p_cal_write : assert (cal_wr == cal_expected);
      p_cal_fields : assert (!cal_wr || cal_fields);
      p_restart : assert (restart == (restart_expected ? wdata_q[NumConv-1:0] : '0));

      // Registers in use, changed by accepted writes alone
      p_run : assert (run == run_r && scan_run == scan_run_r);
      p_scan :
      assert (scan_length == length_r && scan_period == ((period_r == '0) ? 24'd1 : period_r));
      p_settings :
      assert (settle == settle_r && lock_share == share_r &&
                           fail_limit == ((fail_r == '0) ? 8'd1 : fail_r));
      p_irq : assert (irq == |(events_r & enable_r));
    end
  end

  // The window in use follows each write of either bound
  for (genvar k = 0; k < NumConv; k++) begin : g_window
    always_comb begin
      if (started_q && rst_ni) begin
        p_window : assert (conv_min[k] == win_min_r[k] && conv_max[k] == win_max_r[k]);
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // An access whose setup cycle fell in reset
  logic cut_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (psel_i && !penable_i) begin
      cut_q <= !rst_ni;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_cal_long_wait : cover (pready && cal_read_q && 32'(waits_q) == NumConv + 2);
      v_config_written : cover (commit && kind_q == KindConfig && !run_r);
      v_refused_running : cover (pready && pslverr && write_q && kind_q == KindRoute && run_r);
      v_counter_cleared : cover (commit && kind_q == KindCounter && count_r[0] != '0);
      v_event_kept : cover (commit && kind_q == KindEvents && (events_clear & events_set) != '0);
      v_setup_in_reset : cover (pready && cut_q);
    end
  end

endmodule

// =============================================================================
// mpsn_adcseq_regs_props_tb.sv : Access rule properties as concurrent SVA
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_regs_props_harness
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 2,
    parameter int unsigned NumChannels = 2,
    parameter int unsigned NumLasers   = 2,
    parameter int unsigned Accesses    = 6000
) (
    input  logic clk_i,
    output logic done_o,
    output logic ok_o
);

  localparam int unsigned MuxW = 2;
  localparam int unsigned AdcW = 10;
  localparam int unsigned LockDepth = 2;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned WaitW = 4;

  logic                        rst_ni;
  logic         [ApbAddrW-1:0] paddr_i;
  logic                        psel_i;
  logic                        penable_i;
  logic                        pwrite_i;
  word_t                       pwdata_i;
  logic         [         3:0] pstrb_i;
  route_entry_t                route_rd_entry_i;
  scan_entry_t                 list_rd_data_i;
  logic                        cal_rd_valid_i;
  cal_entry_t                  cal_rd_data_i;
  logic                        cal_init_i;
  logic                        idle_i;
  logic                        scan_active_i;
  logic         [ NumConv-1:0] conv_busy_i;
  logic         [ NumConv-1:0] conv_failed_i;
  logic         [ NumConv-1:0] conv_timeout_i;
  logic         [ NumConv-1:0] conv_spurious_i;
  logic         [ NumConv-1:0] conv_failed_enter_i;
  logic                        overrun_i;
  logic                        lock_parity_i;
  logic                        scan_parity_i;
  logic                        cal_parity_i;
  logic                        lock_error_i;
  logic                        scan_error_i;
  logic                        clamp_i;
  logic                        access;

  assign access = psel_i && penable_i;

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
      .pprot_i            (3'b000),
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

  // Answers
  `MPSN_ASSERT(p_ready_in_access, !pready || (access && open_q), clk_i, rst_ni)
  `MPSN_ASSERT(p_answer_when_due, pready == (open_q && answered), clk_i, rst_ni)
  `MPSN_ASSERT(p_error_expected, !pready || pslverr == error_q, clk_i, rst_ni)
  `MPSN_ASSERT(p_error_with_ready, !pslverr || pready, clk_i, rst_ni)
  `MPSN_ASSERT(p_read_data, !pready || prdata == expected_rdata, clk_i, rst_ni)
  `MPSN_ASSERT(p_idle_data, pready || prdata == '0, clk_i, rst_ni)
  `MPSN_ASSERT(p_wait_bound, !(access && pready) || 32'(waits_q) <= NumConv + 2, clk_i, rst_ni)
  `MPSN_ASSERT(p_route_address, !(start && kind == KindRoute) || route_rd_src == entry[7:0], clk_i,
               rst_ni)
  `MPSN_ASSERT(p_list_address, !(start && kind == KindList) || list_rd_index == entry[6:0], clk_i,
               rst_ni)

  // Calibration read port
  `MPSN_ASSERT(p_cal_read, cal_rd == cal_wait_q, clk_i, rst_ni)
  `MPSN_ASSERT(p_cal_index, !cal_rd || cal_index == addr_q[9:2], clk_i, rst_ni)

  // Table and command requests, only from accepted writes
  `MPSN_ASSERT(p_route_write, route_wr == route_expected, clk_i, rst_ni)
  `MPSN_ASSERT(p_route_fields, !route_wr || route_fields, clk_i, rst_ni)
  `MPSN_ASSERT(p_list_write, list_wr == list_expected, clk_i, rst_ni)
  `MPSN_ASSERT(p_list_fields, !list_wr || list_fields, clk_i, rst_ni)
  `MPSN_ASSERT(p_cal_write, cal_wr == cal_expected, clk_i, rst_ni)
  `MPSN_ASSERT(p_cal_fields, !cal_wr || cal_fields, clk_i, rst_ni)
  `MPSN_ASSERT(p_restart, restart == (restart_expected ? wdata_q[NumConv-1:0] : '0), clk_i, rst_ni)

  // Registers in use, changed by accepted writes alone
  `MPSN_ASSERT(p_run, run == run_r && scan_run == scan_run_r, clk_i, rst_ni)
  `MPSN_ASSERT(p_scan,
               scan_length == length_r && scan_period == ((period_r == '0) ? 24'd1 : period_r),
               clk_i, rst_ni)
  `MPSN_ASSERT(
      p_settings,
      settle == settle_r && lock_share == share_r && fail_limit == ((fail_r == '0) ? 8'd1 : fail_r),
      clk_i, rst_ni)
  `MPSN_ASSERT(p_irq, irq == |(events_r & enable_r), clk_i, rst_ni)

  logic [NumConv-1:0] window_bounds;

  always_comb begin
    for (int k = 0; k < NumConv; k++) begin
      window_bounds[k] = (conv_min[k] == window_min(min_r[k])) &&
          (conv_max[k] == window_max(min_r[k], max_r[k]));
    end
  end

  // The window in use follows each write of either bound, and so equals the
  // bounds of the register map at every cycle
  for (genvar k = 0; k < NumConv; k++) begin : g_window
    `MPSN_ASSERT(p_window, conv_min[k] == win_min_r[k] && conv_max[k] == win_max_r[k], clk_i,
                 rst_ni)
    `MPSN_ASSERT(p_window_bounds, window_bounds[k], clk_i, rst_ni)
  end

  // ===========================================================================
  // Calibration port, block state and causes
  // ===========================================================================

  // Each host read is answered 2 to NumConv + 2 cycles after it is raised
  int unsigned cal_delay;
  int unsigned cal_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_rd_valid_i <= 1'b0;
      cal_count      <= 0;
      cal_delay      <= 0;
    end else begin
      cal_rd_valid_i <= 1'b0;
      if (!cal_rd || cal_rd_valid_i) begin
        cal_count <= 0;
        cal_delay <= $urandom_range(NumConv);
      end else begin
        cal_count <= cal_count + 1;
        if (cal_count == cal_delay) begin
          cal_rd_valid_i <= 1'b1;
        end
      end
    end
  end

  // The table initializes for 200 cycles after each reset
  int unsigned init_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_count <= 0;
      cal_init_i <= 1'b1;
    end else begin
      if (init_count < 200) begin
        init_count <= init_count + 1;
      end
      cal_init_i <= (init_count < 199);
    end
  end

  function automatic logic [NumConv-1:0] rare_bits();
    logic [NumConv-1:0] bits;
    for (int k = 0; k < NumConv; k++) begin
      bits[k] = ($urandom_range(15) == 0);
    end
    return bits;
  endfunction

  always_ff @(posedge clk_i) begin
    cal_rd_data_i       <= cal_entry_t'({$urandom, $urandom});
    route_rd_entry_i    <= route_entry_t'($urandom);
    list_rd_data_i      <= scan_entry_t'($urandom);
    idle_i              <= ($urandom_range(7) != 0);
    scan_active_i       <= $urandom_range(1);
    conv_busy_i         <= NumConv'($urandom);
    conv_failed_i       <= NumConv'($urandom);
    conv_timeout_i      <= rare_bits();
    conv_spurious_i     <= rare_bits();
    conv_failed_enter_i <= rare_bits();
    overrun_i           <= ($urandom_range(15) == 0);
    lock_parity_i       <= ($urandom_range(15) == 0);
    scan_parity_i       <= ($urandom_range(15) == 0);
    cal_parity_i        <= ($urandom_range(15) == 0);
    lock_error_i        <= ($urandom_range(15) == 0);
    scan_error_i        <= ($urandom_range(15) == 0);
    clamp_i             <= ($urandom_range(15) == 0);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int   accepted_writes = 0;
  int   refusals = 0;
  int   cal_answers = 0;
  int   long_waits = 0;
  int   reset_cuts = 0;
  int   late_setups = 0;
  int   wait_cycles = 0;
  logic setup_in_reset_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni && access && pready) begin
      if (pslverr) begin
        refusals <= refusals + 1;
      end else if (pwrite_i) begin
        accepted_writes <= accepted_writes + 1;
      end
      if (cal_read_q && !first_q) begin
        cal_answers <= cal_answers + 1;
      end
      if (cal_read_q && wait_cycles == NumConv + 2) begin
        long_waits <= long_waits + 1;
      end
      if (setup_in_reset_q) begin
        late_setups <= late_setups + 1;
      end
    end
    if (access && !pready) begin
      wait_cycles <= wait_cycles + 1;
    end else begin
      wait_cycles <= 0;
    end
    if (psel_i && !penable_i) begin
      setup_in_reset_q <= !rst_ni;
    end
  end

  // Registers, windows in and out of range, unaligned and anything at all
  function automatic logic [ApbAddrW-1:0] pick_address();
    int unsigned kind;
    kind = $urandom_range(99);
    if (kind < 40) begin
      return ApbAddrW'(4 * $urandom_range(47));
    end else if (kind < 50) begin
      return ApbAddrW'('h200 + 4 * $urandom_range(127));
    end else if (kind < 65) begin
      return ApbAddrW'('h400 + 4 * 64 * $urandom_range(3) + 4 * $urandom_range(NumLasers));
    end else if (kind < 80) begin
      return ApbAddrW'('h800 + 4 * $urandom_range(255));
    end else if (kind < 85) begin
      return ApbAddrW'('h010);
    end else if (kind < 90) begin
      return ApbAddrW'(4 * $urandom_range(47) + $urandom_range(1, 3));
    end
    return ApbAddrW'($urandom);
  endfunction

  logic completed_q;

  always_ff @(posedge clk_i) begin
    completed_q <= access && pready;
  end

  initial begin
    done_o  = 1'b0;
    ok_o    = 1'b0;
    rst_ni  = 1'b0;
    psel_i  = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
    paddr_i   = '0;
    pwdata_i  = '0;
    pstrb_i   = '0;
    repeat (3) @(posedge clk_i);

    // Each access starts at the falling edge after the last one ended
    @(negedge clk_i);
    for (int n = 0; n < Accesses; n++) begin
      if ($urandom_range(3) == 0) begin
        psel_i    = 1'b0;
        penable_i = 1'b0;
        repeat ($urandom_range(3)) @(negedge clk_i);
      end

      // Reset now and then between accesses, released in some setup cycles
      // so that the access phase is the first cycle after reset
      if ($urandom_range(199) == 0) begin
        rst_ni = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk_i);
      end
      if (!rst_ni && $urandom_range(1) == 0) begin
        rst_ni = 1'b1;
      end

      psel_i    = 1'b1;
      penable_i = 1'b0;
      paddr_i   = pick_address();
      pwrite_i  = $urandom_range(1);
      pwdata_i  = $urandom;
      pstrb_i   = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      case ($urandom_range(
          3
      ))
        0: pwdata_i[0] = ($urandom_range(3) == 0);
        1: pwdata_i[7:0] = 8'($urandom_range(120, 136));
        default: ;
      endcase

      @(negedge clk_i);
      penable_i = 1'b1;
      rst_ni    = 1'b1;
      do begin
        // A reset now and then, held over a few edges, cuts an access short
        if ($urandom_range(299) == 0) begin
          reset_cuts += 1;
          rst_ni = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk_i);
          rst_ni = 1'b1;
        end
        @(negedge clk_i);
      end while (!completed_q);
    end

    psel_i    = 1'b0;
    penable_i = 1'b0;
    $display(
        "regs props, %0d converters: %0d writes accepted, %0d refused, %0d calibration reads, %0d at the longest wait, %0d resets, %0d setups in reset",
        NumConv, accepted_writes, refusals, cal_answers, long_waits, reset_cuts, late_setups);
    ok_o = (accepted_writes > Accesses / 20) && (refusals > Accesses / 10) &&
        (cal_answers > Accesses / 50) && (long_waits > 0) && (reset_cuts > 0) &&
        (late_setups > 0);
    done_o = 1'b1;
  end

endmodule

module mpsn_adcseq_regs_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] ok;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_adcseq_regs_props_harness #(
      .NumConv    (2),
      .NumChannels(2),
      .NumLasers  (2)
  ) u_small (
      .clk_i (clk),
      .done_o(done[0]),
      .ok_o  (ok[0])
  );

  mpsn_adcseq_regs_props_harness #(
      .NumConv    (8),
      .NumChannels(64),
      .NumLasers  (64)
  ) u_large (
      .clk_i (clk),
      .done_o(done[1]),
      .ok_o  (ok[1])
  );

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&ok) begin
      $display("TEST PASSED");
    end else begin
      $display(
          "too few accepted writes, refusals, calibration waits or resets to exercise the properties");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// =============================================================================
// mpsn_adcseq_cal.sv : Result pipeline with the calibration table
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_cal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv = 4,
    parameter int unsigned AdcW    = 12
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic       [NumConv+1:0] res_valid_i,
    input  result_t                  res_i           [NumConv+2],
    output logic       [NumConv+1:0] res_pop_o,
    input  logic                     host_rd_i,
    input  logic                     host_wr_i,
    input  logic       [   SrcW-1:0] host_index_i,
    input  cal_t                     host_wdata_i,
    input  logic                     host_flip_i,
    output logic                     host_rd_valid_o,
    output cal_entry_t               host_rd_data_o,
    output logic                     init_o,
    output logic                     lock_rsp_valid_o,
    output tag_t                     lock_rsp_tag_o,
    output logic       [   AdcW-1:0] lock_rsp_data_o,
    output logic                     lock_rsp_error_o,
    output logic                     safe_valid_o,
    output laser_t                   safe_laser_o,
    output logic                     safe_kind_o,
    output logic       [   AdcW-1:0] safe_data_o,
    output logic                     safe_error_o,
    output logic                     parity_o,
    output logic                     clamp_o,
    output logic                     lock_error_o,
    output logic                     scan_error_o,
    output logic                     idle_o
);

  localparam int unsigned NumSources = NumConv + 2;
  localparam int unsigned LockSource = NumConv;
  localparam int unsigned ScanSource = NumConv + 1;

  localparam int unsigned EntryW = $bits(cal_entry_t);
  localparam int unsigned HalfW = GainW / 2;
  localparam int unsigned PartialW = DiffW + HalfW;
  localparam int unsigned ScaledW = ProductW - GainFrac;
  localparam int unsigned RoundHalf = 1 << (GainFrac - 1);

  localparam logic [AdcW-1:0] FullScale = '1;

  // Cycles from a pop to the output registers
  localparam int unsigned Latency = 6;

  // ===========================================================================
  // Round-robin pick
  // ===========================================================================

  // Inputs above the last one picked go first
  logic    [NumSources-1:0] above_last_q;
  logic    [NumSources-1:0] above_last_d;
  logic    [NumSources-1:0] waiting_above;
  logic    [NumSources-1:0] candidates;
  logic    [NumSources-1:0] pick;
  logic                     pick_any;
  result_t                  picked;
  logic                     pipe_read;

  assign waiting_above = res_valid_i & above_last_q;
  assign candidates    = (waiting_above != '0) ? waiting_above : res_valid_i;
  assign pick          = candidates & (~candidates + 1'b1);
  assign pick_any      = res_valid_i != '0;
  assign res_pop_o     = pick;

  always_comb begin
    picked       = '0;
    above_last_d = '0;
    for (int i = 0; i < NumSources; i++) begin
      picked |= res_i[i] & {$bits(result_t) {pick[i]}};
      for (int j = i + 1; j < NumSources; j++) begin
        above_last_d[j] |= pick[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_last_q <= '1;
    end else if (pick_any) begin
      above_last_q <= above_last_d;
    end
  end

  // Error results skip the table
  assign pipe_read = pick_any && !picked.error;

  // ===========================================================================
  // Table initialization
  // ===========================================================================

  localparam cal_t InitCal = '{gain: GainOne, offset: '0};
  localparam cal_entry_t InitEntry = '{parity: ^InitCal, cal: InitCal};

  logic init_q;
  src_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      init_index_q <= '0;
    end else if (init_q) begin
      init_index_q <= init_index_q + 1'b1;
      if (init_index_q == src_t'(CalDepth - 1)) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_o = init_q;

  // ===========================================================================
  // Calibration table
  // ===========================================================================

  logic       host_take;
  logic       host_done_q;
  cal_entry_t host_entry;
  logic       table_wr;
  src_t       table_wr_addr;
  cal_entry_t table_wr_entry;
  logic       table_rd;
  src_t       table_rd_addr;
  cal_entry_t table_rd_entry;

  // A flipped write stores the parity inverted
  assign host_entry.parity = ^host_wdata_i ^ host_flip_i;
  assign host_entry.cal    = host_wdata_i;

  assign table_wr          = init_q || host_wr_i;
  assign table_wr_addr     = init_q ? init_index_q : host_index_i;
  assign table_wr_entry    = init_q ? InitEntry : host_entry;

  // The pipeline keeps the read port, and a host read takes the next free
  // cycle. The host holds its request through the answer cycle, so the
  // answer flop also blocks a second read of the same request.
  assign host_take         = host_rd_i && !pipe_read && !host_done_q;
  assign table_rd          = pipe_read || host_take;
  assign table_rd_addr     = pipe_read ? picked.src : host_index_i;

  mpsn_ram_1r1w #(
      .Depth(CalDepth),
      .Width(EntryW)
  ) u_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (table_wr),
      .wr_addr_i(table_wr_addr),
      .wr_data_i(table_wr_entry),
      .rd_en_i  (table_rd),
      .rd_addr_i(table_rd_addr),
      .rd_data_o(table_rd_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_done_q <= 1'b0;
    end else begin
      host_done_q <= host_take;
    end
  end

  assign host_rd_valid_o = host_done_q;
  assign host_rd_data_o  = table_rd_entry;

  // ===========================================================================
  // Stage 1: picked result
  // ===========================================================================

  logic    s1_valid_q;
  logic    s1_error_q;
  who_t    s1_who_q;
  sample_t s1_mean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_error_q <= 1'b0;
      s1_who_q   <= '0;
      s1_mean_q  <= '0;
    end else begin
      s1_valid_q <= pick_any;
      if (pick_any) begin
        s1_error_q <= picked.error;
        s1_who_q   <= picked.who;
        s1_mean_q  <= picked.mean;
      end
    end
  end

  // ===========================================================================
  // Stage 2: table entry
  // ===========================================================================

  logic       s2_valid_q;
  logic       s2_error_q;
  who_t       s2_who_q;
  sample_t    s2_mean_q;
  cal_entry_t s2_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_error_q <= 1'b0;
      s2_who_q   <= '0;
      s2_mean_q  <= '0;
      s2_entry_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_error_q <= s1_error_q;
        s2_who_q   <= s1_who_q;
        s2_mean_q  <= s1_mean_q;
      end
      if (s1_valid_q && !s1_error_q) begin
        s2_entry_q <= table_rd_entry;
      end
    end
  end

  // ===========================================================================
  // Stage 3: parity check and offset
  // ===========================================================================

  logic                    parity_bad;
  logic                    s2_good;
  logic signed [DiffW-1:0] difference;

  logic                    s3_valid_q;
  logic                    s3_error_q;
  who_t                    s3_who_q;
  logic signed [DiffW-1:0] s3_difference_q;
  logic        [GainW-1:0] s3_gain_q;
  logic                    parity_q;

  assign parity_bad = ^s2_entry_q;
  assign s2_good    = s2_valid_q && !s2_error_q && !parity_bad;
  assign difference = $signed({2'b00, s2_mean_q}) - DiffW'($signed(s2_entry_q.cal.offset));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q      <= 1'b0;
      s3_error_q      <= 1'b0;
      s3_who_q        <= '0;
      s3_difference_q <= '0;
      s3_gain_q       <= '0;
      parity_q        <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      parity_q   <= s2_valid_q && !s2_error_q && parity_bad;
      if (s2_valid_q) begin
        s3_error_q <= !s2_good;
        s3_who_q   <= s2_who_q;
      end
      if (s2_good) begin
        s3_difference_q <= difference;
        s3_gain_q       <= s2_entry_q.cal.gain;
      end
    end
  end

  assign parity_o = parity_q;

  // ===========================================================================
  // Stage 4: partial products
  // ===========================================================================

  // The gain is split in two bytes, so each multiplier is 18 by 8 bits
  logic        [     HalfW:0] gain_low;
  logic        [     HalfW:0] gain_high;
  logic signed [PartialW-1:0] partial_low;
  logic signed [PartialW-1:0] partial_high;
  logic                       s3_good;

  logic                       s4_valid_q;
  logic                       s4_error_q;
  who_t                       s4_who_q;
  logic signed [PartialW-1:0] s4_low_q;
  logic signed [PartialW-1:0] s4_high_q;

  assign s3_good      = s3_valid_q && !s3_error_q;
  assign gain_low     = {1'b0, s3_gain_q[HalfW-1:0]};
  assign gain_high    = {1'b0, s3_gain_q[GainW-1:HalfW]};
  assign partial_low  = PartialW'(s3_difference_q) * PartialW'($signed(gain_low));
  assign partial_high = PartialW'(s3_difference_q) * PartialW'($signed(gain_high));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_error_q <= 1'b0;
      s4_who_q   <= '0;
      s4_low_q   <= '0;
      s4_high_q  <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_error_q <= s3_error_q;
        s4_who_q   <= s3_who_q;
      end
      if (s3_good) begin
        s4_low_q  <= partial_low;
        s4_high_q <= partial_high;
      end
    end
  end

  // ===========================================================================
  // Stage 5: product
  // ===========================================================================

  logic signed [ProductW-1:0] product;
  logic                       s4_good;

  logic                       s5_valid_q;
  logic                       s5_error_q;
  who_t                       s5_who_q;
  logic signed [ProductW-1:0] s5_product_q;

  assign s4_good = s4_valid_q && !s4_error_q;
  assign product = (ProductW'(s4_high_q) <<< HalfW) + ProductW'(s4_low_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q   <= 1'b0;
      s5_error_q   <= 1'b0;
      s5_who_q     <= '0;
      s5_product_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_error_q <= s4_error_q;
        s5_who_q   <= s4_who_q;
      end
      if (s4_good) begin
        s5_product_q <= product;
      end
    end
  end

  // ===========================================================================
  // Rounding and clamp
  // ===========================================================================

  logic signed [ProductW-1:0] rounded;
  logic signed [ ScaledW-1:0] scaled;
  logic                       below;
  logic                       above;
  logic        [    AdcW-1:0] sample;
  logic        [    AdcW-1:0] port_data;
  logic                       to_lock;
  logic                       to_safe;
  scan_entry_t                safe_id;

  assign rounded   = s5_product_q + ProductW'(RoundHalf);
  assign scaled    = rounded[ProductW-1:GainFrac];
  assign below     = scaled[ScaledW-1];
  assign above     = !below && (scaled[ScaledW-2:AdcW] != '0);
  assign sample    = below ? '0 : (above ? FullScale : scaled[AdcW-1:0]);
  assign port_data = s5_error_q ? '0 : sample;
  assign to_lock   = s5_valid_q && (s5_who_q.client == ClientLock);
  assign to_safe   = s5_valid_q && (s5_who_q.client == ClientSafety);

  // A safety id is {0, kind, laser}, the layout of a scan entry
  assign safe_id   = scan_entry_t'(s5_who_q.id[$bits(scan_entry_t)-1:0]);

  logic unused_fraction;

  assign unused_fraction = ^rounded[GainFrac-1:0];

  // ===========================================================================
  // Output registers
  // ===========================================================================

  logic              lock_valid_q;
  tag_t              lock_tag_q;
  logic   [AdcW-1:0] lock_data_q;
  logic              lock_flag_q;
  logic              safe_valid_q;
  laser_t            safe_laser_q;
  kind_e             safe_kind_q;
  logic   [AdcW-1:0] safe_data_q;
  logic              safe_flag_q;
  logic              clamp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= 1'b0;
      lock_tag_q   <= '0;
      lock_data_q  <= '0;
      lock_flag_q  <= 1'b0;
      safe_valid_q <= 1'b0;
      safe_laser_q <= '0;
      safe_kind_q  <= KindPower;
      safe_data_q  <= '0;
      safe_flag_q  <= 1'b0;
      clamp_q      <= 1'b0;
    end else begin
      lock_valid_q <= to_lock;
      safe_valid_q <= to_safe;
      clamp_q      <= s5_valid_q && !s5_error_q && (below || above);
      if (to_lock) begin
        lock_tag_q  <= s5_who_q.id;
        lock_data_q <= port_data;
        lock_flag_q <= s5_error_q;
      end
      if (to_safe) begin
        safe_laser_q <= safe_id.laser;
        safe_kind_q  <= safe_id.kind;
        safe_data_q  <= port_data;
        safe_flag_q  <= s5_error_q;
      end
    end
  end

  assign lock_rsp_valid_o = lock_valid_q;
  assign lock_rsp_tag_o = lock_tag_q;
  assign lock_rsp_data_o = lock_data_q;
  assign lock_rsp_error_o = lock_flag_q;
  assign safe_valid_o = safe_valid_q;
  assign safe_laser_o = safe_laser_q;
  assign safe_kind_o = safe_kind_q;
  assign safe_data_o = safe_data_q;
  assign safe_error_o = safe_flag_q;

  assign clamp_o = clamp_q;
  assign lock_error_o = lock_valid_q && lock_flag_q;
  assign scan_error_o = safe_valid_q && safe_flag_q;

  assign idle_o = !(s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q ||
                    lock_valid_q || safe_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_num_conv, NumConv >= 1 && NumConv <= MaxConv)
  `MPSN_ASSERT_INIT(c_adc_width, AdcW >= 10 && AdcW <= SampleW)
  `MPSN_ASSERT_INIT(c_entry_width, EntryW == 1 + OffsetW + GainW)

  `MPSN_ASSERT_KNOWN(a_valid_known, res_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_picked_known, pick_any ? {picked.who, picked.src, picked.error} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_host_known, {host_rd_i, host_wr_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {res_pop_o, lock_rsp_valid_o, safe_valid_o, host_rd_valid_o,
                                       init_o, parity_o, clamp_o, idle_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_lock_data_known,
                     lock_rsp_valid_o ? {lock_rsp_data_o, lock_rsp_error_o} : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_safe_data_known, safe_valid_o ? {safe_data_o, safe_error_o} : '0, clk_i,
                     rst_ni)

  // Sources
  `MPSN_ASSERT(a_pop_one_hot, $onehot0(res_pop_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_waiting, (res_pop_o & ~res_valid_i) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_when_waiting, res_valid_i != '0 |-> res_pop_o != '0, clk_i, rst_ni)
  // The error queues hold error results of their own client
  `MPSN_ASSERT(a_lock_queue_error, res_valid_i[LockSource] |-> res_i[LockSource].error, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_scan_queue_error, res_valid_i[ScanSource] |-> res_i[ScanSource].error, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_lock_queue_client,
               res_valid_i[LockSource] |-> res_i[LockSource].who.client == ClientLock, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_scan_queue_client,
               res_valid_i[ScanSource] |-> res_i[ScanSource].who.client == ClientSafety, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_mean_in_range, pick_any && !picked.error |-> 32'(picked.mean) < (1 << AdcW),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_safety_id,
               pick_any && picked.who.client == ClientSafety |-> !picked.who.id[TagW-1], clk_i,
               rst_ni)

  // Table and host
  `MPSN_ASSERT(a_no_read_in_init, pipe_read |-> !init_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_rd_after_init, host_rd_i |-> !init_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_wr_alone, host_wr_i |-> !init_q && !table_rd, clk_i, rst_ni)
  `MPSN_ASSERT(a_host_rd_held,
               host_rd_i && !host_rd_valid_o |=> host_rd_i && $stable(host_index_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_host_answer, host_rd_valid_o |-> host_rd_i, clk_i, rst_ni)

  // Ports
  `MPSN_ASSERT(a_pop_leaves, pick_any |-> ##Latency(lock_rsp_valid_o || safe_valid_o), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_one_port, !(lock_rsp_valid_o && safe_valid_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_lock_error_zero, lock_rsp_valid_o && lock_rsp_error_o |-> lock_rsp_data_o == '0,
               clk_i, rst_ni)
  `MPSN_ASSERT(a_safe_error_zero, safe_valid_o && safe_error_o |-> safe_data_o == '0, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_clamp_good,
      clamp_o |-> (lock_rsp_valid_o && !lock_rsp_error_o) || (safe_valid_o && !safe_error_o),
      clk_i, rst_ni)
  `MPSN_ASSERT(a_parity_counted, parity_o |-> ##(Latency-3) (lock_error_o || scan_error_o), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_idle_empty, idle_o |-> !lock_rsp_valid_o && !safe_valid_o, clk_i, rst_ni)

endmodule

// =============================================================================
// mpsn_tb_pkg.sv : testbench packet checks, logs and controls
// =============================================================================

package mpsn_tb_pkg;

  import mpsn_pkg::*;

  // ===========================================================================
  // Sizes and clocks
  // ===========================================================================

  localparam int MaxNodes     = 64;
  localparam int MaxLinks     = MaxNodes + 1;
  localparam int CoreHalfPs   = 1111;
  localparam int InstHalfPs   = 4444;
  localparam int PktLen       = 16;

  // Probe packets are sent as host 2, which no port of this build drives
  localparam int ProbeHost    = 2;

  typedef logic [8*PktLen-1:0] pkt_bits_t;
  typedef logic [39:0]         hdr_bits_t;

  // ===========================================================================
  // Instrument register layout of every node
  // ===========================================================================

  localparam logic [14:0] InstDacBase    = 15'h000;
  localparam logic [14:0] InstDacOutBase = 15'h010;
  localparam logic [14:0] InstAdcCtrl    = 15'h020;
  localparam logic [14:0] InstAdcData    = 15'h021;
  localparam logic [14:0] InstStatus     = 15'h030;
  localparam logic [14:0] InstHeater     = 15'h040;
  localparam logic [14:0] InstMonitor    = 15'h041;
  localparam logic [14:0] InstThermal    = 15'h042;
  localparam logic [14:0] InstTiaGain    = 15'h050;
  localparam logic [14:0] InstHwCount    = 15'h060;
  localparam logic [14:0] InstScratch    = 15'h100;
  localparam int          InstScratchLen = 256;
  localparam int          InstDacCount   = 16;

  function automatic logic [31:0] inst_scratch_init(int ring, int node, int index);
    return 32'h5C00_0000 ^ (ring << 22) ^ (node << 14) ^ (index * 32'h0000_9E37);
  endfunction

  // ===========================================================================
  // Global state
  // ===========================================================================

  longint unsigned cycle;
  int              error_count;
  int              warn_count;
  int              ring_nodes [NumRings];
  bit              verbose;

  function automatic void tb_error(string msg);
    error_count++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_note(string msg);
    $display("NOTE    [%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_debug(string msg);
    if (verbose) begin
      $display("DEBUG   [%0d] %s", cycle, msg);
    end
  endfunction

  // ===========================================================================
  // Instrument access log
  // ===========================================================================

  typedef struct {
    bit              write;
    logic [14:0]     addr;
    logic [31:0]     data;
    logic [31:0]     prev;
    bit              side_effect;
    longint unsigned at;
  } inst_access_t;

  inst_access_t inst_log [NumRings][MaxNodes][$];

  // ===========================================================================
  // Node and instrument controls
  // ===========================================================================

  bit node_rst_hold  [NumRings][MaxNodes];
  bit inst_rst_hold  [NumRings][MaxNodes];
  bit inst_clk_stop  [NumRings][MaxNodes];
  int inst_ack_delay [NumRings][MaxNodes];
  bit inst_req_high  [NumRings][MaxNodes];
  int inst_ack_max;
  bit hw_count_run;

  // ===========================================================================
  // Link fault controls
  // ===========================================================================

  // Link l of a ring feeds node l; link NumNodes of the ring feeds the
  // controller receiver. Commands take effect when their counter changes.
  typedef struct {
    int unsigned flip_every;
    int          base_delay;
    int unsigned garbage_cmd;
    int unsigned garbage_len;
    int unsigned stall_cmd;
    int unsigned stall_len;
    int unsigned slip_cmd;
    int          slip_dir;
    int unsigned corrupt_cmd;
    int          corrupt_offset;
    int          corrupt_kind;
    int          corrupt_node;
    bit          probe;
  } link_ctl_t;

  link_ctl_t       link_ctl        [NumRings][MaxLinks];
  int unsigned     link_flips      [NumRings][MaxLinks];
  int unsigned     link_corrupted  [NumRings][MaxLinks];
  longint unsigned link_fault_end  [NumRings][MaxLinks];
  longint unsigned probe_first_conv  [NumRings][MaxNodes];
  longint unsigned probe_last_unconv [NumRings][MaxNodes];
  int unsigned     probe_seen        [NumRings][MaxNodes];

  // Ring-wide rate, one corrupted byte per N ring bytes, spread over links
  int unsigned ring_flip_every [NumRings];

  // ===========================================================================
  // Packet monitor records
  // ===========================================================================

  typedef struct {
    hdr_t            hdr;
    logic [63:0]     plain;
    bit              crc_ok;
    longint unsigned at;
    longint unsigned serial;
  } mon_pkt_t;

  mon_pkt_t        tx_req  [NumRings][MaxNodes][$];
  longint unsigned tx_serial [NumRings][MaxNodes];
  mon_pkt_t tx_bc   [NumRings][$];
  mon_pkt_t rx_fin  [NumRings][MaxNodes][$];
  int unsigned rx_bad_crc   [NumRings];
  int unsigned rx_finals    [NumRings];
  int unsigned rx_pending   [NumRings];
  int unsigned rx_unserved  [NumRings];
  longint unsigned ring_trip_max [NumRings];

  // ===========================================================================
  // Phase starts and host completions, from the latency probes
  // ===========================================================================

  typedef struct {
    int              host;
    int              ticket;
    bit              sync;
    int              tag;
    longint unsigned at;
  } phase_start_t;

  typedef struct {
    int              ring;
    int              ticket;
    int              code;
    longint unsigned at;
  } host_arrival_t;

  bit            probes_bound = 1'b0;
  phase_start_t  phase_starts  [NumRings][$];
  host_arrival_t host_arrivals [NumHosts][$];

  // ===========================================================================
  // Check functions, written independently of the design package
  // ===========================================================================

  function automatic logic [7:0] tb_crc8_raw(hdr_bits_t hdr);
    logic [7:0] r;
    logic       fb;
    r = 8'h00;
    for (int i = 39; i >= 0; i--) begin
      fb = r[7] ^ hdr[i];
      r  = {r[6:0], 1'b0};
      if (fb) begin
        r = r ^ 8'h07;
      end
    end
    return r;
  endfunction

  function automatic logic [7:0] tb_hec(hdr_bits_t hdr);
    return tb_crc8_raw(hdr) ^ 8'h55;
  endfunction

  function automatic logic [15:0] tb_crc16_step(logic [15:0] r, logic bit_in);
    logic fb;
    fb = r[15] ^ bit_in;
    r  = {r[14:0], 1'b0};
    if (fb) begin
      r = r ^ 16'h1021;
    end
    return r;
  endfunction

  function automatic logic [15:0] tb_crc16_seed(hdr_bits_t hdr);
    logic [15:0] r;
    hdr_bits_t   h;
    h          = hdr;
    r          = 16'hFFFF;
    for (int i = 39; i >= 0; i--) begin
      r = tb_crc16_step(r, h[i]);
    end
    return r;
  endfunction

  function automatic logic [15:0] tb_crc16_pay(logic [15:0] seed, logic [63:0] pay);
    logic [15:0] r;
    r = seed;
    for (int i = 63; i >= 0; i--) begin
      r = tb_crc16_step(r, pay[i]);
    end
    return r;
  endfunction

  function automatic logic [63:0] tb_key(logic [15:0] seed);
    logic [15:0] s;
    logic [63:0] k;
    s = seed;
    for (int i = 0; i < 64; i++) begin
      k[63-i] = s[13];
      s       = tb_crc16_step(s, s[13]);
    end
    return k;
  endfunction

  function automatic hdr_bits_t tb_hdr(int kind, int node, int tag, int host, int op,
                                       int retry, int seq, int addr);
    hdr_bits_t h;
    h[39:38] = kind[1:0];
    h[37:32] = node[5:0];
    h[31:28] = tag[3:0];
    h[27:26] = host[1:0];
    h[25:24] = op[1:0];
    h[23]    = retry[0];
    h[22:16] = seq[6:0];
    h[15:0]  = addr[15:0];
    return h;
  endfunction

  function automatic pkt_bits_t tb_build(hdr_bits_t hdr, logic [63:0] plain);
    logic [15:0] seed;
    logic [63:0] wire_pay;
    seed     = tb_crc16_seed(hdr);
    wire_pay = plain ^ tb_key(seed);
    return {hdr, tb_hec(hdr), wire_pay, tb_crc16_pay(seed, wire_pay)};
  endfunction

  function automatic logic [63:0] tb_rsp_plain(bit fin, int code, bit effect, bit replay,
                                               logic [31:0] data);
    return {fin, code[3:0], effect, replay, 1'b0, 8'h00, data, 16'h0000};
  endfunction

  function automatic bit tb_hec_ok(pkt_bits_t p);
    return tb_hec(p[127:88]) == p[87:80];
  endfunction

  // Descrambles and checks a whole packet
  function automatic void tb_parse(pkt_bits_t p, output hdr_t hdr, output logic [63:0] plain,
                                   output bit hec_ok, output bit crc_ok);
    logic [15:0] seed;
    hdr    = hdr_t'(p[127:88]);
    hec_ok = tb_hec(p[127:88]) == p[87:80];
    seed   = tb_crc16_seed(p[127:88]);
    crc_ok = tb_crc16_pay(seed, p[79:16]) == p[15:0];
    plain  = p[79:16] ^ tb_key(seed);
  endfunction

  function automatic logic [7:0] pkt_byte(pkt_bits_t p, int i);
    return p[127-8*i-:8];
  endfunction

  // Idle packet, vector V1
  function automatic pkt_bits_t tb_idle();
    return tb_build(40'h0, 64'h0);
  endfunction

  // ===========================================================================
  // Reporting helpers
  // ===========================================================================

  function automatic string hdr_str(hdr_t h);
    return $sformatf("kind %0d node %0d tag %0d host %0d op %0d retry %0d seq %0d addr %04h",
                     h.kind, h.node, h.tag, h.host, h.op, h.retry, h.seq, h.addr);
  endfunction

endpackage

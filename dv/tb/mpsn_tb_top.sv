// =============================================================================
// mpsn_tb_top.sv : controller, four rings of nodes and instruments
// =============================================================================

module mpsn_tb_top #(
  parameter int Nodes0 = 4,
  parameter int Nodes1 = 4,
  parameter int Nodes2 = 4,
  parameter int Nodes3 = 4
);

  timeunit 1ps;
  timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_tb_pkg::*;
  import mpsn_ref_pkg::*;
  import mpsn_tb_env_pkg::*;
  import mpsn_pair_pkg::*;

  // ===========================================================================
  // Clocks and resets
  // ===========================================================================

  logic clk;
  logic tck;
  logic por_n;
  logic core_rst_hold;
  logic rst_n;
  logic tap_rst_n;

  initial begin
    clk = 1'b0;
    forever #(CoreHalfPs) clk = ~clk;
  end

  mpsn_jtag_if jtag_if (
    .tck(tck)
  );

  // TCK at 50 MHz
  initial begin
    tck = 1'b0;
    forever #(10000) tck = ~tck;
  end

  assign rst_n     = por_n & ~core_rst_hold;
  assign tap_rst_n = por_n & jtag_if.trst_n;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Controller
  // ===========================================================================

  mpsn_apb_if apb_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic [NumRings-1:0][7:0] ring_tx;
  logic [NumRings-1:0][7:0] ring_rx;
  logic                     tdo;
  logic                     tdo_en;
  logic                     irq;

  mpsn_ctrl u_ctrl (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .paddr_i       (apb_if.paddr),
    .psel_i        (apb_if.psel),
    .penable_i     (apb_if.penable),
    .pwrite_i      (apb_if.pwrite),
    .pwdata_i      (apb_if.pwdata),
    .pstrb_i       (apb_if.pstrb),
    .pprot_i       (apb_if.pprot),
    .prdata_o      (apb_if.prdata),
    .pready_o      (apb_if.pready),
    .pslverr_o     (apb_if.pslverr),
    .tck_i         (tck),
    .trst_ni       (tap_rst_n),
    .tms_i         (jtag_if.tms),
    .tdi_i         (jtag_if.tdi),
    .tdo_o         (tdo),
    .tdo_en_o      (tdo_en),
    .ring_tx_data_o(ring_tx),
    .ring_rx_data_i(ring_rx),
    .irq_o         (irq)
  );

  // ===========================================================================
  // Rings
  // ===========================================================================

  assign jtag_if.tdo    = tdo;
  assign jtag_if.tdo_en = tdo_en;

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    localparam int N = (r == 0) ? Nodes0 : (r == 1) ? Nodes1 : (r == 2) ? Nodes2 : Nodes3;

    // raw[l] enters link l, fed[l] leaves it
    logic [7:0] raw [N+1];
    logic [7:0] fed [N+1];

    assign raw[0]     = ring_tx[r];
    assign ring_rx[r] = fed[N];

    for (genvar l = 0; l <= N; l++) begin : g_link
      mpsn_link_fault #(
        .Ring (r),
        .Link (l),
        .Nodes(N)
      ) u_link (
        .clk_i (clk),
        .data_i(raw[l]),
        .data_o(fed[l])
      );
    end

    for (genvar n = 0; n < N; n++) begin : g_node
      localparam int PhasePs = ((r * 64 + n) * 1237) % 8888;
      localparam int HalfPs  = InstHalfPs + ((r * 7 + n) % 5) - 2;

      logic        inst_clk;
      logic        node_rst_n;
      logic        inst_rst_n;
      logic        inst_req;
      logic        inst_write;
      logic [14:0] inst_addr;
      logic [31:0] inst_wdata;
      logic        inst_ack;
      logic [31:0] inst_rdata;
      logic        inst_side_effect;

      // Instrument clock, stopped at its current level on request
      initial begin
        inst_clk = 1'b0;
        #(PhasePs + 1);
        forever begin
          #(HalfPs);
          if (!inst_clk_stop[r][n]) begin
            inst_clk = ~inst_clk;
          end
        end
      end

      assign node_rst_n = por_n & ~node_rst_hold[r][n];
      assign inst_rst_n = por_n & ~inst_rst_hold[r][n];

      mpsn_node u_node (
        .clk_i             (clk),
        .rst_ni            (node_rst_n),
        .node_id_i         (6'(n)),
        .ring_data_i       (fed[n]),
        .ring_data_o       (raw[n+1]),
        .inst_clk_i        (inst_clk),
        .inst_rst_ni       (inst_rst_n),
        .inst_req_o        (inst_req),
        .inst_write_o      (inst_write),
        .inst_addr_o       (inst_addr),
        .inst_wdata_o      (inst_wdata),
        .inst_ack_i        (inst_ack),
        .inst_rdata_i      (inst_rdata),
        .inst_side_effect_i(inst_side_effect)
      );

      mpsn_inst_model #(
        .Ring(r),
        .Node(n)
      ) u_inst (
        .clk_i        (inst_clk),
        .rst_ni       (inst_rst_n),
        .req_i        (inst_req),
        .write_i      (inst_write),
        .addr_i       (inst_addr),
        .wdata_i      (inst_wdata),
        .ack_o        (inst_ack),
        .rdata_o      (inst_rdata),
        .side_effect_o(inst_side_effect)
      );
    end

    mpsn_ring_mon #(
      .Ring(r)
    ) u_mon (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tx_i  (ring_tx[r]),
      .rx_i  (ring_rx[r])
    );
  end

  // ===========================================================================
  // Port assertions
  // ===========================================================================

  // Each reset check starts at the second edge of a reset, because a run that
  // starts from a random state with the reset already low has no reset edge.
  bit reset_held = 1'b0;

  always @(posedge clk) begin
    reset_held <= !rst_n;
  end

  a_ready_in_reset: assert property (@(posedge clk) !rst_n && reset_held |-> !apb_if.pready)
    else tb_error("pready_o high while the core is in reset");

  a_tx_in_reset: assert property (@(posedge clk) !rst_n && reset_held |-> ring_tx == '0)
    else tb_error("ring transmit bytes not zero while the core is in reset");

  a_apb_known: assert property (@(posedge clk) (rst_n && apb_if.psel && apb_if.penable)
                                 |-> !$isunknown(apb_if.pready))
    else tb_error("pready_o unknown in an access phase");

  a_tdo_known: assert property (@(posedge tck) tap_rst_n && tdo_en |-> !$isunknown(tdo))
    else tb_error("tdo_o unknown while tdo_en_o is high");

  // ===========================================================================
  // Test control
  // ===========================================================================

  mpsn_env         env;
  string           test_name;
  longint unsigned watchdog;
  int              seed;

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) begin
      watchdog = 3_000_000;
    end
    @(posedge clk);
    wait (cycle >= watchdog);
    tb_error($sformatf("watchdog expired after %0d cycles", watchdog));
    $error("test failed by the cycle watchdog");
    $display("TEST FAILED");
    $finish;
  end

  `include "mpsn_tests.svh"

  initial begin
    cycle         = 0;
    error_count   = 0;
    warn_count    = 0;
    verbose       = $test$plusargs("VERBOSE");
    inst_ack_max  = 3;
    hw_count_run  = 1'b0;
    por_n         = 1'b1;
    core_rst_hold = 1'b0;
    ring_nodes[0] = Nodes0;
    ring_nodes[1] = Nodes1;
    ring_nodes[2] = Nodes2;
    ring_nodes[3] = Nodes3;
    for (int r = 0; r < NumRings; r++) begin
      ring_flip_every[r] = 0;
      rx_bad_crc[r]      = 0;
      rx_finals[r]       = 0;
      rx_pending[r]      = 0;
      rx_unserved[r]     = 0;
      ring_trip_max[r]   = 0;
      for (int n = 0; n < MaxNodes; n++) begin
        node_rst_hold[r][n]     = 1'b0;
        inst_rst_hold[r][n]     = 1'b0;
        inst_clk_stop[r][n]     = 1'b0;
        inst_ack_delay[r][n]    = -1;
        probe_first_conv[r][n]  = 0;
        probe_last_unconv[r][n] = 0;
        probe_seen[r][n]        = 0;
      end
      for (int l = 0; l < MaxLinks; l++) begin
        link_ctl[r][l]       = '{default: 0};
        link_ctl[r][l].corrupt_node = -1;
        link_flips[r][l]     = 0;
        link_corrupted[r][l] = 0;
        link_fault_end[r][l] = 0;
      end
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "directed";
    end
    env = new(apb_if, jtag_if);
    jtag_if.trst_n = 1'b1;
    jtag_if.tms    = 1'b1;
    jtag_if.tdi    = 1'b0;
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = 32'h0;
    apb_if.pwdata  = 32'h0;
    apb_if.pstrb   = 4'h0;
    apb_if.pprot   = 3'h0;

    // Link set-up that must hold from reset
    pair_reset();
    setup_links(test_name);
    setup_pair_links(test_name);

    // Reset is asserted with an edge, so asynchronous resets act before the
    // first clock edge
    #1;
    por_n = 1'b0;

    repeat (20) @(posedge clk);
    por_n = 1'b1;
    env.apb.reset_end = cycle;
    $display("NOTE    test %s, rings of %0d %0d %0d %0d nodes", test_name, Nodes0, Nodes1,
             Nodes2, Nodes3);

    run_test(test_name);

    env.final_checks();
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", error_count);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

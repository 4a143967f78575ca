// =============================================================================
// mpsn_seq_build_tb.sv : sequencer registers with and without the sequencer
// =============================================================================

`timescale 1ns / 1ps

module mpsn_seq_build_tb;

  import mpsn_pkg::*;

  localparam int NumBuilds = 2;
  localparam int WatchdogCycles = 20000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // One controller without the sequencer, one with it
  // ===========================================================================

  logic  [NumBuilds-1:0][31:0] paddr;
  logic  [NumBuilds-1:0]       psel;
  logic  [NumBuilds-1:0]       penable;
  logic  [NumBuilds-1:0]       pwrite;
  word_t [NumBuilds-1:0]       pwdata;
  word_t [NumBuilds-1:0]       prdata;
  logic  [NumBuilds-1:0]       pready;
  logic  [NumBuilds-1:0]       pslverr;
  logic  [NumBuilds-1:0]       irq;

  for (genvar b = 0; b < NumBuilds; b++) begin : g_build
    byte_t [NumRings-1:0] ring_data;
    logic                 tdo;
    logic                 tdo_en;

    mpsn_ctrl #(
        .SeqEnable(b == 1)
    ) u_ctrl (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .paddr_i       (paddr[b]),
        .psel_i        (psel[b]),
        .penable_i     (penable[b]),
        .pwrite_i      (pwrite[b]),
        .pwdata_i      (pwdata[b]),
        .pstrb_i       (4'hF),
        .pprot_i       (3'b000),
        .prdata_o      (prdata[b]),
        .pready_o      (pready[b]),
        .pslverr_o     (pslverr[b]),
        .tck_i         (1'b0),
        .trst_ni       (rst_n),
        .tms_i         (1'b1),
        .tdi_i         (1'b0),
        .tdo_o         (tdo),
        .tdo_en_o      (tdo_en),
        .ring_tx_data_o(ring_data),
        .ring_rx_data_i(ring_data),
        .irq_o         (irq[b])
    );
  end

  // ===========================================================================
  // APB master
  // ===========================================================================

  int errors;
  int cycle;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("ERROR   [%0d] watchdog expired", cycle);
      $display("TEST FAILED");
      $error("watchdog");
      $finish;
    end
  end

  task automatic apb_xfer(input int b, input logic write, input logic [31:0] addr,
                          input word_t wdata, output word_t rdata);
    int waits;
    @(negedge clk);
    psel[b]    = 1'b1;
    penable[b] = 1'b0;
    pwrite[b]  = write;
    paddr[b]   = addr;
    pwdata[b]  = wdata;
    @(negedge clk);
    penable[b] = 1'b1;
    waits      = 0;
    while (!pready[b] && waits < 4) begin
      @(negedge clk);
      waits++;
    end
    if (!pready[b]) fail($sformatf("build %0d: no PREADY at %h", b, addr));
    if (pslverr[b]) fail($sformatf("build %0d: PSLVERR at %h", b, addr));
    rdata = prdata[b];
    @(posedge clk);
    psel[b]    <= 1'b0;
    penable[b] <= 1'b0;
  endtask

  task automatic check(input int b, input logic [31:0] addr, input word_t want);
    word_t got;
    apb_xfer(b, 1'b0, addr, '0, got);
    if (got !== want) fail($sformatf("build %0d: read %h at %h, expected %h", b, got, addr, want));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    word_t unused_rdata;
    errors  = 0;
    cycle   = 0;
    psel    = '0;
    penable = '0;
    pwrite  = '0;
    paddr   = '0;
    pwdata  = '0;
    // A falling edge at time 1 resets flops that start at a random value
    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int b = 0; b < NumBuilds; b++) begin
      word_t build;
      apb_xfer(b, 1'b0, 32'h004, '0, build);
      if (build[1] != (b == 1)) fail($sformatf("build %0d: BUILD %h", b, build));

      // Writes to every sequencer register, then reads
      apb_xfer(b, 1'b1, 32'h304, 32'h0000_0400, unused_rdata);
      for (int offset = 'h400; offset < 'h440; offset += 4) begin
        if (offset != 'h400 && offset != 'h424) begin
          apb_xfer(b, 1'b1, 32'(offset), 32'h0003_0002, unused_rdata);
        end
      end
      for (int offset = 'h400; offset < 'h440; offset += 4) begin
        word_t want;
        want = '0;
        if (b == 1) begin
          case (offset)
            'h408: want = 32'h0003_0002;
            'h40C: want = 32'h0000_0002;
            'h410, 'h414, 'h418, 'h41C, 'h420: want = 32'h0003_0002;
            default: want = '0;
          endcase
        end
        check(b, 32'(offset), want);
      end
      check(b, 32'hFFC, 32'h0);
      check(b, 32'h300, 32'h0);
      if (irq[b]) fail($sformatf("build %0d: interrupt without a list", b));
    end

    $display("INFO    %0d cycles", cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("test failed");
    end
    $finish;
  end

endmodule

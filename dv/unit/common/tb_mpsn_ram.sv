// =============================================================================
// tb_mpsn_ram.sv : Random access test of the RAM wrappers
// =============================================================================

// One wrapper under random reads and writes, checked against an array
module tb_mpsn_ram_harness #(
    parameter int unsigned Depth   = 512,
    parameter int unsigned Width   = 128,
    parameter bit          TwoPort = 1'b0,
    parameter int unsigned Cycles  = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = $clog2(Depth);

  logic             rst_n;
  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rdata;

  if (TwoPort) begin : g_1r1w
    mpsn_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i    (clk_i),
        .rst_ni   (rst_n),
        .wr_en_i  (req && we),
        .wr_addr_i(addr),
        .wr_data_i(wdata),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rdata)
    );
  end else begin : g_1p
    mpsn_ram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_n),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // ===========================================================================
  // Reference array and checks
  // ===========================================================================

  logic [Width-1:0] model          [Depth];
  logic [Width-1:0] expected;
  bit               expected_valid;
  int               errors;
  int               reads;
  int               collisions;

  function automatic void fail(string text);
    errors++;
    $error("[%0t] ram %0dx%0d%s: %s", $time, Depth, Width, TwoPort ? " 1r1w" : "", text);
  endfunction

  // Read data holds from the cycle after a read until the next read
  always @(posedge clk_i) begin
    if (rst_n && expected_valid && rdata !== expected) begin
      fail($sformatf("read %h, expected %h", rdata, expected));
    end
    if (!rst_n) begin
      expected_valid = 1'b0;
    end else begin
      if (TwoPort ? rd_en : (req && !we)) begin
        expected       = model[TwoPort?rd_addr : addr];
        expected_valid = 1'b1;
        reads++;
        if (TwoPort && req && we && addr == rd_addr) begin
          collisions++;
        end
      end
      if (req && we) begin
        model[addr] = wdata;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  initial begin
    errors         = 0;
    reads          = 0;
    collisions     = 0;
    expected_valid = 1'b0;
    done_o         = 1'b0;
    req            = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    rd_en          = 1'b0;
    rd_addr        = '0;
    rst_n          = 1'b1;

    #0.1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    // Fill every word, so that no read returns an unwritten word
    for (int unsigned word = 0; word < Depth; word++) begin
      req   = 1'b1;
      we    = 1'b1;
      addr  = AddrW'(word);
      wdata = random_word();
      @(negedge clk_i);
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      req     = $urandom_range(99) < 70;
      we      = 1'($urandom_range(1));
      addr    = AddrW'($urandom_range(Depth - 1));
      wdata   = random_word();
      rd_en   = TwoPort && $urandom_range(99) < 60;
      rd_addr = ($urandom_range(3) == 0) ? addr : AddrW'($urandom_range(Depth - 1));

      // A reset now and then, held across a rising edge
      if (cycle % 5000 == 4000) begin
        req   = 1'b0;
        rd_en = 1'b0;
        rst_n = 1'b0;
        repeat (2) @(negedge clk_i);
        rst_n = 1'b1;
      end
      @(negedge clk_i);
    end
    req   = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk_i);

    if (reads < Cycles / 4 || (TwoPort && collisions == 0)) begin
      fail($sformatf("only %0d reads and %0d collisions", reads, collisions));
    end
    $display("ram %0dx%0d%s: %0d reads, %0d same-word reads and writes", Depth, Width,
             TwoPort ? " 1r1w" : "", reads, collisions);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule

module tb_mpsn_ram;

  localparam int unsigned Harnesses = 7;

  logic                 clk;
  logic [Harnesses-1:0] done;
  int                   errors[Harnesses];

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  // Sizes that map to fakeram_256x128, fakeram_256x64 with a padded column,
  // flops, and fakeregfile_128x64 banks, when the macros are selected
  tb_mpsn_ram_harness #(
      .Depth(512),
      .Width(128)
  ) u_1p_wide (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_mpsn_ram_harness #(
      .Depth(512),
      .Width(40)
  ) u_1p_narrow (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_mpsn_ram_harness #(
      .Depth(100),
      .Width(24)
  ) u_1p_small (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  tb_mpsn_ram_harness #(
      .Depth  (512),
      .Width  (80),
      .TwoPort(1'b1)
  ) u_1r1w_wide (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3])
  );

  tb_mpsn_ram_harness #(
      .Depth  (100),
      .Width  (40),
      .TwoPort(1'b1)
  ) u_1r1w_small (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4])
  );

  // A shallow wide array in one bank row, and three rows of register files
  tb_mpsn_ram_harness #(
      .Depth(64),
      .Width(128)
  ) u_1p_shallow (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5])
  );

  tb_mpsn_ram_harness #(
      .Depth  (300),
      .Width  (64),
      .TwoPort(1'b1)
  ) u_1r1w_rows (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6])
  );

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule

// =============================================================================
// mpsn_node_insert_drops_tb.sv : Insertion limit drop count of a node
// =============================================================================

// Responses are loaded into the insertion slots of mpsn_node_insert while the
// ring offers no packet boundary, so none can be inserted. Every response
// that is not replaced must then be dropped exactly once, no earlier than
// INSERT_LIMIT cycles after it was loaded and within two cycles after that.
module mpsn_node_insert_drops_tb;

  timeunit 1ps; timeprecision 1ps;

  import mpsn_pkg::*;
  import mpsn_node_pkg::*;

  localparam int CorePeriod = 2222;
  localparam int Rounds     = 400;
  localparam int Slack      = 2;
  localparam int Watchdog   = 200000;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  byte_t        ring_byte;
  byte_t        ring_out;
  logic         load_valid;
  host_t        load_host;
  insert_slot_t load_slot;
  logic  [15:0] insert_limit;
  logic  [ 1:0] insert_drops;

  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = !clk;
  end

  mpsn_node_insert u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .byte_i        (ring_byte),
      .boundary_i    (1'b0),
      .last_good_i   (1'b0),
      .drop_i        (1'b0),
      .data_o        (ring_out),
      .load_valid_i  (load_valid),
      .load_host_i   (load_host),
      .load_slot_i   (load_slot),
      .flush_valid_i (1'b0),
      .flush_host_i  ('0),
      .insert_limit_i(insert_limit),
      .insert_drops_o(insert_drops)
  );

  // ===========================================================================
  // Model and checks
  // ===========================================================================

  int      errors;
  int      cycle;
  int      seen_drops;
  int      loaded_at    [NumHosts];
  bit      waiting      [NumHosts];
  int      expected_drops;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Drops are counted as they leave the unit, and a drop is due for a host
  // only inside its window after the limit.
  always @(posedge clk) begin
    if (rst_n) begin
      int due;
      due = 0;
      for (int h = 0; h < NumHosts; h++) begin
        if (waiting[h] && (cycle - loaded_at[h] >= int'(insert_limit)) &&
            (cycle - loaded_at[h] <= int'(insert_limit) + Slack)) begin
          due++;
        end
      end
      check(int'(insert_drops) <= due, $sformatf("%0d drops with %0d due", insert_drops, due));
      seen_drops += int'(insert_drops);
    end
    cycle++;
    if (cycle > Watchdog) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic load(int host);
    load_valid <= 1'b1;
    load_host  <= host_t'(host);
    load_slot  <= insert_slot_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    @(posedge clk);
    // The slot holds the response from the edge that took it
    loaded_at[host] = cycle - 1;
    if (!waiting[host]) begin
      expected_drops++;
    end
    waiting[host] = 1'b1;
    load_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Rounds
  // ===========================================================================

  initial begin
    int limit;
    int hosts;
    errors         = 0;
    cycle          = 0;
    seen_drops     = 0;
    expected_drops = 0;
    rst_n          = 1'b0;
    load_valid     = 1'b0;
    load_host      = '0;
    load_slot      = '0;
    insert_limit   = 16'd8;
    ring_byte      = '0;
    foreach (waiting[h]) waiting[h] = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int round = 0; round < Rounds; round++) begin
      limit        = 2 + int'($urandom_range(0, 40));
      insert_limit <= 16'(limit);
      @(posedge clk);
      hosts = int'($urandom_range(1, (1 << NumHosts) - 1));
      for (int h = 0; h < NumHosts; h++) begin
        if (hosts[h]) begin
          load(h);
          repeat ($urandom_range(0, limit / 2)) @(posedge clk);
        end
      end

      // A newer response of a host replaces the one still waiting
      if ($urandom_range(0, 3) == 0) begin
        for (int h = 0; h < NumHosts; h++) begin
          if (waiting[h] && (cycle - loaded_at[h] < limit / 2)) begin
            load(h);
            break;
          end
        end
      end

      repeat (limit + Slack + 2) @(posedge clk);
      for (int h = 0; h < NumHosts; h++) begin
        check(!waiting[h] || (cycle - loaded_at[h] > limit + Slack),
              $sformatf("host %0d still inside its window", h));
        waiting[h] = 1'b0;
      end
      check(seen_drops == expected_drops,
            $sformatf("round %0d, limit %0d: %0d drops counted, %0d expected", round, limit,
                      seen_drops, expected_drops));
      seen_drops     = 0;
      expected_drops = 0;
      ring_byte      <= byte_t'($urandom());
    end

    $display("insertion limit: %0d rounds", Rounds);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
    end
    $finish;
  end

endmodule

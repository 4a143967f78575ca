// =============================================================================
// mpsn_tests_release.svh : top-level tests of the remaining requirements
// =============================================================================

// ID and BUILD fields of the interface specification
localparam logic [15:0] SpecBlock      = 16'h4D50;
localparam logic [7:0]  SpecMajor      = 8'd1;
localparam logic [7:0]  SpecMinor      = 8'd3;
localparam logic [3:0]  SpecRings      = 4'd4;
localparam logic [7:0]  SpecTags       = 8'd16;
localparam logic [31:0] SpecBuildMask  = 32'h0000_FFF7;
localparam logic [31:0] SpecSeqRange   = 32'h01FF_0000;

function automatic logic [31:0] spec_build(logic [2:0] features);
  return {16'h0, SpecTags, SpecRings, 1'b0, features};
endfunction

// Offsets of the CSR range that hold no register
int release_empty_offsets [8] = '{12'h00C, 12'h02C, 12'h03C, 12'h068, 12'h0FC, 12'h310, 12'h3FC,
                                  12'hFFC};

// =============================================================================
// release_id: ID and BUILD against the specification, empty and read-only CSRs
// =============================================================================

task automatic release_id_check(string when);
  logic [31:0] value;
  env.csr_read(RegId, value);
  if (value[31:16] !== SpecBlock || value[15:8] !== SpecMajor || value[7:0] !== SpecMinor) begin
    tb_error($sformatf("%s: ID %08h is block %04h release %0d.%0d, expected block %04h release %0d.%0d",
                       when, value, value[31:16], value[15:8], value[7:0], SpecBlock, SpecMajor,
                       SpecMinor));
  end
  if (value !== env.model.csr_read(RegId)) begin
    tb_error($sformatf("%s: ID %08h, model %08h", when, value, env.model.csr_read(RegId)));
  end
  env.csr_read(RegBuild, value);
  if ((value & SpecBuildMask) !== spec_build(3'b111)) begin
    tb_error($sformatf("%s: BUILD %08h, expected %08h in the fields %08h", when, value,
                       spec_build(3'b111), SpecBuildMask));
  end
endtask

task automatic test_release_id();
  logic [31:0] value;
  logic [31:0] build;
  longint unsigned release_at;

  // Reset values
  release_id_check("after power-on reset");
  env.csr_read(RegBuild, build);
  tb_note($sformatf("BUILD %08h", build));

  // Writes to read-only registers are ignored without an error
  env.csr_write(RegId, 32'hFFFF_FFFF);
  env.csr_write(RegBuild, 32'h0000_0000);
  env.csr_write(RegBuild, 32'hFFFF_FFFF);
  release_id_check("after writes to ID and BUILD");
  env.csr_expect(RegBuild, build);

  // Empty offsets read zero and ignore writes
  foreach (release_empty_offsets[i]) begin
    env.csr_write(release_empty_offsets[i], 32'hFFFF_FFFF);
    env.csr_expect(release_empty_offsets[i], 32'h0);
  end
  env.csr_expect(RegSeqRange, SpecSeqRange);

  // IDCODE and BYPASS through the TAP
  init_controller();
  tap_setup();

  // The first transfer after a core reset reads ID
  core_reset_pulse(40, release_at);
  release_id_check("first transfer after a core reset");
  env.csr_read(RegId, value);
  tb_note($sformatf("ID %08h: block %04h release %0d.%0d", value, value[31:16], value[15:8],
                    value[7:0]));
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  wait_rings_sync(40000);
endtask

// =============================================================================
// release_build: BUILD and the features left out, in the build of +BUILD
// =============================================================================

task automatic release_tap_absent();
  int          driven;
  bit          scanning;
  packet_dr_t  captured;
  logic [3:0]  ir_captured;
  driven   = 0;
  scanning = 1'b1;
  fork
    while (scanning) begin
      @(posedge tck or negedge tck);
      if (tdo !== 1'b0 || tdo_en !== 1'b0) begin
        driven++;
      end
    end
  join_none
  env.tap_lock();
  env.jtag.reset_fsm();
  env.jtag.dr_scan(32, '0, captured);
  env.jtag.ir_scan(IrPacket, ir_captured);
  env.jtag.dr_scan(PacketLen, '1, captured);
  env.jtag.reset_fsm();
  env.tap_unlock();
  scanning = 1'b0;
  wait_cycles(4);
  if (driven != 0) begin
    tb_error($sformatf("TAP left out, but tdo_o or tdo_en_o was not low at %0d TCK edges",
                       driven));
  end
endtask

task automatic release_seq_absent();
  logic [31:0] status;
  env.csr_write(RegSeqRange, 32'h0003_0000);
  env.csr_write(RegSeqAddr, 32'h0);
  for (int w = 0; w < 5; w++) begin
    env.csr_write(RegSeqWord + 4 * w, 32'h0000_0100);
  end
  env.csr_write(RegSeqWrite, 32'h1);
  env.csr_write(RegSeqCtrl, 32'h1);
  wait_cycles(2000);
  for (int offset = RegSeqCtrl; offset <= RegSeqCqLevel; offset += 4) begin
    env.csr_expect(offset, 32'h0);
  end
  env.csr_read(RegIrqStatus, status);
  if (status[10]) begin
    tb_error($sformatf("sequencer left out, but IRQ_STATUS %08h shows it done", status));
  end
endtask

task automatic release_bcast(bit present);
  localparam int Ring  = 1;
  localparam int Group = 5;
  mpsn_txn t;
  int      sent;
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    env.write(Ring, n, 16'h8001, 32'h1 << Group);
  end
  env.drain();
  sent = tx_bc[Ring].size();
  t    = env.make(OpBroadcast, Ring, Group, 16'(InstScratch) + 16'h60, unique_data());
  t.ack_expected = ring_nodes[Ring];
  t.allowed      = present ? CodeOk : (1 << CplUnsupported);
  env.issue(t);
  env.wait_done(t);
  if (!present && tx_bc[Ring].size() != sent) begin
    tb_error($sformatf("broadcast left out, but %0d broadcast packets were sent",
                       tx_bc[Ring].size() - sent));
  end
  if (present && tx_bc[Ring].size() == sent) begin
    tb_error("broadcast built, but no broadcast packet was sent");
  end
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    env.read(Ring, n, 16'(InstScratch) + 16'h60);
  end
  env.drain();
endtask

task automatic test_release_build();
  int          features;
  logic [31:0] value;
  mpsn_txn     t;
  if (!$value$plusargs("BUILD=%d", features)) begin
    features = 7;
  end
  tb_note($sformatf("build expected with TAP %0d sequencer %0d broadcast %0d", features & 1,
                    (features >> 1) & 1, (features >> 2) & 1));

  // Registers
  env.csr_read(RegBuild, value);
  if ((value & SpecBuildMask) !== spec_build(3'(features))) begin
    tb_error($sformatf("BUILD %08h, expected %08h in the fields %08h", value,
                       spec_build(3'(features)), SpecBuildMask));
  end
  env.csr_expect(RegId, {SpecBlock, SpecMajor, SpecMinor});
  init_controller();

  // TAP
  if (features & 1) begin
    tap_setup();
    t = tap_make(OpWrite, 2, 1, 16'(InstScratch) + 16'h61, unique_data());
    env.tap_issue(t);
    t = tap_make(OpRead, 2, 1, 16'(InstScratch) + 16'h61);
    env.tap_issue(t);
    env.tap_drain();
  end else begin
    release_tap_absent();
  end

  // Sequencer
  if (features & 2) begin
    env.csr_expect(RegSeqRange, SpecSeqRange);
  end else begin
    release_seq_absent();
  end

  // Broadcast
  release_bcast(features[2]);

  // The rest of the block works as in the full build
  random_traffic(4'hF, 200, CodeOk);
  env.drain();
endtask

// =============================================================================
// release_reset_first: each reset alone in mid-traffic, access right after it
// =============================================================================

// Core reset with requests in flight. The window write is presented so that
// its setup phase is in the first cycle after rst_ni rises.
task automatic release_core_first();
  localparam int          Ring = 0;
  localparam int          Node = 2;
  localparam logic [15:0] Reg  = 16'(InstScratch) + 16'hC0;
  mpsn_txn     t;
  mpsn_txn     back;
  logic [31:0] data;

  random_traffic(4'hF, 60, CodeOk, 40);
  @(posedge clk);
  core_rst_hold = 1'b1;
  wait_cycles(25);
  tb_note($sformatf("core reset with %0d requests in flight", env.pending.size()));
  forget_pending();
  env.model.reset_controller();
  env.desc_last.delete();
  core_rst_hold     = 1'b0;
  env.apb.reset_end = cycle;

  // First cycle after release
  data = unique_data();
  t    = env.make(OpWrite, Ring, Node, Reg, data);
  env.issue(t, 1'b1);
  if (t.ticket != 0) begin
    tb_error($sformatf("first request after a core reset took ticket %0d", t.ticket));
  end
  env.csr_expect(RegTicket, 32'h1, 32'hFF);
  env.csr_write(RegNodeCount, {8'(Nodes3), 8'(Nodes2), 8'(Nodes1), 8'(Nodes0)});
  env.wait_done(t);
  if (!t.done || t.code != CplOk) begin
    tb_error($sformatf("window write in the first cycle after a core reset ended %s",
                       t.done ? code_name(t.code) : "never"));
  end

  // Accesses queued in the nodes before the reset finish on their own
  wait_cycles(6000);
  for (int r = 0; r < NumRings; r++) begin
    for (int n = 0; n < ring_nodes[r]; n++) begin
      env.model.make_loose(r, n);
      env.model.loose[r][n] = 1'b0;
    end
  end
  env.read_wait(Ring, Node, Reg, back);
  if (back.done && back.code == CplOk && back.cpl_data !== data) begin
    tb_error($sformatf("register written in the first cycle after a core reset reads %08h, written %08h",
                       back.cpl_data, data));
  end
  random_traffic(4'hF, 100, CodeOk);
  env.drain();
endtask

// Node ring-side reset: the other nodes of its ring keep working while it is
// held, and the node leaves reset with its node-local registers at reset.
// Phases to the node run out quickly and never mark it failed, so the test
// does not wait on the default budget.
task automatic release_node_first();
  localparam int Ring = 1;
  localparam int Node = 1;
  mpsn_txn t;

  env.csr_write(RegAttempt, 32'h0000_0400);
  env.csr_write(RegFailLimit, 32'h0);
  env.write(Ring, Node, 16'h8001, 32'h0000_0F00);
  env.write(Ring, Node, 16'h8004, 32'h0000_0123);
  env.drain();

  // Reset with requests to the node in flight
  random_traffic(4'b0010, 24, CodeOk | CodesUnknown | (1 << CplNotSent), 8, Ring, Node);
  @(posedge clk);
  node_rst_hold[Ring][Node] = 1'b1;
  env.model.make_loose(Ring, Node);
  tb_note($sformatf("node %0d.%0d ring-side reset with %0d requests in flight", Ring, Node,
                    env.pending.size()));

  // Forwarding through the node held in reset
  for (int n = 0; n < ring_nodes[Ring]; n++) begin
    if (n != Node) begin
      env.write(Ring, n, 16'(InstScratch) + 16'hC1, unique_data());
      env.read(Ring, n, 16'(InstScratch) + 16'hC1);
      env.read(Ring, n, 16'h8000);
    end
  end
  env.drain();

  // Request straight after the release
  @(posedge clk);
  env.model.reset_node_regs(Ring, Node);
  node_rst_hold[Ring][Node] = 1'b0;
  env.write(Ring, Node, 16'(InstScratch) + 16'hC2, unique_data(),
            CodeOk | CodesUnknown | (1 << CplNotSent));
  env.drain();
  env.model.make_loose(Ring, Node);
  env.model.loose[Ring][Node] = 1'b0;

  // Node-local registers at their reset values
  env.read_wait(Ring, Node, 16'h8001, t);
  if (t.cpl_data !== 32'h0) begin
    tb_error($sformatf("GROUP_MASK %08h after a ring-side reset, expected 0", t.cpl_data));
  end
  env.read_wait(Ring, Node, 16'h8004, t);
  if (t.cpl_data !== 32'h0000_0400) begin
    tb_error($sformatf("INSERT_LIMIT %08h after a ring-side reset, expected 00000400", t.cpl_data));
  end
  env.write(Ring, Node, 16'(InstScratch) + 16'hC3, unique_data());
  env.read(Ring, Node, 16'(InstScratch) + 16'hC3);
  env.drain();
  env.csr_write(RegAttempt, 32'h0000_1000);
  env.csr_write(RegFailLimit, 32'h4);
endtask

// Instrument reset: a write to the node while it is held ends INST_RESET and
// is not applied
task automatic release_inst_first();
  localparam int          Ring = 3;
  localparam int          Node = 1;
  localparam logic [15:0] Reg  = 16'(InstScratch) + 16'hC4;
  mpsn_txn     t;
  logic [31:0] held_value;

  held_value = unique_data();
  env.write(Ring, Node, Reg, held_value);
  env.drain();
  fork
    random_traffic(4'b1000, 200, CodeOk | (1 << CplInstReset), 12);
    begin
      wait_cycles(2000);
      inst_rst_hold[Ring][Node] = 1'b1;
    end
  join
  env.drain();

  // Held in reset for more than the 64 core cycles the ring side needs to see it
  wait_cycles(200);
  t         = env.make(OpWrite, Ring, Node, Reg, unique_data());
  t.allowed = 1 << CplInstReset;
  env.issue(t, 1'b1);
  env.wait_done(t);
  env.read(Ring, Node, Reg, 1 << CplInstReset);
  env.drain();

  // Requests straight after the release
  inst_rst_hold[Ring][Node] = 1'b0;
  env.read(Ring, Node, Reg, CodeOk | (1 << CplInstReset));
  env.drain();
  wait_cycles(400);
  env.read_wait(Ring, Node, Reg, t);
  if (t.cpl_data !== held_value) begin
    tb_error($sformatf("register reads %08h after a write answered INST_RESET, held %08h",
                       t.cpl_data, held_value));
  end
  random_traffic(4'b1000, 100, CodeOk);
  env.drain();
endtask

task automatic test_release_reset_first();
  init_controller();
  env.model.clean = 1'b0;
  release_inst_first();
  release_node_first();
  release_core_first();
endtask

// =============================================================================
// Test selection
// =============================================================================

task automatic run_test_release(string name, output bit found);
  found = 1'b1;
  case (name)
    "release_id":          test_release_id();
    "release_build":       test_release_build();
    "release_reset_first": test_release_reset_first();
    default: found = 1'b0;
  endcase
endtask

// =============================================================================
// mpsn_lsafe_gate_formal.sv : Output gate proof harness of mpsn_lsafe
// =============================================================================

module mpsn_lsafe_gate_formal
  import mpsn_lsafe_pkg::*;
#(
    parameter int unsigned NumLasers  = 2,
    parameter int unsigned AdcW       = 10,
    parameter int unsigned TickCycles = 2
) (
    input logic                 clk_i,
    input logic                 ref_clk_i,
    input logic                 rst_ni,
    input logic [ApbAddrW-1:0]  paddr_i,
    input logic                 psel_i,
    input logic                 penable_i,
    input logic                 pwrite_i,
    input word_t                pwdata_i,
    input logic [3:0]           pstrb_i,
    input logic [2:0]           pprot_i,
    input logic                 sample_valid_i,
    input laser_t               sample_laser_i,
    input logic                 sample_kind_i,
    input logic [AdcW-1:0]      sample_data_i,
    input logic                 sample_error_i,
    input logic [NumLasers-1:0] trip_ni,
    input logic                 interlock_ok_i,
    input logic [3:0]           gate_ok_i
);

  word_t                prdata;
  logic                 pready;
  logic                 pslverr;
  logic [NumLasers-1:0] laser_en;
  logic                 fault;
  logic                 irq;
  logic                 gate_ok;

  mpsn_lsafe #(
      .NumLasers (NumLasers),
      .AdcW      (AdcW),
      .TickCycles(TickCycles)
  ) u_dut (
      .clk_i         (clk_i),
      .ref_clk_i     (ref_clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .sample_valid_i(sample_valid_i),
      .sample_laser_i(sample_laser_i),
      .sample_kind_i (sample_kind_i),
      .sample_data_i (sample_data_i),
      .sample_error_i(sample_error_i),
      .trip_ni       (trip_ni),
      .interlock_ok_i(interlock_ok_i),
      .laser_en_o    (laser_en),
      .fault_o       (fault),
      .irq_o         (irq)
  );

  mpsn_safe_gate #(
      .Inputs(4)
  ) u_gate (
      .ok_i(gate_ok_i),
      .ok_o(gate_ok)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Both clocks step together here. The properties below are combinational
  // from the catchers and the reset, which act without a clock edge, so the
  // clock ratio does not enter them.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    p_gate_and : assert (gate_ok == &gate_ok_i);
    p_interlock_off : assert (interlock_ok_i || laser_en == '0);
    p_reset_off : assert (rst_ni || laser_en == '0);
  end

  for (genvar n = 0; n < NumLasers; n++) begin : g_laser
    always_comb begin
      p_trip_off : assert (trip_ni[n] || !laser_en[n]);
    end
  end

  // A laser enabled through the register map, and turned off by its trip
  // line without a clock edge
  logic enabled_q;

  always_ff @(posedge clk_i) begin
    enabled_q <= laser_en[0];
  end

  always_comb begin
    if (started_q) begin
      v_enabled : cover (laser_en[0]);
      v_tripped : cover (enabled_q && !trip_ni[0] && !laser_en[0]);
    end
  end

endmodule

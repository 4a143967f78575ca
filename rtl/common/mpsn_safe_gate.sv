// =============================================================================
// mpsn_safe_gate.sv : AND gate cell of a safety output
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_safe_gate #(
    parameter int unsigned Inputs = 4
) (
    input  logic [Inputs-1:0] ok_i,
    output logic              ok_o
);

  // The ASAP7 build instantiates the cell, so that the layout can keep it and
  // the constraints can name it. Nothing else may sit between the ports,
  // because an asynchronous input reaches the output through it.
`ifdef MPSN_ASAP7_MACROS

  if (Inputs == 2) begin : g_and2
    AND2x2_ASAP7_75t_R u_and (
        .A(ok_i[0]),
        .B(ok_i[1]),
        .Y(ok_o)
    );
  end else if (Inputs == 3) begin : g_and3
    AND3x2_ASAP7_75t_R u_and (
        .A(ok_i[0]),
        .B(ok_i[1]),
        .C(ok_i[2]),
        .Y(ok_o)
    );
  end else begin : g_and4
    AND4x2_ASAP7_75t_R u_and (
        .A(ok_i[0]),
        .B(ok_i[1]),
        .C(ok_i[2]),
        .D(ok_i[3]),
        .Y(ok_o)
    );
  end

`else

  assign ok_o = &ok_i;

`endif

  `MPSN_ASSERT_INIT(c_inputs, Inputs >= 2 && Inputs <= 4)

endmodule

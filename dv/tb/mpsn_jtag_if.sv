// =============================================================================
// mpsn_jtag_if.sv : JTAG signals of the controller TAP
// =============================================================================

interface mpsn_jtag_if (
  input logic tck
);

  timeunit 1ps;
  timeprecision 1ps;

  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

endinterface

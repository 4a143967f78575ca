// =============================================================================
// mpsn_apb_if.sv : APB4 signals of the controller slave
// =============================================================================

interface mpsn_apb_if (
  input logic clk,
  input logic rst_n
);

  timeunit 1ps;
  timeprecision 1ps;

  logic [31:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

endinterface

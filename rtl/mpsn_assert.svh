// =============================================================================
// mpsn_assert.svh : Assertion macros, left out of synthesis
// =============================================================================

`ifndef MPSN_ASSERT_SVH
`define MPSN_ASSERT_SVH

// Each macro is a complete module item, so a call takes no semicolon.
// The sampled reset also disables the check, because in the cycle that
// reset is released the antecedent was sampled while the logic was held.
`ifndef SYNTHESIS

`define MPSN_ASSERT(__name, __prop, __clk, __rst_n) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n) || !$sampled(__rst_n)) (__prop)) \
    else $error(`"__name failed`");

`define MPSN_ASSERT_KNOWN(__name, __signal, __clk, __rst_n) \
  __name: assert property (@(posedge __clk) disable iff (!(__rst_n) || !$sampled(__rst_n)) !$isunknown(__signal)) \
    else $error(`"__name: __signal unknown`");

`define MPSN_COVER(__name, __prop, __clk, __rst_n) \
  __name: cover property (@(posedge __clk) disable iff (!(__rst_n) || !$sampled(__rst_n)) (__prop));

// Checked at elaboration, so a bad parameter stops the compile
`define MPSN_ASSERT_INIT(__name, __expr) \
  if (!(__expr)) begin : __name \
    $error(`"__name failed`"); \
  end

`else

`define MPSN_ASSERT(__name, __prop, __clk, __rst_n)
`define MPSN_ASSERT_KNOWN(__name, __signal, __clk, __rst_n)
`define MPSN_COVER(__name, __prop, __clk, __rst_n)
`define MPSN_ASSERT_INIT(__name, __expr)

`endif

`endif

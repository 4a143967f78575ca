// =============================================================================
// mpsn_asap7_models.f : Simulation models of the ASAP7 memory macros
// =============================================================================
rtl/common/asap7/fakeram_256x128.sv
rtl/common/asap7/fakeram_256x64.sv
rtl/common/asap7/fakeregfile_128x64.sv

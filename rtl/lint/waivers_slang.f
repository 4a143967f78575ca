// =============================================================================
// waivers_slang.f : slang lint waivers, one reason each
// =============================================================================

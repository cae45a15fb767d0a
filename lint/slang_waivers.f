// ============================================================================
// slang_waivers.f : slang warnings waived for the whole design
// ============================================================================

// Width casts that Verilator requires in parameterized code become same-type
// casts at some parameter values, where slang calls them useless
-Wno-useless-cast

// A unique case keeps a default arm so that synthesis and X propagation have a
// defined result for codes outside the listed items
-Wno-case-redundant-default

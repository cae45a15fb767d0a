# ============================================================================
# keep_copies.tcl : keep replicated registers apart in synthesis
# ============================================================================

# Register copies that bound the fan-out of RAM tile controls have identical
# inputs, and opt_merge would fold them back into one flop. Their variables
# carry the keep attribute, which is moved here onto the flops that drive them.
setattr -set keep 1 w:* a:keep %i {%ci1:+[Q]} {t:$*dff*} %i

# ============================================================================
# nk_sync_pulse.sby : toggle pulse synchronizer, delivery and bound
# ============================================================================

[tasks]
port
core

[options]
mode       prove
depth      20
multiclock on

[engines]
smtbmc yices

[script]
port: read_slang --no-synthesis-define -D FORMAL nk_reset_sync.sv nk_sync_level.sv nk_sync_pulse.sv nk_sync_pulse_fv.sv --top nk_sync_pulse_fv
core: read_slang --no-synthesis-define -D FORMAL nk_reset_sync.sv nk_sync_level.sv nk_sync_pulse.sv nk_sync_pulse_fv.sv --top nk_sync_pulse_fv -G VIEW_FLOP=1
prep -top nk_sync_pulse_fv

[files]
rtl/common/nk_reset_sync.sv
rtl/common/nk_sync_level.sv
rtl/common/nk_sync_pulse.sv
formal/nk_sync_pulse_fv.sv

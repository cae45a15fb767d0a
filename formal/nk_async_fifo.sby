# ============================================================================
# nk_async_fifo.sby : dual-clock FIFO, order and occupancy
# ============================================================================

[options]
mode       prove
depth      20
multiclock on

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL nk_ram_pkg.sv nk_ram_2clk.sv nk_reset_sync.sv nk_sync_level.sv nk_async_fifo.sv nk_async_fifo_fv.sv --top nk_async_fifo_fv
prep -top nk_async_fifo_fv

[files]
rtl/common/nk_ram_pkg.sv
rtl/common/nk_ram_2clk.sv
rtl/common/nk_reset_sync.sv
rtl/common/nk_sync_level.sv
rtl/common/nk_async_fifo.sv
formal/nk_async_fifo_fv.sv

# ============================================================================
# nk_sync_mid.sby : fault-tolerant midpoint against a counting reference
# ============================================================================

[tasks]
close
insert

[options]
mode  bmc
close: depth 18
insert: depth 14

[engines]
abc bmc3

[script]
close: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_sync_mid_fv
insert: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_sync_mid_fv -G CLOSE=0
prep -top nk_sync_mid_fv

[file files.f]
nk_ram_pkg.sv
nk_ram_1r1w.sv
nk_ram_2clk.sv
nk_fifo.sv
nk_pkg.sv
nk_sync_pkg.sv
nk_sync_mid.sv
nk_sync_mid_fv.sv

[files]
rtl/common/nk_ram_pkg.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_2clk.sv
rtl/common/nk_fifo.sv
rtl/nk_pkg.sv
rtl/nk_sync_pkg.sv
rtl/nk_sync_mid.sv
formal/nk_sync_mid_fv.sv

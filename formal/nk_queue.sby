# ============================================================================
# nk_queue.sby : frame queues, order, loss and counts
# ============================================================================

[tasks]
register
tt
mixed
host

[options]
mode  bmc
register: depth 14
tt: depth 14
mixed: depth 13
host: depth 14

[engines]
abc bmc3

[script]
register: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_queue_fv -G REG_ONLY=1
tt: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_queue_fv -G TT_ONLY=1
mixed: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_queue_fv
host: read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_queue_fv -G PORT_ID=8 -G TT_ONLY=1
prep -top nk_queue_fv

[file files.f]
nk_ram_pkg.sv
nk_ram_1r1w.sv
nk_ram_2clk.sv
nk_pkg.sv
nk_queue_pkg.sv
nk_queue.sv
nk_queue_fv.sv

[files]
rtl/common/nk_ram_pkg.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_2clk.sv
rtl/nk_pkg.sv
rtl/nk_queue_pkg.sv
rtl/nk_queue.sv
formal/nk_queue_fv.sv

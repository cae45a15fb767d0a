# ============================================================================
# nk_buffer.sby : cell conservation, free once, reference counts
# ============================================================================

[options]
mode  bmc
depth 24

[engines]
abc bmc3

[script]
read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_buffer_fv
prep -top nk_buffer_fv

[file files.f]
nk_ram_pkg.sv
nk_ram_sp.sv
nk_ram_1r1w.sv
nk_ram_2clk.sv
nk_fifo.sv
nk_pkg.sv
nk_buffer_pkg.sv
nk_secded_enc.sv
nk_secded_dec.sv
nk_buf_free.sv
nk_buf_write.sv
nk_buf_commit.sv
nk_buf_refcnt.sv
nk_buf_read.sv
nk_buffer.sv
nk_buffer_fv.sv

[files]
rtl/common/nk_ram_pkg.sv
rtl/common/nk_ram_sp.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_2clk.sv
rtl/common/nk_fifo.sv
rtl/nk_pkg.sv
rtl/nk_buffer_pkg.sv
rtl/nk_secded_enc.sv
rtl/nk_secded_dec.sv
rtl/nk_buf_free.sv
rtl/nk_buf_write.sv
rtl/nk_buf_commit.sv
rtl/nk_buf_refcnt.sv
rtl/nk_buf_read.sv
rtl/nk_buffer.sv
formal/nk_buffer_fv.sv

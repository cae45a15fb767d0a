# ============================================================================
# nk_buffer_tail.sby : pointer of the cell popped last from an emptied list
# ============================================================================

# Four cells fill the prefetch queue, so the list is empty from the end of the
# sweep and every free appends to an empty list. The cover task shows that
# the bounded task reaches an append to the empty list, a marked cell taken
# by a writer and a marked cell freed again.

[tasks]
prove
reach

[options]
prove: mode bmc
prove: depth 20
reach: mode cover
reach: depth 20

[engines]
prove: abc bmc3
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -D FORMAL -f files.f --top nk_buffer_fv -G NUM_CELLS=4 -G TAIL_PROOF=1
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

# ============================================================================
# nk_vl_stats_eq.sby : statistics read flag reset value, equivalence
# ============================================================================

[options]
mode  prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -f files.f --top nk_vl_stats_eq_fv
prep -top nk_vl_stats_eq_fv

[file files.f]
nk_ram_pkg.sv
fakeregfile_32x46_zero.sv
nk_ram_sp_macro.sv
nk_ram_rf_macro.sv
nk_ram_sp.sv
nk_ram_1r1w.sv
nk_ram_2clk.sv
nk_fifo.sv
nk_pkg.sv
nk_classify_pkg.sv
nk_police.sv
nk_vl_stats.sv
nk_vl_stats_mutant.sv
nk_ingress_port.sv
nk_ingress_pipe.sv
nk_ingress.sv
nk_vl_stats_eq_fv.sv

[files]
rtl/common/nk_ram_pkg.sv
formal/fakeregfile_32x46_zero.sv
rtl/common/nk_ram_sp_macro.sv
rtl/common/nk_ram_rf_macro.sv
rtl/common/nk_ram_sp.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_2clk.sv
rtl/common/nk_fifo.sv
rtl/nk_pkg.sv
rtl/nk_classify_pkg.sv
rtl/nk_police.sv
rtl/nk_vl_stats.sv
$NK_MUTANT_DIR/nk_vl_stats_mutant.sv
rtl/nk_ingress_port.sv
rtl/nk_ingress_pipe.sv
rtl/nk_ingress.sv
formal/nk_vl_stats_eq_fv.sv

# ============================================================================
# nk_mac_rx_equiv.sby : XGMII receive front end against a mutant copy
# ============================================================================

[options]
mode  prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL nk_pkg.sv nk_mac_pkg.sv nk_mac_rx_xgmii.sv nk_mac_rx_xgmii_mutant.sv nk_mac_rx_pack.sv nk_mac_rx_equiv_fv.sv --top nk_mac_rx_equiv_fv
prep -top nk_mac_rx_equiv_fv

[files]
rtl/nk_pkg.sv
rtl/nk_mac_pkg.sv
rtl/nk_mac_rx_xgmii.sv
rtl/nk_mac_rx_pack.sv
$NK_MUTANT_DIR/nk_mac_rx_xgmii_mutant.sv
formal/nk_mac_rx_equiv_fv.sv

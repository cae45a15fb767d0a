rtl/common/nk_ram_pkg.sv
rtl/common/nk_ram_sp_macro.sv
rtl/common/nk_ram_rf_macro.sv
rtl/common/nk_ram_sp.sv
rtl/common/nk_ram_1r1w.sv
rtl/common/nk_ram_2clk.sv
rtl/common/nk_fifo.sv
rtl/common/nk_sync_level.sv
rtl/common/nk_reset_sync.sv
rtl/common/nk_reset_stage.sv
rtl/common/nk_sync_pulse.sv
rtl/common/nk_async_fifo.sv
rtl/nk_pkg.sv
rtl/nk_host_pkg.sv
rtl/nk_classify_pkg.sv
rtl/nk_queue_pkg.sv
rtl/nk_csr_pkg.sv
rtl/nk_buffer_pkg.sv
rtl/nk_mac_pkg.sv
rtl/nk_sched_pkg.sv
rtl/nk_csr_axil.sv
rtl/nk_csr_regs.sv
rtl/nk_csr_stats_port.sv
rtl/nk_csr_stats.sv
rtl/nk_csr_fault.sv
rtl/nk_csr.sv
rtl/nk_queue.sv
rtl/nk_egress_margin.sv
rtl/nk_egress_count.sv
rtl/nk_egress_gen.sv
rtl/nk_egress_step.sv
rtl/nk_egress_select.sv
rtl/nk_egress_fetch.sv
rtl/nk_egress_guard.sv
rtl/nk_egress_gate.sv
rtl/nk_egress_tt.sv
rtl/nk_egress_sweep.sv
rtl/nk_egress.sv
rtl/nk_tt_no_dest.sv
rtl/nk_be_hash.sv
rtl/nk_lookup_be.sv
rtl/nk_lookup.sv
rtl/nk_secded_enc.sv
rtl/nk_secded_dec.sv
rtl/nk_buf_free.sv
rtl/nk_buf_write.sv
rtl/nk_buf_commit.sv
rtl/nk_buf_refcnt.sv
rtl/nk_buf_read.sv
rtl/nk_buffer.sv
rtl/nk_police.sv
rtl/nk_vl_stats.sv
rtl/nk_ingress_port.sv
rtl/nk_ingress_pipe.sv
rtl/nk_ingress.sv
rtl/nk_mac_rx_xgmii.sv
rtl/nk_mac_rx_gmii.sv
rtl/nk_mac_rx_pack.sv
rtl/nk_mac_rx_core.sv
rtl/nk_mac_tx_frame.sv
rtl/nk_mac_tx_xgmii.sv
rtl/nk_mac_tx_gmii.sv
rtl/nk_mac_tx_count.sv
rtl/nk_mac.sv
rtl/nk_time.sv
rtl/nk_sched_gap.sv
rtl/nk_sched_div.sv
rtl/nk_sched_seek.sv
rtl/nk_sched_walk.sv
rtl/nk_sched_banks.sv
rtl/nk_sched_port.sv
rtl/nk_sched.sv
rtl/nk_sync_pkg.sv
rtl/nk_sync_regs.sv
rtl/nk_sync_cycle.sv
rtl/nk_sync_rx.sv
rtl/nk_sync_mid.sv
rtl/nk_sync_fsm.sv
rtl/nk_sync.sv
rtl/nk_host_regs.sv
rtl/nk_host_desc.sv
rtl/nk_host_tx.sv
rtl/nk_host_rx.sv
rtl/nk_hostport.sv
rtl/nk_top.sv

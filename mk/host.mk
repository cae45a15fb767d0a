# ============================================================================
# host.mk : host port tests at the top level
# ============================================================================

HOST_NAMES := host_rings host_rx_drop host_ring_stop host_axi_error host_reset host_throughput \
              host_tt

$(eval $(call top_targets,$(HOST_NAMES),,$(HOST_NAMES),))

# A receive write-back answered with SLVERR, and the next one answered in
# the following cycle (host_wb_error) or 40 cycles later (host_wb_stop).
# Both need the host port, so neither has a -min target.
HOST_WB_NAMES := host_wb_error host_wb_stop

$(eval $(call top_targets,$(HOST_WB_NAMES),,,))

# Receive rings behind a held descriptor fetch or write channel, and rings
# stopped or without a free descriptor. Port 8 exists only in the full build.
$(eval $(call top_targets,host_ring_wait,,,))

.PHONY: test-top-host
test-top-host: $(foreach name,$(HOST_NAMES),test-top-$(name) test-top-$(name)-min)

# ----------------------------------------------------------------------------
# Host memory model against a behavioral master, without the chip
# ----------------------------------------------------------------------------

HOST_LOOP_FILES := rtl/nk_pkg.sv \
                   dv/model/nk_model_pkg.sv \
                   dv/tb/nk_tb_clock.sv \
                   dv/tb/nk_tb_axi_mem.sv \
                   dv/tests/nk_tb_axi_loop.sv

TEST_BINARIES += $(TOP_BUILD)/axi_loop/Vnk_tb_axi_loop
TOP_TESTS     += test-top-axi_loop

$(TOP_BUILD)/axi_loop/Vnk_tb_axi_loop: $(HOST_LOOP_FILES) dv/model/nk_model_host.svh
	@mkdir -p $(TOP_BUILD)/axi_loop
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1fs -j 2 -Wno-fatal -Wno-lint \
	  -Wno-style -CFLAGS -O1 --top-module nk_tb_axi_loop -Mdir $(TOP_BUILD)/axi_loop/obj \
	  -o ../Vnk_tb_axi_loop $(HOST_LOOP_FILES) > $(TOP_BUILD)/axi_loop/build.log 2>&1 \
	  || (tail -40 $(TOP_BUILD)/axi_loop/build.log; exit 1)

.PHONY: test-top-axi_loop
test-top-axi_loop: $(TOP_BUILD)/axi_loop/Vnk_tb_axi_loop
	@$< +verilator+seed+1 > $(TOP_BUILD)/axi_loop/sim.log 2>&1; \
	  grep FAIL $(TOP_BUILD)/axi_loop/sim.log | head -n 20; \
	  grep -v '^- ' $(TOP_BUILD)/axi_loop/sim.log | tail -n 1; \
	  grep -v '^- ' $(TOP_BUILD)/axi_loop/sim.log | tail -n 1 | grep -q '^[0-9]* passed, 0 failed$$'

# ============================================================================
# host.mk : host port tests at the top level
# ============================================================================

# Read before top.mk, which defines the same build folder and run macro
TOP_BUILD  ?= $(BUILD)/verify
HOST_NAMES := host_rings host_rx_drop host_ring_stop host_axi_error host_reset \
              host_throughput host_tt

HOST_TB_INCLUDES := dv/model/nk_model_host.svh dv/tests/nk_tb_host_tests.svh

$(BUILD)/verify/default/Vnk_tb_top $(BUILD)/verify/min/Vnk_tb_top: $(HOST_TB_INCLUDES)

define host_test_targets
.PHONY: test-top-$(1) test-top-$(1)-min
test-top-$(1): $(BUILD)/verify/default/Vnk_tb_top
	$$(call top_run,$(BUILD)/verify/default/Vnk_tb_top,$(1),$(BUILD)/verify/default/$(1))

test-top-$(1)-min: $(BUILD)/verify/min/Vnk_tb_top
	$$(call top_run,$(BUILD)/verify/min/Vnk_tb_top,$(1),$(BUILD)/verify/min/$(1))

TOP_TESTS += test-top-$(1) test-top-$(1)-min
endef

$(foreach name,$(HOST_NAMES),$(eval $(call host_test_targets,$(name))))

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

TEST_BINARIES += $(BUILD)/verify/axi_loop/Vnk_tb_axi_loop
TOP_TESTS     += test-top-axi_loop

$(BUILD)/verify/axi_loop/Vnk_tb_axi_loop: $(HOST_LOOP_FILES) dv/model/nk_model_host.svh
	@mkdir -p $(BUILD)/verify/axi_loop
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1fs -j 2 -Wno-fatal -Wno-lint \
	  -Wno-style -CFLAGS -O1 --top-module nk_tb_axi_loop -Mdir $(BUILD)/verify/axi_loop/obj \
	  -o ../Vnk_tb_axi_loop $(HOST_LOOP_FILES) > $(BUILD)/verify/axi_loop/build.log 2>&1 \
	  || (tail -40 $(BUILD)/verify/axi_loop/build.log; exit 1)

.PHONY: test-top-axi_loop
test-top-axi_loop: $(BUILD)/verify/axi_loop/Vnk_tb_axi_loop
	@$< +verilator+seed+1 > $(BUILD)/verify/axi_loop/sim.log 2>&1; \
	  grep FAIL $(BUILD)/verify/axi_loop/sim.log | head -n 20; \
	  grep -v '^- ' $(BUILD)/verify/axi_loop/sim.log | tail -n 1; \
	  grep -v '^- ' $(BUILD)/verify/axi_loop/sim.log | tail -n 1 | grep -q '^[0-9]* passed, 0 failed$$'

# ============================================================================
# precision.mk : test network of three switches and five sync masters
# ============================================================================

NET_BUILD := $(BUILD)/net
NET_SEED  ?= 1

NET_TB_FILES := dv/model/nk_model_pkg.sv \
                dv/tb/nk_tb_axil.sv \
                dv/net/nk_net_pkg.sv \
                dv/net/nk_net_osc.sv \
                dv/net/nk_net_link.sv \
                dv/net/nk_net_monitor.sv \
                dv/net/nk_net_es.sv \
                dv/net/nk_net_switch.sv \
                dv/net/nk_net_test.sv \
                dv/net/nk_net_top.sv

# The C++ of three chips is about 140 MB. At -O2 in two units gcc ran out of
# memory after an hour, so it is built unoptimized in 24 smaller units, which
# takes about 8 minutes. NET_OPT=-O2 trades build time for run time.
NET_OPT    ?= -O0
NET_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
              --timescale 1ns/1fs -j 2 --output-groups 24 -Wno-fatal -Wno-lint -Wno-style \
              -Wno-TIMESCALEMOD -CFLAGS $(NET_OPT) \
              -MAKEFLAGS "OPT_FAST=$(NET_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(NET_OPT)" dv/net/nk_net.vlt

NET_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(NET_SEED)

NET_NAMES := sync_regs faulty_alone listen_phase k_short sync_frames cliques master_loss \
             residence_step

$(NET_BUILD)/Vnk_net_top: $(RTL_F) $(shell cat $(RTL_F)) $(NET_TB_FILES) dv/net/nk_net.vlt
	@mkdir -p $(NET_BUILD)
	$(VERILATOR) $(NET_VFLAGS) --top-module nk_net_top -Mdir $(NET_BUILD)/obj \
	  -o ../Vnk_net_top -f $(RTL_F) $(NET_TB_FILES) > $(NET_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NET_BUILD)/build.log; exit 1)

# $(1) test name. The last line of the log is the count, and the run fails
# unless it reads no failures.
define net_run
	@rm -rf $(NET_BUILD)/$(1) && mkdir -p $(NET_BUILD)/$(1)
	@start=$$$$(date +%s); \
	  $(NET_BUILD)/Vnk_net_top +TEST=$(1) +OUT=$(NET_BUILD)/$(1) $(NET_RUN_FLAGS) \
	  > $(NET_BUILD)/$(1)/sim.log 2>&1; status=$$$$?; \
	  echo "wall time $$$$(( $$$$(date +%s) - start )) s" >> $(NET_BUILD)/$(1)/results.txt; \
	  grep "FAIL" $(NET_BUILD)/$(1)/sim.log | head -n 20; tail -n 2 $(NET_BUILD)/$(1)/sim.log; \
	  test $$$$status -eq 0 && tail -n 1 $(NET_BUILD)/$(1)/sim.log | grep -q ' 0 failed$$$$'
endef

.PHONY: test-precision
test-precision: $(NET_BUILD)/Vnk_net_top
	$(call net_run,precision)

define net_test_target
.PHONY: test-net-$(1)
test-net-$(1): $(NET_BUILD)/Vnk_net_top
	$$(call net_run,$(1))

NET_TESTS += test-net-$(1)
endef

$(foreach name,$(NET_NAMES),$(eval $(call net_test_target,$(name))))

# The network runs take hours at today's simulation speed, so they stay out of
# make test and CI until they are faster
.PHONY: test-net
test-net: $(NET_BUILD)/Vnk_net_top
	@MAKE="$(MAKE)" scripts/run_targets.sh $(BUILD)/results/net test-precision $(NET_TESTS)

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

# The C++ of three chips is about 165 MB. It is written in 263 files of short
# functions, so that gcc optimizes each in modest memory with -j 2. Without
# --output-groups Verilator joins them into one unit per job, and gcc then ran
# out of memory at -O2. The build takes 30 minutes on a loaded machine.
NET_OPT     ?= -O1
NET_THREADS ?= 1
NET_VFLAGS  := --binary --timing --assert --x-initial unique --x-assign unique \
               --timescale 1ns/1fs -j 2 --output-groups 48 --output-split 20000 --output-split-cfuncs 2000 \
               --threads $(NET_THREADS) -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
               -CFLAGS $(NET_OPT) \
               -MAKEFLAGS "OPT_FAST=$(NET_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(NET_OPT)" dv/net/nk_net.vlt

NET_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(NET_SEED)

# Rounds of the precision runs, 200 unless set
PRECISION_ROUNDS ?=
PRECISION_FLAGS   = $(if $(PRECISION_ROUNDS),+ROUNDS=$(PRECISION_ROUNDS))

NET_NAMES := sync_regs faulty_alone listen_phase k_short sync_frames cliques master_loss \
             residence_step ca_instant

$(NET_BUILD)/Vnk_net_top: $(RTL_F) $(shell cat $(RTL_F)) $(NET_TB_FILES) dv/net/nk_net.vlt
	@mkdir -p $(NET_BUILD)
	$(VERILATOR) $(NET_VFLAGS) --top-module nk_net_top -Mdir $(NET_BUILD)/obj \
	  -o ../Vnk_net_top -f $(RTL_F) $(NET_TB_FILES) > $(NET_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NET_BUILD)/build.log; exit 1)

# $(1) test name, $(2) output folder (the test name if empty), $(3) further
# plusargs. The last line of the log is the count, and the run fails unless
# it reads no failures.
define net_run
	@rm -rf $(NET_BUILD)/$(or $(2),$(1)) && mkdir -p $(NET_BUILD)/$(or $(2),$(1))
	@start=$$(date +%s); \
	  $(NET_BUILD)/Vnk_net_top +TEST=$(1) +OUT=$(NET_BUILD)/$(or $(2),$(1)) $(NET_RUN_FLAGS) $(3) \
	  > $(NET_BUILD)/$(or $(2),$(1))/sim.log 2>&1; status=$$?; \
	  echo "wall time $$(( $$(date +%s) - start )) s" >> $(NET_BUILD)/$(or $(2),$(1))/results.txt; \
	  grep "FAIL" $(NET_BUILD)/$(or $(2),$(1))/sim.log | head -n 20; \
	  tail -n 2 $(NET_BUILD)/$(or $(2),$(1))/sim.log; \
	  test $$status -eq 0 && tail -n 1 $(NET_BUILD)/$(or $(2),$(1))/sim.log | grep -q ' 0 failed$$'
endef

.PHONY: test-precision
test-precision: $(NET_BUILD)/Vnk_net_top
	$(call net_run,precision,,$(PRECISION_FLAGS))

# The precision run with every CABLE_DELAY register 20 ns below the real
# cable, which biases every permanence point by 20 ns per hop
.PHONY: test-precision-short_cable
test-precision-short_cable: $(NET_BUILD)/Vnk_net_top
	$(call net_run,precision,precision_short_cable,+CABLE_SHORT=20 $(PRECISION_FLAGS))

define net_test_target
.PHONY: test-net-$(1)
test-net-$(1): $(NET_BUILD)/Vnk_net_top
	$$(call net_run,$(1))

NET_TESTS += test-net-$(1)
endef

$(foreach name,$(NET_NAMES),$(eval $(call net_test_target,$(name))))

# The network runs one simulation at a time, each on one core. NET_CI_TESTS
# lists the runs short enough for CI, and test-net-ci runs just those.
NET_CI_TESTS := test-net-sync_regs test-net-listen_phase test-net-residence_step

define net_sequence
	@passed=0; failed=0; \
	for target in $(1); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target > $(NET_BUILD)/$$target.log 2>&1; then \
	    passed=$$((passed + 1)); result=PASS; \
	  else \
	    failed=$$((failed + 1)); result=FAIL; \
	  fi; \
	  echo "=== $$target: $$result ($$(( $$(date +%s) - start )) s)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

.PHONY: test-net test-net-ci
test-net: $(NET_BUILD)/Vnk_net_top
	$(call net_sequence,test-precision test-precision-short_cable $(NET_TESTS))

test-net-ci: $(NET_BUILD)/Vnk_net_top
	$(call net_sequence,$(NET_CI_TESTS))

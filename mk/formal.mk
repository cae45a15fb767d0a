# ============================================================================
# formal.mk : SymbiYosys proofs at reduced sizes
# ============================================================================

SBY          ?= sby
FORMAL_BUILD := $(BUILD)/formal

# Mutant rows proved equivalent, as row:harness. Each harness compares the
# product with a copy of the row's file that has the fault applied and its
# module renamed, written to NK_MUTANT_DIR before the proofs run.
FORMAL_EQUIV := M25:nk_mac_rx_equiv M29:nk_vl_stats_eq

export NK_MUTANT_DIR := $(abspath $(FORMAL_BUILD))/mutants

# The pointer of the cell popped last from an emptied free list, which
# mutant M44 writes, is never followed before the design writes it
FORMAL_BUFFER_TAIL := nk_buffer_tail:prove nk_buffer_tail:reach

# In the order run, as file or file:task of formal/<file>.sby
FORMAL_PROOFS := nk_async_fifo nk_sync_pulse:port nk_sync_pulse:core \
                 nk_queue:register nk_queue:tt nk_queue:mixed nk_queue:host nk_buffer \
                 nk_sync_mid:close nk_sync_mid:insert $(FORMAL_BUFFER_TAIL) \
                 $(foreach entry,$(FORMAL_EQUIV),$(lastword $(subst :, ,$(entry))))

# One line per proof with its kind, depth and time, then the count. A proof
# that fails, errors or ends undecided counts as failed.
define formal_run
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for proof in $(1); do \
	  file=$${proof%%:*}; task=$${proof#*:}; test "$$task" = "$$proof" && task=""; \
	  name=$$file$${task:+_$$task}; start=$$(date +%s); \
	  $(SBY) -f -d $(FORMAL_BUILD)/$$name formal/$$file.sby $$task > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$$name.log | tail -n 1); \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' formal/$$file.sby); \
	  depth=$$(awk -v task="$$task:" '($$1 == "depth") || ($$1 == task && $$2 == "depth") { print $$NF }' \
	    formal/$$file.sby | tail -n 1); \
	  if [ "$$mode" = prove ]; then kind="unbounded"; else kind="bounded, depth $$depth"; fi; \
	  if [ "$$status" = PASS ]; then result=pass; passed=$$((passed + 1)); \
	  else result="FAIL ($${status:-no result})"; failed=$$((failed + 1)); fi; \
	  printf '%-22s %-18s %-20s %5d s\n' "$$name" "$$result" "$$kind" "$$seconds"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

.PHONY: formal formal-equiv formal-buffer-tail formal-mutants
formal: formal-mutants
	$(call formal_run,$(FORMAL_PROOFS))

# The equivalence proofs alone
formal-equiv: formal-mutants
	$(call formal_run,$(foreach entry,$(FORMAL_EQUIV),$(lastword $(subst :, ,$(entry)))))

formal-buffer-tail:
	$(call formal_run,$(FORMAL_BUFFER_TAIL))

formal-mutants:
	@mkdir -p $(NK_MUTANT_DIR)
	@$(foreach entry,$(FORMAL_EQUIV), \
	  $(PYTHON) scripts/mutants.py apply --out $(NK_MUTANT_DIR) $(firstword $(subst :, ,$(entry))) \
	  > /dev/null || exit 1;)

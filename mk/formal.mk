# ============================================================================
# formal.mk : SymbiYosys proofs at reduced sizes
# ============================================================================

SBY          ?= sby
FORMAL_BUILD := $(BUILD)/formal

# In the order run, as file or file:task of formal/<file>.sby
FORMAL_PROOFS := nk_async_fifo nk_sync_pulse \
                 nk_queue:register nk_queue:tt nk_queue:mixed nk_queue:host nk_buffer \
                 nk_sync_mid:close nk_sync_mid:insert

# One line per proof with its kind, depth and time, then the count. A proof
# that fails, errors or ends undecided counts as failed.
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_BUILD)
	@passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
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

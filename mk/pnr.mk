# ============================================================================
# pnr.mk : layout unit by unit, outside CI
# ============================================================================

include syn/units.mk

PNR_DIR   := $(BUILD)/pnr
PNR_UNITS  = $(or $(UNIT),$(NK_LAYOUTS))

.PHONY: pnr-report

# Every layout in turn (a unit, or each sub-unit of a unit over the layout
# size), then one row each. A layout that fails does not stop the others,
# and the report fails on its missing figures.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

# Run time and peak memory of the whole flow come from time(1)
pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt \
	  $(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* NK_UNIT=$* finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* NK_UNIT=$* \
	  NK_REPORT_DIR=$(CURDIR)/$(PNR_DIR)/$* RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=nk_pnr run > $(PNR_DIR)/$*/report.log 2>&1

# ============================================================================
# pnr.mk : layout unit by unit, outside CI
# ============================================================================

include syn/units.mk

PNR_DIR   := $(BUILD)/pnr
PNR_UNITS  = $(or $(UNIT),$(NK_LAYOUTS))

.PHONY: pnr-report pnr-layouts

# A flow target before finish (floorplan, place, cts, grt) stops each layout
# there, with no report. Detailed routing needs 10 to 13 GB, so a check of
# the floorplan or the global route beside other layouts uses this.
PNR_STAGE ?= finish

# Every layout in turn (a unit, or each sub-unit of a unit over the layout
# size), then one row each. A layout that fails does not stop the others,
# and the report fails on its missing figures.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	if [ "$(PNR_STAGE)" = finish ]; then \
	  $(MAKE) --no-print-directory pnr-report || status=1; \
	fi; \
	exit $$status

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR) $(PNR_UNITS)

pnr-layouts:
	@echo $(NK_LAYOUTS)

# Run time and peak memory of the whole flow come from time(1)
pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt \
	  $(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* NK_UNIT=$* $(PNR_STAGE) \
	  > $(PNR_DIR)/$*/flow.log 2>&1
	@test "$(PNR_STAGE)" != finish || \
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* NK_UNIT=$* \
	  NK_REPORT_DIR=$(CURDIR)/$(PNR_DIR)/$* RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  RUN_LOG_NAME_STEM=nk_pnr run > $(PNR_DIR)/$*/report.log 2>&1

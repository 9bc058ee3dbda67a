PNR_DIR = $(BUILD)/pnr
PNR_FILELIST ?= rtl/hfh_pnr.f
PNR_CORES ?= 4

# Each unit below the top is laid out on its own from the same config and SDC, because the block at
# the pnr size has 1,794,217 cells before placement (make synth-unit UNIT=hfh
# SYNTH_FILELIST=rtl/hfh_pnr.f), far above the 40,000 cells of one layout run.
PNR_UNITS ?= hfh_rx_parse hfh_frame hfh_seq hfh_gap hfh_buf hfh_recov hfh_fanout hfh_sched \
  hfh_ring hfh_regs

pnr_flow = $(MAKE) --no-print-directory -C $(PNR_DIR)/$(1) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) HFH_FILELIST=$(PNR_FILELIST) \
  HFH_LAYOUT=1 NUM_CORES=$(PNR_CORES)
pnr_reports = $(PNR_DIR)/$(1)/reports/asap7/$(1)/base

.PHONY: pnr pnr-unit

pnr:
	@mkdir -p $(PNR_DIR)
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-unit UNIT=$$unit || failed=1; \
	done; \
	{ printf '%-14s %-8s %8s %4s %10s %6s %6s %8s %8s %8s %8s\n' unit status cells mac 'area um2' \
	    unrout drc 'WC setup' 'WC hold' 'BC setup' 'BC hold'; \
	  for unit in $(PNR_UNITS); do \
	    cat $(PNR_DIR)/$$unit/row.txt 2> /dev/null || printf '%-14s %-8s\n' $$unit failed; \
	  done; } | tee $(PNR_DIR)/summary.txt; \
	exit $$failed

pnr-unit:
	@if [ -z "$(UNIT)" ]; then echo "pnr-unit: give the top module as UNIT=<module>" >&2; exit 1; fi
	@if [ -z "$${FLOW_HOME:-}" ]; then echo "pnr-unit: FLOW_HOME is not set" >&2; exit 1; fi
	@rm -rf $(PNR_DIR)/$(UNIT)
	@mkdir -p $(PNR_DIR)/$(UNIT)
	@echo "pnr $(UNIT) from $(PNR_FILELIST)"
	@$(call pnr_flow,$(UNIT)) finish > $(PNR_DIR)/$(UNIT)/flow.log 2>&1 || { \
	  tail -n 20 $(PNR_DIR)/$(UNIT)/flow.log; \
	  echo "pnr $(UNIT): the flow failed, see $(PNR_DIR)/$(UNIT)/flow.log" >&2; exit 1; }
	@$(call pnr_flow,$(UNIT)) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	  HFH_REPORT_DIR=$(abspath $(PNR_DIR)/$(UNIT)) > $(PNR_DIR)/$(UNIT)/report.log 2>&1 || { \
	  tail -n 20 $(PNR_DIR)/$(UNIT)/report.log; \
	  echo "pnr $(UNIT): the layout report failed, see $(PNR_DIR)/$(UNIT)/report.log" >&2; exit 1; }
	@status=0; syn/pnr_summary.pl $(PNR_DIR)/$(UNIT)/layout.txt \
	  $(call pnr_reports,$(UNIT))/5_route_drc.rpt > $(PNR_DIR)/$(UNIT)/row.txt || status=$$?; \
	cat $(PNR_DIR)/$(UNIT)/row.txt; \
	if [ $$status -eq 2 ]; then echo "pnr $(UNIT): misses, see $(PNR_DIR)/$(UNIT)" >&2; exit 1; \
	elif [ $$status -ne 0 ]; then rm -f $(PNR_DIR)/$(UNIT)/row.txt; exit 1; fi

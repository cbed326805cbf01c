FLOW_HOME ?= /opt/orfs/flow
OPENSTA ?= sta
OPENROAD ?= openroad

# SYN_TOP names a unit to run it alone at its default parameters, those of the build;
# SYN_BUILD=pnr synthesizes the layout build instead of the full one
SYN_TOP ?= svl2_top
SYN_BUILD ?= full
# SYN_VARIANT=io synthesizes the full build with the io slave
SYN_VARIANT ?= cpu
SYN_FLOW_VARIANT = $(SYN_BUILD)$(if $(filter io,$(SYN_VARIANT)),_io)
SYN_NAME = $(SYN_TOP)_$(SYN_FLOW_VARIANT)
SYN_DIR = $(BUILD)/syn
SYN_WORK = $(abspath $(SYN_DIR))/orfs
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_TOP)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_TOP)

SYN_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) SVL2_TOP=$(SYN_TOP) \
  SVL2_VARIANT=$(SYN_VARIANT) NUM_CORES=$(JOBS)

# liberty files of one corner, as the flow resolves them
syn_libs = $$($(SYN_FLOW) SVL2_BUILD=$(1) print-$(2)_LIB_FILES | sed -n 's/^$(2)_LIB_FILES: //p')

.PHONY: synth synth-timing pnr pnr-unit pnr-report

synth:
	@mkdir -p $(SYN_DIR)
	@start=$$(date +%s); \
	$(SYN_FLOW) SVL2_BUILD=$(SYN_BUILD) synth || exit 1; \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/synth_$(SYN_NAME).seconds
	@$(MAKE) --no-print-directory synth-timing

# data pins only: SVL2_UNPLACED drops the unbuffered reset net (see constraints.sdc)
synth-timing:
	SVL2_UNPLACED=1 SVL2_TOP=$(SYN_TOP) SVL2_SDC=syn/constraints.sdc \
	  SVL2_LIBS="$(call syn_libs,$(SYN_BUILD),WC)" \
	  SVL2_NETLIST=$(SYN_RESULTS)/$(SYN_FLOW_VARIANT)/1_2_yosys.v \
	  SVL2_SECONDS="$$(cat $(SYN_DIR)/synth_$(SYN_NAME).seconds 2>/dev/null)" \
	  SVL2_REPORT=$(SYN_DIR)/synth_$(SYN_NAME).rpt \
	  SVL2_PATHS=$(SYN_DIR)/synth_$(SYN_NAME)_paths.rpt \
	  $(OPENSTA) -no_init -no_splash -exit syn/synth_timing.tcl \
	  > $(SYN_DIR)/synth_$(SYN_NAME).log 2>&1 || { tail -20 $(SYN_DIR)/synth_$(SYN_NAME).log; exit 1; }
	@cat $(SYN_DIR)/synth_$(SYN_NAME).rpt

# layout of the pnr build, unit by unit, because the whole block is far above the 40,000
# cells of one layout run; each unit is its own top at the pnr parameters, from the same config
# and SDC. The port is laid out as its links, bank arbiters and snoop response and ack unit,
# because it is above the limit as one unit. Runs for hours and never in ci; PNR_UNITS=svl2_csr
# runs one unit. Every unit is run, and the target fails at the end if any of them failed or is
# not clean.
PNR_UNITS ?= svl2_csr svl2_cmo_seq svl2_tokens svl2_quota svl2_credit svl2_snoop svl2_mshr \
  svl2_tagpipe svl2_data svl2_mem svl2_port_bank_arb svl2_port_link svl2_port_fwd

pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit SYN_TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "layout failed or not clean:$$failed"; exit 1; fi

pnr-unit:
	@mkdir -p $(SYN_DIR)
	$(SYN_FLOW) SVL2_BUILD=pnr finish
	@$(MAKE) --no-print-directory pnr-report

# the script exits nonzero for a layout that is not clean, after writing its reports, and for
# a missing input, before its report is complete
pnr-report:
	@rm -f $(SYN_DIR)/pnr_$(SYN_TOP).rpt
	@SVL2_RESULTS=$(SYN_RESULTS)/pnr SVL2_REPORTS=$(SYN_REPORTS)/pnr SVL2_TOP=$(SYN_TOP) \
	  SVL2_LOGS=$(SYN_WORK)/logs/asap7/$(SYN_TOP)/pnr \
	  SVL2_WC_LIBS="$(call syn_libs,pnr,WC)" SVL2_BC_LIBS="$(call syn_libs,pnr,BC)" \
	  SVL2_REPORT=$(SYN_DIR)/pnr_$(SYN_TOP).rpt SVL2_PATHS=$(SYN_DIR)/pnr_$(SYN_TOP)_paths.rpt \
	  $(OPENROAD) -no_init -no_splash -exit syn/pnr_report.tcl \
	  > $(SYN_DIR)/pnr_$(SYN_TOP).log 2>&1; status=$$?; \
	if grep -q '^layout' $(SYN_DIR)/pnr_$(SYN_TOP).rpt 2>/dev/null; then \
	  cat $(SYN_DIR)/pnr_$(SYN_TOP).rpt; \
	else \
	  tail -20 $(SYN_DIR)/pnr_$(SYN_TOP).log; \
	fi; \
	exit $$status

include syn/netlist.mk

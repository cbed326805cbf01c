UNIT_CSR_DIR := $(BUILD)/unit/csr
UNIT_CSR_RTL := rtl/svl2_pkg.sv rtl/svl2_csr.sv
UNIT_CSR_SEEDS ?= 1 2 3
UNIT_CSR_ROUNDS ?= 200
UNIT_CSR_CFGS ?= small:0 full:1

.PHONY: unit-csr
unit: unit-csr

unit-csr:
	@mkdir -p $(UNIT_CSR_DIR)
	@for c in $(UNIT_CSR_CFGS); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -GCfgSel=$$sel --top-module tb_csr -Mdir $(UNIT_CSR_DIR)/$$name \
	    $(UNIT_CSR_RTL) dv/unit/csr/tb_csr.sv >$(UNIT_CSR_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_CSR_DIR)/$$name.build.log; echo "unit-csr $$name: build FAIL"; exit 1; }; \
	  for s in $(UNIT_CSR_SEEDS); do \
	    $(UNIT_CSR_DIR)/$$name/Vtb_csr +seed=$$s +rounds=$(UNIT_CSR_ROUNDS) \
	      $(call unit_coverage_file,$(UNIT_CSR_DIR)/$$name.seed$$s) \
	      >$(UNIT_CSR_DIR)/$$name.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_CSR_DIR)/$$name.seed$$s.log; then \
	      echo "unit-csr $$name seed $$s: pass"; \
	    else \
	      tail -n 30 $(UNIT_CSR_DIR)/$$name.seed$$s.log; \
	      echo "unit-csr $$name seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done

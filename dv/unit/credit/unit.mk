UNIT_CREDIT_DIR := $(BUILD)/unit/credit
UNIT_CREDIT_RTL := rtl/svl2_pkg.sv rtl/svl2_fifo.sv rtl/svl2_rr_arb.sv rtl/svl2_csr.sv \
  rtl/svl2_quota.sv rtl/svl2_credit.sv rtl/svl2_tokens.sv
UNIT_CREDIT_SEEDS ?= 1 2 3
UNIT_CREDIT_CYCLES ?= 20000
UNIT_CREDIT_CFGS ?= small:0 full:1 formal:2 small_io:3

.PHONY: unit-credit
unit: unit-credit

unit-credit:
	@mkdir -p $(UNIT_CREDIT_DIR)
	@for c in $(UNIT_CREDIT_CFGS); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -GCfgSel=$$sel --top-module tb_credit -Mdir $(UNIT_CREDIT_DIR)/$$name \
	    $(UNIT_CREDIT_RTL) dv/unit/credit/tb_credit.sv >$(UNIT_CREDIT_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_CREDIT_DIR)/$$name.build.log; echo "unit-credit $$name: build FAIL"; exit 1; }; \
	  for s in $(UNIT_CREDIT_SEEDS); do \
	    $(UNIT_CREDIT_DIR)/$$name/Vtb_credit +seed=$$s +cycles=$(UNIT_CREDIT_CYCLES) \
	      $(call unit_coverage_file,$(UNIT_CREDIT_DIR)/$$name.seed$$s) \
	      >$(UNIT_CREDIT_DIR)/$$name.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_CREDIT_DIR)/$$name.seed$$s.log; then \
	      echo "unit-credit $$name seed $$s: pass"; \
	    else \
	      tail -n 30 $(UNIT_CREDIT_DIR)/$$name.seed$$s.log; \
	      echo "unit-credit $$name seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done

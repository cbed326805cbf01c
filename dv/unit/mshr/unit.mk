UNIT_MSHR_DIR := $(BUILD)/unit/mshr
UNIT_MSHR_RTL := rtl/svl2_pkg.sv rtl/svl2_fifo.sv rtl/svl2_rr_arb.sv rtl/svl2_wait_pool.sv \
  rtl/svl2_sram_1r1w.sv rtl/svl2_mshr_pick.sv rtl/svl2_mshr_victim.sv rtl/svl2_mshr_free.sv \
  rtl/svl2_mshr_line.sv rtl/svl2_mshr.sv \
  rtl/svl2_snoop.sv
UNIT_MSHR_SEEDS ?= 1 2 3 4 5 6 7 8
UNIT_MSHR_CYCLES ?= 20000
UNIT_MSHR_CFGS := small:0 full:1 pnr:2 formal:3

.PHONY: unit-mshr
unit: unit-mshr

unit-mshr:
	@mkdir -p $(UNIT_MSHR_DIR)
	@for c in $(UNIT_MSHR_CFGS); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -GCfgSel=$$sel --top-module tb_mshr -Mdir $(UNIT_MSHR_DIR)/$$name \
	    $(UNIT_MSHR_RTL) dv/unit/mshr/tb_mshr.sv >$(UNIT_MSHR_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_MSHR_DIR)/$$name.build.log; echo "unit-mshr $$name: build FAIL"; exit 1; }; \
	  for s in $(UNIT_MSHR_SEEDS); do \
	    $(UNIT_MSHR_DIR)/$$name/Vtb_mshr +seed=$$s +cycles=$(UNIT_MSHR_CYCLES) \
	      $(call unit_coverage_file,$(UNIT_MSHR_DIR)/$$name.seed$$s) \
	      >$(UNIT_MSHR_DIR)/$$name.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_MSHR_DIR)/$$name.seed$$s.log; then \
	      echo "unit-mshr $$name seed $$s: pass"; \
	    else \
	      tail -n 30 $(UNIT_MSHR_DIR)/$$name.seed$$s.log; \
	      echo "unit-mshr $$name seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done

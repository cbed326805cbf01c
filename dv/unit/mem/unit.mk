UNIT_MEM_DIR := $(BUILD)/unit/mem
UNIT_MEM_RTL := rtl/svl2_pkg.sv rtl/svl2_fifo.sv rtl/svl2_rr_arb.sv rtl/svl2_mem_rd.sv \
  rtl/svl2_sram_1r1w.sv rtl/svl2_mem_wbuf_table.sv rtl/svl2_mem_wbuf_data.sv \
  rtl/svl2_mem_wbuf.sv rtl/svl2_mem.sv
UNIT_MEM_SEEDS ?= 1 2 3
UNIT_MEM_CYCLES ?= 20000
# the pnr sizes match the small build here; add pnr:2 to run them too
UNIT_MEM_CFGS ?= small:0 full:1

.PHONY: unit-mem
unit: unit-mem

unit-mem:
	@mkdir -p $(UNIT_MEM_DIR)
	@for c in $(UNIT_MEM_CFGS); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	    -GCfgSel=$$sel --top-module tb_mem -Mdir $(UNIT_MEM_DIR)/$$name \
	    $(UNIT_MEM_RTL) dv/unit/mem/tb_mem.sv >$(UNIT_MEM_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_MEM_DIR)/$$name.build.log; echo "unit-mem $$name: build FAIL"; exit 1; }; \
	  for s in $(UNIT_MEM_SEEDS); do \
	    $(UNIT_MEM_DIR)/$$name/Vtb_mem +seed=$$s +cycles=$(UNIT_MEM_CYCLES) \
	      $(call unit_coverage_file,$(UNIT_MEM_DIR)/$$name.seed$$s) \
	      >$(UNIT_MEM_DIR)/$$name.seed$$s.log 2>&1; \
	    if grep -q '^PASS' $(UNIT_MEM_DIR)/$$name.seed$$s.log; then \
	      echo "unit-mem $$name seed $$s: pass"; \
	    else \
	      tail -n 30 $(UNIT_MEM_DIR)/$$name.seed$$s.log; \
	      echo "unit-mem $$name seed $$s: FAIL"; exit 1; \
	    fi; \
	  done; \
	done

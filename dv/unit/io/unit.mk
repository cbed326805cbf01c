UNIT_IO_DIR := $(BUILD)/unit/io
UNIT_IO_RUNS ?= small:0:1 small:0:2 small:0:3 full:1:1

.PHONY: unit-io
unit: unit-io

unit-io:
	@mkdir -p $(UNIT_IO_DIR)
	@for c in $$(echo $(UNIT_IO_RUNS) | tr ' ' '\n' | cut -d: -f1,2 | sort -u); do \
	  name=$${c%%:*}; sel=$${c##*:}; \
	  $(VERILATOR) --binary --output-groups 0 --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	    -GCfgSel=$$sel --top-module tb_io -Mdir $(UNIT_IO_DIR)/$$name \
	    -f rtl/svl2.f dv/unit/io/tb_io.sv >$(UNIT_IO_DIR)/$$name.build.log 2>&1 \
	    || { cat $(UNIT_IO_DIR)/$$name.build.log; echo "unit-io $$name: build FAIL"; exit 1; }; \
	done
	@for run in $(UNIT_IO_RUNS); do \
	  name=$$(echo $$run | cut -d: -f1); s=$$(echo $$run | cut -d: -f3); \
	  $(UNIT_IO_DIR)/$$name/Vtb_io +seed=$$s \
	    $(call unit_coverage_file,$(UNIT_IO_DIR)/$$name.seed$$s) \
	    >$(UNIT_IO_DIR)/$$name.seed$$s.log 2>&1; \
	  grep 'throughput' $(UNIT_IO_DIR)/$$name.seed$$s.log; \
	  if grep -q '^PASS' $(UNIT_IO_DIR)/$$name.seed$$s.log; then \
	    echo "unit-io $$name seed $$s: pass"; \
	  else \
	    tail -n 30 $(UNIT_IO_DIR)/$$name.seed$$s.log; \
	    echo "unit-io $$name seed $$s: FAIL"; exit 1; \
	  fi; \
	done

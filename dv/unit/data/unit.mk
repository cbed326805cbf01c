UNIT_DATA_DIR := $(BUILD)/unit/data
UNIT_DATA_RTL := rtl/svl2_pkg.sv rtl/svl2_fifo.sv rtl/svl2_secded_enc.sv \
  rtl/svl2_secded_dec.sv rtl/svl2_sram_sp.sv rtl/svl2_data.sv
UNIT_DATA_FLAGS := --binary --output-groups 0 --timing --assert -Wno-fatal -Idv/unit/data -j $(JOBS)
UNIT_DATA_CFGS := CfgSmall CfgFull

.PHONY: unit-data
unit: unit-data

unit-data:
	@mkdir -p $(UNIT_DATA_DIR)
	$(VERILATOR) $(UNIT_DATA_FLAGS) rtl/svl2_pkg.sv rtl/svl2_secded_enc.sv \
	  rtl/svl2_secded_dec.sv dv/unit/data/svl2_tb_secded.sv --top-module svl2_tb_secded \
	  -Mdir $(UNIT_DATA_DIR)/secded > $(UNIT_DATA_DIR)/secded_build.log 2>&1 \
	  || { cat $(UNIT_DATA_DIR)/secded_build.log; echo "unit-data secded: build FAIL"; exit 1; }
	$(UNIT_DATA_DIR)/secded/Vsvl2_tb_secded $(call unit_coverage_file,$(UNIT_DATA_DIR)/secded)
	@for cfg in $(UNIT_DATA_CFGS); do \
	  echo "svl2_tb_data $$cfg"; \
	  $(VERILATOR) $(UNIT_DATA_FLAGS) +define+SVL2_TB_CFG=svl2_pkg::$$cfg $(UNIT_DATA_RTL) \
	    dv/unit/data/svl2_tb_data.sv --top-module svl2_tb_data -Mdir $(UNIT_DATA_DIR)/$$cfg \
	    > $(UNIT_DATA_DIR)/$${cfg}_build.log 2>&1 \
	    || { cat $(UNIT_DATA_DIR)/$${cfg}_build.log; echo "unit-data $$cfg: build FAIL"; exit 1; }; \
	  $(UNIT_DATA_DIR)/$$cfg/Vsvl2_tb_data +seed=1 \
	    $(call unit_coverage_file,$(UNIT_DATA_DIR)/$$cfg) || exit 1; \
	done

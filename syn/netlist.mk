IVERILOG ?= iverilog
VVP ?= vvp

NETLIST_DIR = $(BUILD)/netlist
NETLIST_RESULTS = $(SYN_WORK)/results/asap7/svl2_top/pnr
NETLIST_FILE = $(NETLIST_RESULTS)/1_2_yosys.v
NETLIST_STAT = $(SYN_WORK)/reports/asap7/svl2_top/pnr/synth_stat.txt
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_MACROS = $(wildcard rtl/asap7/*.sv)
NETLIST_TEST ?= +test=smoke
NETLIST_SEED ?= 1

# the platform's cell models, read where they lie; dff.v repeats three flops of the SEQ models
netlist_cells = $$(ls $(NETLIST_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(NETLIST_CELL_DIR)/empty.v

# widths of the netlist ports that the X start bench drives, from their declarations
netlist_port_widths = for port in core_req_valid_i core_req_i core_snprsp_i core_ack_i m_axi_arid_o; do \
  msb=$$(sed -n "s/^ *\(input\|output\) \[\([0-9]*\):0\] $$port;$$/\2/p" $(NETLIST_FILE)); \
  test -n "$$msb" || { echo "netlist-xstart: no port $$port in $(NETLIST_FILE)"; exit 1; }; \
  eval "width_$$port=$$(( msb + 1 ))"; \
done

NETLIST_VERILATOR_FLAGS = --cc --exe --main --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
  --top-module svl2_tb_top -DSVL2_CFG=CfgPnr -DSVL2_TB_NETLIST \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 -j $(JOBS)

.PHONY: netlist-check netlist-synth netlist-test netlist-xstart

# both checks run even when the first fails
netlist-check: netlist-synth
	@status=0; \
	$(MAKE) --no-print-directory netlist-test || status=1; \
	$(MAKE) --no-print-directory netlist-xstart || status=1; \
	if [ $$status = 0 ]; then echo "netlist-check: pass"; else echo "netlist-check: FAIL"; fi; \
	exit $$status

# the flow's own dependencies decide whether synthesis runs again
netlist-synth:
	@mkdir -p $(NETLIST_DIR)
	@$(SYN_FLOW) SVL2_TOP=svl2_top SVL2_BUILD=pnr $(NETLIST_FILE) > $(NETLIST_DIR)/synth.log 2>&1 || \
	  { tail -20 $(NETLIST_DIR)/synth.log; echo "netlist-synth: synthesis of the pnr build FAIL"; exit 1; }
	@test -s $(NETLIST_FILE) || { echo "netlist-synth: no netlist at $(NETLIST_FILE)"; exit 1; }
	@test -s $(NETLIST_STAT) || { echo "netlist-synth: no cell report at $(NETLIST_STAT)"; exit 1; }
	@cells=$$(sed -n 's/^ *\([0-9]\+\) .*cells$$/\1/p' $(NETLIST_STAT) | tail -1); \
	test -n "$$cells" || { echo "netlist-synth: no cell count in $(NETLIST_STAT)"; exit 1; }; \
	echo "netlist-synth: $$cells cells in $(NETLIST_FILE)"

netlist-test: netlist-synth
	@mkdir -p $(NETLIST_DIR)/test
	@start=$$(date +%s); \
	$(VERILATOR) $(NETLIST_VERILATOR_FLAGS) --Mdir $(NETLIST_DIR)/test --prefix Vsvl2_tb_top \
	  -o Vsvl2_tb rtl/svl2_pkg.sv rtl/svl2_io_pkg.sv +incdir+dv/tb dv/tb/svl2_tb_pkg.sv \
	  dv/tb/svl2_tb_top.sv $(NETLIST_FILE) $(NETLIST_MACROS) $(netlist_cells) \
	  > $(NETLIST_DIR)/test_build.log 2>&1 && \
	$(PYTHON) -c 'import sys; sys.path.insert(0, "dv"); import run_tests, pathlib; \
	  run_tests.initial_rules(pathlib.Path(sys.argv[1]), "Vsvl2_tb_top")' $(NETLIST_DIR)/test && \
	$(MAKE) -C $(NETLIST_DIR)/test -f Vsvl2_tb_top.mk -f initial_opt.mk -j $(JOBS) \
	  >> $(NETLIST_DIR)/test_build.log 2>&1 || \
	  { tail -20 $(NETLIST_DIR)/test_build.log; echo "netlist-test: build FAIL"; exit 1; }; \
	built=$$(date +%s); \
	$(NETLIST_DIR)/test/Vsvl2_tb +verilator+seed+$(NETLIST_SEED) +verilator+rand+reset+2 \
	  +seed=$(NETLIST_SEED) $(NETLIST_TEST) > $(NETLIST_DIR)/test.log 2>&1; code=$$?; \
	echo "netlist-test: build $$(( built - start )) s, run $$(( $$(date +%s) - built )) s"; \
	if [ $$code = 0 ] && grep -q '^TEST PASSED' $(NETLIST_DIR)/test.log; then \
	  echo "netlist-test: $(NETLIST_TEST) on the netlist: pass"; \
	else \
	  tail -20 $(NETLIST_DIR)/test.log; echo "netlist-test: $(NETLIST_TEST) on the netlist: FAIL"; exit 1; \
	fi

netlist-xstart: netlist-synth
	@mkdir -p $(NETLIST_DIR)/xstart
	@start=$$(date +%s); \
	$(netlist_port_widths); \
	$(IVERILOG) -g2012 -s svl2_tb_xstart -o $(NETLIST_DIR)/xstart/xstart.vvp \
	  -Psvl2_tb_xstart.Cores=$$width_core_req_valid_i \
	  -Psvl2_tb_xstart.CoreReqWidth=$$width_core_req_i \
	  -Psvl2_tb_xstart.CoreSnprspWidth=$$width_core_snprsp_i \
	  -Psvl2_tb_xstart.CoreAckWidth=$$width_core_ack_i \
	  -Psvl2_tb_xstart.AxiIdWidth=$$width_m_axi_arid_o \
	  dv/netlist/svl2_tb_xstart.sv $(NETLIST_FILE) $(NETLIST_MACROS) $(netlist_cells) \
	  > $(NETLIST_DIR)/xstart_build.log 2>&1 || \
	  { tail -20 $(NETLIST_DIR)/xstart_build.log; echo "netlist-xstart: build FAIL"; exit 1; }; \
	built=$$(date +%s); \
	$(VVP) -n $(NETLIST_DIR)/xstart/xstart.vvp > $(NETLIST_DIR)/xstart.log 2>&1; code=$$?; \
	echo "netlist-xstart: build $$(( built - start )) s, run $$(( $$(date +%s) - built )) s"; \
	if [ $$code = 0 ] && grep -q '^XSTART PASSED' $(NETLIST_DIR)/xstart.log; then \
	  echo "netlist-xstart: control outputs known from reset on: pass"; \
	else \
	  tail -30 $(NETLIST_DIR)/xstart.log; echo "netlist-xstart: FAIL"; exit 1; \
	fi

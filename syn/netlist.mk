IVERILOG ?= iverilog
VVP ?= vvp

NETLIST_DIR = $(BUILD)/netlist
NETLIST_RESULTS = $(SYN_WORK)/results/asap7/svl2_top/pnr
NETLIST_FILE = $(NETLIST_RESULTS)/1_2_yosys.v
NETLIST_STAT = $(SYN_WORK)/reports/asap7/svl2_top/pnr/synth_stat.txt
NETLIST_GATES = $(NETLIST_DIR)/svl2_top_gates.v
NETLIST_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NETLIST_MACROS = $(wildcard rtl/asap7/*.sv)
NETLIST_TEST ?= +test=smoke
NETLIST_SEED ?= 1

# time limits, past which a step fails
NETLIST_BUILD_SECONDS ?= 7200
NETLIST_RUN_SECONDS ?= 3600

# the platform's cell models for Icarus, read where they lie; dff.v repeats three flops of the
# SEQ models
netlist_cells = $$(ls $(NETLIST_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(NETLIST_CELL_DIR)/empty.v

# widths of the netlist ports that the X start bench drives, from their declarations
netlist_port_widths = \
for port in core_req_valid_i core_req_i core_snprsp_i core_ack_i m_axi_arid_o; do \
  msb=$$(sed -n "s/^ *\(input\|output\) \[\([0-9]*\):0\] $$port;$$/\2/p" $(NETLIST_FILE)); \
  test -n "$$msb" || { echo "netlist-xstart: no port $$port in $(NETLIST_FILE)"; exit 1; }; \
  eval "width_$$port=$$(( msb + 1 ))"; \
done

NETLIST_VERILATOR_FLAGS = --cc --exe --main --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --top-module svl2_tb_top -DSVL2_CFG=CfgPnr -DSVL2_TB_NETLIST \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 -j $(JOBS)

.PHONY: netlist-check netlist-synth netlist-gates netlist-test netlist-xstart

# the X start runs first because it is short, and both run even when the first fails
netlist-check: netlist-synth
	@status=0; \
	$(MAKE) --no-print-directory netlist-xstart || status=1; \
	$(MAKE) --no-print-directory netlist-test || status=1; \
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

# the standard cells as gates from their Liberty functions, the macros kept for their models
$(NETLIST_GATES): $(NETLIST_FILE) dv/netlist/svl2_netlist_gates.tcl
	@mkdir -p $(NETLIST_DIR)
	@start=$$(date +%s); \
	SVL2_LIBS="$(call syn_libs,pnr,WC)" SVL2_NETLIST=$(NETLIST_FILE) SVL2_GATES=$@.tmp \
	  timeout $(NETLIST_BUILD_SECONDS) $(YOSYS) -q -l $(NETLIST_DIR)/gates.log \
	  -c dv/netlist/svl2_netlist_gates.tcl > /dev/null 2>&1 || \
	  { rm -f $@.tmp; tail -20 $(NETLIST_DIR)/gates.log; echo "netlist-gates: FAIL"; exit 1; }; \
	mv $@.tmp $@; \
	echo "netlist-gates: $@ written in $$(( $$(date +%s) - start )) s"

netlist-gates: netlist-synth
	@$(MAKE) --no-print-directory $(NETLIST_GATES)

netlist-test: netlist-gates
	@mkdir -p $(NETLIST_DIR)/test
	@start=$$(date +%s); \
	timeout $(NETLIST_BUILD_SECONDS) $(VERILATOR) $(NETLIST_VERILATOR_FLAGS) \
	  --Mdir $(NETLIST_DIR)/test --prefix Vsvl2_tb_top -o Vsvl2_tb rtl/svl2_pkg.sv rtl/svl2_io_pkg.sv +incdir+dv/tb \
	  dv/tb/svl2_tb_pkg.sv dv/tb/svl2_tb_top.sv $(NETLIST_GATES) $(NETLIST_MACROS) \
	  > $(NETLIST_DIR)/test_build.log 2>&1 && \
	$(PYTHON) -c 'import sys; sys.path.insert(0, "dv"); import run_tests, pathlib; \
	  run_tests.initial_rules(pathlib.Path(sys.argv[1]), "Vsvl2_tb_top")' $(NETLIST_DIR)/test && \
	timeout $(NETLIST_BUILD_SECONDS) $(MAKE) -C $(NETLIST_DIR)/test -f Vsvl2_tb_top.mk \
	  -f initial_opt.mk -j $(JOBS) \
	  >> $(NETLIST_DIR)/test_build.log 2>&1 || \
	  { tail -20 $(NETLIST_DIR)/test_build.log; echo "netlist-test: build FAIL"; exit 1; }; \
	built=$$(date +%s); \
	timeout $(NETLIST_RUN_SECONDS) $(NETLIST_DIR)/test/Vsvl2_tb +verilator+seed+$(NETLIST_SEED) \
	  +verilator+rand+reset+2 +seed=$(NETLIST_SEED) $(NETLIST_TEST) > $(NETLIST_DIR)/test.log 2>&1; code=$$?; \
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
	timeout $(NETLIST_BUILD_SECONDS) $(IVERILOG) -g2012 -s svl2_tb_xstart -o $(NETLIST_DIR)/xstart/xstart.vvp \
	  -Psvl2_tb_xstart.Cores=$$width_core_req_valid_i \
	  -Psvl2_tb_xstart.CoreReqWidth=$$width_core_req_i \
	  -Psvl2_tb_xstart.CoreSnprspWidth=$$width_core_snprsp_i \
	  -Psvl2_tb_xstart.CoreAckWidth=$$width_core_ack_i \
	  -Psvl2_tb_xstart.AxiIdWidth=$$width_m_axi_arid_o \
	  dv/netlist/svl2_tb_xstart.sv $(NETLIST_FILE) $(NETLIST_MACROS) $(netlist_cells) \
	  > $(NETLIST_DIR)/xstart_build.log 2>&1 || \
	  { tail -20 $(NETLIST_DIR)/xstart_build.log; echo "netlist-xstart: build FAIL"; exit 1; }; \
	built=$$(date +%s); \
	timeout $(NETLIST_RUN_SECONDS) $(VVP) -n $(NETLIST_DIR)/xstart/xstart.vvp > $(NETLIST_DIR)/xstart.log 2>&1; code=$$?; \
	echo "netlist-xstart: build $$(( built - start )) s, run $$(( $$(date +%s) - built )) s"; \
	if [ $$code = 0 ] && grep -q '^XSTART PASSED' $(NETLIST_DIR)/xstart.log; then \
	  echo "netlist-xstart: control outputs known from reset on: pass"; \
	else \
	  tail -30 $(NETLIST_DIR)/xstart.log; echo "netlist-xstart: FAIL"; exit 1; \
	fi

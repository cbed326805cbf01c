COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
VERILATOR_COVERAGE ?= verilator_coverage
UNIT_PARALLEL ?= 4

# a unit run of a coverage build writes its own data file
unit_coverage_file = $(if $(COVERAGE),+verilator+coverage+file+$(1).dat)

# data files of each build; the io unit test and the io runs of other units count for the io build
COVERAGE_UNIT_IO = $(wildcard $(COVERAGE_DIR)/unit/io/*.dat $(COVERAGE_DIR)/unit/*/*_io.*.dat)
COVERAGE_UNIT_CPU = $(filter-out $(COVERAGE_UNIT_IO),$(wildcard $(COVERAGE_DIR)/unit/*/*.dat))
COVERAGE_TEST_CPU = $(wildcard $(COVERAGE_DIR)/dv/logs/*.dat)
COVERAGE_TEST_IO = $(wildcard $(COVERAGE_DIR)/dv/io/logs/*.dat)

.PHONY: coverage coverage-unit coverage-test coverage-test-cpu coverage-test-io coverage-report

# the unit runs first, then both top-level lists side by side, then the reports; make ci runs
# the same steps, so its tests are the coverage runs
coverage:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory coverage-unit || status=1; \
	$(MAKE) --no-print-directory coverage-test || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# every unit runs even when another fails
coverage-unit:
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(UNIT_PARALLEL) unit BUILD=$(COVERAGE_DIR) COVERAGE=1 \
	  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" > $(COVERAGE_DIR)/unit.log 2>&1; status=$$?; \
	grep -E '^unit-.*: (pass|FAIL)' $(COVERAGE_DIR)/unit.log; \
	echo "coverage-unit: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'FAIL|Error' $(COVERAGE_DIR)/unit.log; \
	  echo "coverage: a unit test failed"; exit 1; fi

# both builds' lists side by side, each into its own log, then one closing line for both
coverage-test:
	@mkdir -p $(COVERAGE_DIR)
	@status=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory coverage-test-io > $(COVERAGE_DIR)/lane_io.log 2>&1 & io_pid=$$!; \
	$(MAKE) --no-print-directory coverage-test-cpu > $(COVERAGE_DIR)/lane_cpu.log 2>&1 || status=1; \
	wait $$io_pid || status=1; \
	passed=0; failed=0; \
	for v in cpu io; do \
	  echo "top-level tests, $$v build"; cat $(COVERAGE_DIR)/test_$$v.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COVERAGE_DIR)/test_$$v.log | tail -1); \
	  if [ -z "$$line" ]; then echo "no result line from the $$v tests"; status=1; continue; fi; \
	  passed=$$((passed + $$(echo "$$line" | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo "$$line" | cut -d' ' -f3))); \
	done; \
	echo "top-level tests: $$(( $$(date +%s) - start )) s"; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test_summary.log; exit $$status

coverage-test-cpu coverage-test-io: coverage-test-%:
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	$(PYTHON) dv/run_tests.py --coverage --variant $* --build $(COVERAGE_DIR)/dv \
	  --jobs $(JOBS) > $(COVERAGE_DIR)/test_$*.log 2>&1; status=$$?; \
	echo "coverage-test-$*: $$(( $$(date +%s) - start )) s" | tee -a $(COVERAGE_DIR)/test_$*.log; \
	exit $$status

# every test of both lists must have left its data file, known issues included
coverage_list_names = $(shell sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d' -e 's/[[:space:]]*|.*//' $(1))

# one report per build, then the block over both, which decides
coverage-report:
	@status=0; \
	for t in $(call coverage_list_names,dv/tests/cases/tests.txt); do \
	  [ -s $(COVERAGE_DIR)/dv/logs/$$t.dat ] || { echo "coverage: no data from cpu test $$t"; status=1; }; \
	done; \
	for t in $(call coverage_list_names,dv/tests/cases/tests_io.txt); do \
	  [ -s $(COVERAGE_DIR)/dv/io/logs/$$t.dat ] || { echo "coverage: no data from io test $$t"; status=1; }; \
	done; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/cpu.dat $(COVERAGE_UNIT_CPU) $(COVERAGE_TEST_CPU) || status=1; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/io.dat $(COVERAGE_UNIT_IO) $(COVERAGE_TEST_IO) || status=1; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/cpu.dat \
	  $(COVERAGE_DIR)/io.dat || status=1; \
	for part in cpu io; do \
	  $(PYTHON) dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --build \
	    --title "$$part build" $(COVERAGE_DIR)/$$part.dat > $(COVERAGE_DIR)/report_$$part.txt || status=1; \
	done; \
	$(PYTHON) dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
	  --title "block, both builds" $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/report_merged.txt \
	  || status=1; \
	cp $(COVERAGE_DIR)/report_merged.txt $(COVERAGE_DIR)/report.txt; \
	cat $(COVERAGE_DIR)/report_cpu.txt $(COVERAGE_DIR)/report_io.txt $(COVERAGE_DIR)/report_merged.txt; \
	exit $$status

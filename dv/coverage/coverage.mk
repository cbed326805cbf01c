COVERAGE_DIR := $(BUILD)/coverage
# the C++ of a coverage build compiles without optimization, which takes a fraction of the time
COVERAGE_FLAGS := --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 \
  -MAKEFLAGS OPT_GLOBAL=-O0
VERILATOR_COVERAGE ?= verilator_coverage

# a unit run of a coverage build writes its own data file
unit_coverage_file = $(if $(COVERAGE),+verilator+coverage+file+$(1).dat)

# data files of each build; the io unit test runs the io build
COVERAGE_UNIT_IO = $(wildcard $(COVERAGE_DIR)/unit/io/*.dat)
COVERAGE_UNIT_CPU = $(filter-out $(COVERAGE_UNIT_IO),$(wildcard $(COVERAGE_DIR)/unit/*/*.dat))
COVERAGE_TEST_CPU = $(wildcard $(COVERAGE_DIR)/dv/logs/*.dat)
COVERAGE_TEST_IO = $(wildcard $(COVERAGE_DIR)/dv/io/logs/*.dat)

.PHONY: coverage coverage-unit coverage-test coverage-test-cpu coverage-test-io coverage-report

# the unit runs and the top-level lists run side by side, one simulation each at a time
coverage:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory coverage-unit > $(COVERAGE_DIR)/unit_lane.log 2>&1 & unit_pid=$$!; \
	$(MAKE) --no-print-directory coverage-test JOBS=$(JOBS) || status=1; \
	echo "coverage: top-level lists done after $$(( $$(date +%s) - start )) s"; \
	wait $$unit_pid || status=1; \
	cat $(COVERAGE_DIR)/unit_lane.log; \
	echo "coverage: unit runs done after $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s"; \
	exit $$status

# every unit runs even when another fails
coverage-unit:
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k unit BUILD=$(COVERAGE_DIR) COVERAGE=1 \
	  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" > $(COVERAGE_DIR)/unit.log 2>&1; status=$$?; \
	echo "coverage-unit: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'FAIL|Error' $(COVERAGE_DIR)/unit.log; \
	  echo "coverage: a unit test failed"; exit 1; fi

# both builds' lists, one after the other, each with one test at a time
coverage-test:
	@status=0; \
	$(MAKE) --no-print-directory coverage-test-cpu || status=1; \
	$(MAKE) --no-print-directory coverage-test-io || status=1; \
	exit $$status

coverage-test-cpu coverage-test-io: coverage-test-%:
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); \
	$(PYTHON) dv/run_tests.py --coverage --variant $* --build $(COVERAGE_DIR)/dv \
	  --jobs 1 --build-jobs $(JOBS) > $(COVERAGE_DIR)/test_$*.log 2>&1; status=$$?; \
	grep -v '^PASS' $(COVERAGE_DIR)/test_$*.log; \
	echo "coverage-test-$*: $$(( $$(date +%s) - start )) s"; exit $$status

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

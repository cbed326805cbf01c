COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
VERILATOR_COVERAGE ?= verilator_coverage

# a unit run of a coverage build writes its own data file
unit_coverage_file = $(if $(COVERAGE),+verilator+coverage+file+$(1).dat)

.PHONY: coverage coverage-unit coverage-test coverage-report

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
	$(MAKE) --no-print-directory -k unit BUILD=$(COVERAGE_DIR) COVERAGE=1 \
	  VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" > $(COVERAGE_DIR)/unit.log 2>&1 \
	  || { grep -E 'FAIL|Error' $(COVERAGE_DIR)/unit.log; echo "coverage: a unit test failed"; exit 1; }

coverage-test:
	@$(PYTHON) dv/run_tests.py --coverage --variant $(VARIANT) --build $(COVERAGE_DIR)/dv \
	  --jobs $(JOBS) > $(COVERAGE_DIR)/test.log 2>&1; status=$$?; \
	grep -v '^PASS' $(COVERAGE_DIR)/test.log; exit $$status

coverage-report:
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat \
	  $(wildcard $(COVERAGE_DIR)/unit/*/*.dat) $(wildcard $(COVERAGE_DIR)/dv/logs/*.dat)
	@$(PYTHON) dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
	  $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/report.txt; status=$$?; \
	cat $(COVERAGE_DIR)/report.txt; exit $$status

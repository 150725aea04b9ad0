COV_BUILD ?= $(BUILD)/coverage
COV_TARGET ?= 90

# line and branch points and the test plan's cover points, in every model that the tests run on
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/waivers.vlt
COV_DEPS := dv/coverage/waivers.vlt dv/coverage/coverage.mk

COV_REPORT = $(PYTHON) dv/coverage/report.py --logs $(TB_BUILD)/logs --data $(TB_COVERAGE) \
  --unit-data $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/coverage.dat) \
  --points dv/coverage/cover_points.csv --target $(COV_TARGET) --work $(COV_BUILD)

.PHONY: coverage coverage-report

# The report merges the data written by the top-level tests and the unit testbenches, so
# each test runs once, as its own check and for coverage alike. coverage-report takes the
# data of the last runs as it is.
coverage: tb-test unit
	@$(COV_REPORT)

coverage-report:
	@$(COV_REPORT)

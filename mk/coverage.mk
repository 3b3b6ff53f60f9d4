# Line, branch and cover point coverage of the RTL, built with Verilator

COV_OUT ?= $(or $(OUT),build/flow)/coverage
COV_JOBS ?= $(or $(JOBS),$(shell nproc))
COV_SELECT ?= dv/cov/selection

.PHONY: coverage coverage-all

# The tests that CI measures, which must reach every target
coverage:
	python3 dv/cov/run_cov.py --select $(COV_SELECT) --out $(COV_OUT) --jobs $(COV_JOBS)

# Every listed test, outside CI
coverage-all:
	python3 dv/cov/run_cov.py --out $(COV_OUT)-all --jobs $(COV_JOBS)

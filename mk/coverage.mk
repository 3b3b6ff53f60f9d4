# Line, branch and cover point coverage of the RTL, built with Verilator

COV_OUT ?= $(or $(OUT),build/flow)/coverage
COV_JOBS ?= 3
COV_BUILD_JOBS ?= 2

.PHONY: coverage

coverage:
	python3 dv/cov/run_cov.py --out $(COV_OUT) --jobs $(COV_JOBS) --build-jobs $(COV_BUILD_JOBS)

# Line, branch and cover point coverage of the RTL, built with Verilator

COV_OUT ?= $(or $(OUT),build/flow)/coverage
COV_JOBS ?= $(or $(JOBS),$(shell nproc))

.PHONY: coverage

coverage:
	python3 dv/cov/run_cov.py --out $(COV_OUT) --jobs $(COV_JOBS)

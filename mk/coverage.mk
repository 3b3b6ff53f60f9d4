# Line and branch coverage of the RTL, built with Verilator

COV_OUT ?= $(or $(OUT),build/flow)/coverage
COV_JOBS ?= 4
COV_BUILD_JOBS ?= 2

.PHONY: coverage

# Set COV_STRICT=1 to fail when a unit or the total is below 90%
coverage:
	python3 dv/cov/run_cov.py --out $(COV_OUT) --jobs $(COV_JOBS) \
	  --build-jobs $(COV_BUILD_JOBS) $(if $(COV_STRICT),--strict)

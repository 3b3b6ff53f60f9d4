# Huahine-USB4 build and check targets
include tools/flow.mk
include mk/coverage.mk
include mk/formal.mk

BUILDS := host device
TOP_host := hu_host_router
TOP_device := hu_device_router
OUT := build/flow
JOBS ?= $(shell nproc)

.PHONY: ci lint test elab mutants model synth timing tool-versions format clean

ci: lint test elab mutants formal coverage

lint:
	@set -e; for b in $(BUILDS); do \
	  top=$$( [ $$b = host ] && echo $(TOP_host) || echo $(TOP_device) ); \
	  echo "lint: Verilator, $$b build"; \
	  verilator --lint-only -Wall --top-module $$top lint/verilator.vlt -f rtl/macros.f -f rtl/$$b.f; \
	  echo "lint: slang, $$b build"; \
	  slang -q --top $$top -f rtl/macros.f -f rtl/$$b.f; \
	done

test:
	python3 dv/run_tests.py --sim $(SIM_RUN) --jobs $(JOBS) --out $(OUT)/test

elab:
	@set -e; for b in $(BUILDS); do \
	  top=$$( [ $$b = host ] && echo $(TOP_host) || echo $(TOP_device) ); \
	  echo "elab: $$b build"; \
	  $(ELAB_RUN) rtl/$$b.f $$top; \
	done

mutants:
	python3 dv/mutants/run.py --sim $(SIM_RUN) --build $(SIM_BUILD) --jobs $(JOBS) --out $(OUT)/mutants

model:
	$(MAKE) -C model

synth:
	@set -e; for b in $(BUILDS); do \
	  top=$$( [ $$b = host ] && echo $(TOP_host) || echo $(TOP_device) ); \
	  $(SYNTH_RUN) rtl/$$b.f $$top $(OUT)/synth/$$b; \
	done

# Synthesis of the host build with its worst endpoints and paths
timing:
	$(SYNTH_TOOL) $(SYNTH_REPORT) rtl/host.f $(TOP_host) $(OUT)/timing

tool-versions:
	@$(TOOL_VERSIONS)

format:
	verible-verilog-format --inplace $$(git ls-files '*.sv')

clean:
	rm -rf build

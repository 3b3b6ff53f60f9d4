# Huahine-USB4 build and check targets
include tools/flow.mk
include mk/coverage.mk
include mk/formal.mk

BUILDS := host device
TOP_host := hu_host_router
TOP_device := hu_device_router
OUT := build/flow
JOBS ?= $(shell nproc)

.PHONY: ci lint test elab mutants model synth synth-unit timing pnr equiv gate tool-versions format clean

# Coverage is not in ci yet: no full run has passed on this tree (see the
# known issues)
ci: lint test elab mutants formal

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

# Units kept whole by synthesis and laid out one by one. The crossbar is
# laid out by parts: each ingress, each scheduler and its own logic.
UNITS_device := hu_link hu_path_tab hu_lane_rx hu_buf hu_lane_tx hu_cnt_merge hu_ctl hu_cfg \
  hu_xbar hu_xbar_ingress hu_xbar_sched hu_usb3 hu_pcie
UNITS_host := $(UNITS_device) hu_hia
RTL_SOURCES := $(shell find rtl -name '*.sv' -o -name '*.f') syn/constraints.sdc
NETLIST_host := $(OUT)/synth/host/$(TOP_host).v
NETLIST_device := $(OUT)/synth/device/$(TOP_device).v
PNR_JOBS ?= 6
PNR_SPARE_GB ?= 6

synth: $(NETLIST_host) $(NETLIST_device)
	@cat $(OUT)/synth/host/summary.txt $(OUT)/synth/device/summary.txt

$(OUT)/synth/host/$(TOP_host).v: $(RTL_SOURCES)
	$(SYNTH_RUN) rtl/host.f $(TOP_host) syn/constraints.sdc $(OUT)/synth/host $(UNITS_host)

$(OUT)/synth/device/$(TOP_device).v: $(RTL_SOURCES)
	$(SYNTH_RUN) rtl/device.f $(TOP_device) syn/constraints.sdc $(OUT)/synth/device $(UNITS_device)

# One unit alone under the unit budgets of syn/unit.sdc, for example
# make synth-unit UNIT=hu_xbar_sched PARAMS="Xp=1"
BUILD ?= host
synth-unit:
	$(SYNTH_UNIT) rtl/$(BUILD).f $(UNIT) syn/unit.sdc $(OUT)/unit/$(BUILD)/$(UNIT) $(PARAMS)

# Layout of both builds, then the proof of each routed netlist. PNR_ONLY
# lays out the units it names alone (MODULE or BUILD:MODULE).
pnr: $(NETLIST_host) $(NETLIST_device)
	python3 pnr/run.py --pnr $(PNR_RUN) --synth $(OUT)/synth --out $(OUT)/pnr --jobs $(PNR_JOBS) --spare-gb $(PNR_SPARE_GB) \
	  --build host $(TOP_host) --build device $(TOP_device) $(if $(PNR_ONLY),--only $(PNR_ONLY))

# EQUIV_ONLY proves the units it names alone, like PNR_ONLY
equiv:
	python3 pnr/equiv.py --run $(EQUIV_RUN) --unit-stages "$(UNIT_STAGES)" --synth $(OUT)/synth --pnr $(OUT)/pnr --out $(OUT)/equiv \
	  --build host $(TOP_host) --build device $(TOP_device) $(if $(EQUIV_ONLY),--only $(EQUIV_ONLY))

# Each netlist runs enumeration, and leaves reset from unknown state with
# every control output known
gate: $(NETLIST_host) $(NETLIST_device)
	@mkdir -p $(OUT)/gate
	@set -e; for test in "host hu_tb_host 1 +test=enum" "host hu_gate_reset_tb 1" \
	  "device hu_dev_tb 1 +test=enum" "device hu_gate_dev_reset_tb 1"; do \
	  build=$${test%% *}; run=$${test#* }; \
	  netlist=$$( [ $$build = host ] && echo $(NETLIST_host) || echo $(NETLIST_device) ); \
	  log=$(OUT)/gate/$$build.$${run%% *}.log; \
	  status=0; $(GATE_SIM_RUN) $$netlist dv/gate/files_$$build.f $$run > $$log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $$log; then echo "PASS $$build $$run"; \
	  else echo "FAIL $$build $$run (exit $$status, see $$log)"; failed=1; fi; \
	done; [ -z "$$failed" ]

# Every unit of both netlists of make synth timed alone under the SDC's
# boundary rule, with the unit outputs that miss it listed in
# $(OUT)/port_report.txt; TIMING_ONLY='hu_xbar*' times the crossbar's parts
timing:
	python3 pnr/port_report.py --time "$(UNIT_TIMING)" --synth $(OUT)/synth --out $(OUT)/ports \
	  --report $(OUT)/port_report.txt --build host $(TOP_host) --build device $(TOP_device) \
	  $(if $(TIMING_ONLY),--only '$(TIMING_ONLY)')

tool-versions:
	@$(TOOL_VERSIONS)

format:
	verible-verilog-format --inplace $$(git ls-files '*.sv')

clean:
	rm -rf build

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
FLOW_HOME ?= /opt/orfs/flow
BUILD     := $(CURDIR)/build
RTL_F     := rtl/sr_router.f
BUILDS    := 3d 4d
TESTS     ?=
COVERAGE  ?= 0

export TMPDIR := /tmp

.PHONY: all lint test elab formal coverage synth gate model mutants pnr pnr-report clean

all: lint elab test

# LINT

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "verilator -Wall sr_router_$$b"; \
	  $(VERILATOR) --lint-only -Wall -f $(RTL_F) rtl/sr_router_$$b.sv \
	    --top-module sr_router_$$b; \
	  echo "slang sr_router_$$b"; \
	  $(SLANG) -q --top sr_router_$$b -f $(RTL_F) rtl/sr_router_$$b.sv; \
	done

# SIMULATION

# COVERAGE=1 builds every testbench with line and user coverage and keeps each test's data
test:
	SR_COVERAGE=$(COVERAGE) SR_BUILD_DIR=$(BUILD) $(PYTHON) dv/run_tests.py $(TESTS)

# ELABORATION

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  echo "yosys elaboration sr_router_$$b"; \
	  $(YOSYS) -q -l $(BUILD)/elab/sr_router_$$b.log \
	    -p "read_slang -f $(RTL_F) rtl/sr_router_$$b.sv --top sr_router_$$b" \
	    -p "hierarchy -check -top sr_router_$$b; proc; flatten; opt_clean" \
	    -p "select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	    -p "check -assert"; \
	done

# COVERAGE

# Report over the data of the last make test COVERAGE=1, without running the tests again
coverage:
	SR_BUILD_DIR=$(BUILD) $(PYTHON) dv/coverage_report.py $(TESTS)

# FORMAL

formal:
	SR_BUILD_DIR=$(BUILD) bash dv/formal/run_formal.sh

# SYNTHESIS AND LAYOUT

synth:
	@set -e; for b in $(BUILDS); do bash syn/run_flow.sh synth sr_router_$$b; done

# Gate-level checks of the netlist of the last make synth
gate:
	SR_BUILD_DIR=$(BUILD) bash dv/gate/run_gate.sh

# Layout runs unit by unit, since the whole router is far past what places
# and routes here
UNITS     ?= regs crossbar route_compute vc_alloc sw_alloc local_output \
             output_port input_port local_input label_engine reconfig
# The flow's work folders stay outside the repository
PNR_DIR   ?= $(abspath $(CURDIR)/..)/sr-pnr-build
PNR_CORES ?= 2

# A unit whose flow fails is marked failed by the report, which sets the exit status
pnr:
	-SR_PNR_DIR=$(PNR_DIR) SR_PNR_CORES=$(PNR_CORES) bash syn/run_flow.sh pnr "$(UNITS)"
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	SR_PNR_DIR=$(PNR_DIR) UNITS="$(UNITS)" $(PYTHON) syn/pnr_report.py

# PROTOCOL MODELS

model:
	@command -v rumur >/dev/null || (apt-get update && apt-get install -y rumur)
	bash model/run_models.sh

# MUTANTS

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)

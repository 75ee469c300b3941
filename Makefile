# icterine-psk build and test entry points

BUILD ?= large
TEST ?= qpsk_sps4
SEED ?= 1
SCEN ?= scen/qpsk_single.txt
UNIT ?= ctx_pipe
JOBS ?= 4
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys

PARAMS_large := -GNUM_CH=64 -GMAX_SPS=32
PARAMS_small := -GNUM_CH=8 -GMAX_SPS=16
RTL_F := dv/lint/waivers.vlt -f rtl/ipk.f -f rtl/ipk_macros.f

.PHONY: all lint elab test coverage unit sim ber synth pnr mutants formal clean

all: lint test elab

lint:
	@for build in large small; do \
	  echo "lint: verilator -Wall, $$build build"; \
	  $(VERILATOR) --lint-only -Wall $(PARAMS_$$build) $(RTL_F) --top-module ipk_demod || exit 1; \
	done
	@bash scripts/lint_slang.sh

elab:
	@bash scripts/elab.sh

unit:
	@bash scripts/unit.sh $(UNIT)

test:
	@$(PYTHON) dv/run.py test --coverage --jobs $(JOBS)

coverage:
	@$(PYTHON) scripts/coverage.py

sim:
	@$(PYTHON) dv/run.py sim --build $(BUILD) --test $(TEST) --seed $(SEED)

ber:
	@$(PYTHON) dv/run.py ber --build $(BUILD) --scen $(SCEN)

clean:
	rm -rf build

mutants:
	@$(PYTHON) scripts/mutants.py run --jobs 4

synth:
	@bash scripts/synth.sh large

# Units in layout order, the matched filter in two parts
PNR_UNITS := demapper output timing_back decimator timing_front rrc_filter symbol_gain \
  carrier_front carrier_back ingress control frame_sync

pnr:
	@bash scripts/pnr.sh $(if $(filter command line,$(origin UNIT)),$(UNIT),$(PNR_UNITS))

formal:
	@bash scripts/formal.sh

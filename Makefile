# icterine-psk build and test entry points

BUILD ?= large
TEST ?= qpsk_sps4
SEED ?= 1
SCEN ?= scen/qpsk_single.txt
GATE_TEST ?= restart_post
GATE_SEED ?= 19
UNIT ?= ctx_pipe
JOBS ?= 4
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys

PARAMS_large := -GNUM_CH=64 -GMAX_SPS=32
PARAMS_small := -GNUM_CH=8 -GMAX_SPS=16
RTL_F := dv/lint/waivers.vlt -f rtl/ipk.f -f rtl/ipk_macros.f

# Small-build netlist of make gate and make xreset, synthesized again when the RTL changes
NETLIST_SMALL := build/orfs_small/results/asap7/ipk_demod_small/base/1_2_yosys.v
RTL_SOURCES := $(wildcard rtl/*.v rtl/*.vh rtl/*.f rtl/*/*.v rtl/*/*.vh rtl/*/*.f) syn/config.mk

.PHONY: all lint elab test coverage unit sim ber synth pnr mutants formal gate xreset clean

all: lint test elab

lint:
	@echo "lint: verilator -Wall, large build"
	@$(VERILATOR) --lint-only -Wall $(PARAMS_large) $(RTL_F) --top-module ipk_demod
	@echo "lint: verilator -Wall, small build"
	@$(VERILATOR) --lint-only -Wall $(PARAMS_small) $(RTL_F) --top-module ipk_demod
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

# Units in layout order. The matched filter and the frame sync are laid out in
# parts, and one layout of the rail stands for both rails.
PNR_UNITS := demapper output timing_back decimator timing_front rrc_fold rrc_rail symbol_gain \
  carrier_front carrier_back ingress control frame_sync_core frame_sync_pairs frame_sync_eval

pnr:
	@bash scripts/pnr.sh $(if $(filter command line,$(origin UNIT)),$(UNIT),$(PNR_UNITS))

formal:
	@bash scripts/formal.sh

$(NETLIST_SMALL): $(RTL_SOURCES)
	@bash scripts/synth.sh small

gate: $(NETLIST_SMALL)
	@$(PYTHON) dv/run.py gate --netlist $(NETLIST_SMALL) --test $(GATE_TEST) --seed $(GATE_SEED)

xreset: $(NETLIST_SMALL)
	@$(PYTHON) scripts/xreset.py --netlist $(NETLIST_SMALL)

# Bulrush-GPS build and test targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
TOP := bul_baseband
DESIGN_NAME ?= $(TOP)

SIM_F := rtl/bul_sim.f
SYN_F := rtl/bul_syn.f

# Every folder holding a testbench top is a test
TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/tb/*/tb.f dv/tests/*/tb.f))))

.PHONY: all lint test coverage elab synth pnr mutants formal jitter lock-hold fft-busy detection handoff-accuracy gate clean list-tests

all: lint elab test

list-tests:
	@echo $(TESTS)

lint:
	@bash syn/lint.sh

elab:
	@bash syn/elab.sh

test:
	@bash dv/scripts/run_suite.sh $(TESTS)

# Run the suite with coverage counters, then merge and report their coverage
coverage:
	@suite=0; COVERAGE=1 bash dv/scripts/run_suite.sh $(TESTS) || suite=1; \
	bash dv/scripts/coverage_run.sh $(TESTS) && [ $$suite -eq 0 ]

mutants:
	@bash dv/scripts/mutants_run.sh

# Long tracking jitter runs, outside CI; JITTER_RUNS and JITTER_MS set the runs
jitter:
	@bash dv/scripts/jitter_run.sh

formal:
	@bash dv/scripts/formal_run.sh

test-%:
	@bash dv/scripts/run_test.sh $*

# Lock hold at 30 and 35 dB-Hz over 2 s of signal and the loss of a vanished signal,
# outside make test (top_lock_hold in make test is a 60 ms smoke run)
lock-hold:
	@PLUSARGS="+lock_long +hold_ms=2000" bash dv/scripts/run_test.sh top_lock_hold

# FFT load on the benchmark command, the benchmark with tracked sources and
# one-bin passes at N = 4 and N = 1, one simulation each, outside make test
fft-busy:
	@bash dv/scripts/fft_busy_run.sh

# Float P_D sweep and 200 RTL trials at the C/N0 of P_D 0.95, hours, outside make test
detection:
	@bash dv/scripts/detection_run.sh

# Monte Carlo of the handoff's Doppler and code phase at the verification limits,
# about a minute, outside make test
handoff-accuracy:
	@python3 dv/scripts/handoff_accuracy.py

# Units' netlists from X in Icarus and in a top-level test, outside CI
gate:
	@bash dv/scripts/gate_run.sh $(GATE_UNITS)

# make synth DESIGN_NAME=bul_fft synthesizes and times one unit
synth:
	@DESIGN_NAME=$(DESIGN_NAME) bash syn/synth.sh

# Layout of the units in PNR_UNITS (see README), hours, outside CI
pnr:
	@bash syn/pnr.sh

clean:
	rm -rf $(BUILD)

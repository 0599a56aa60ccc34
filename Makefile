# Vireo-PTP build and check targets
SHELL := /bin/bash
export TMPDIR := /tmp

TOP        := vp_top
BUILDS     := default slave
FLIST_default := rtl/vp_default.f
FLIST_slave   := rtl/vp_slave.f
# the cold start at N = 2^14 takes about 12 minutes alone, so it runs in
# test-long and not in ci
LONG_BENCHES := dv/top/two_node_n14/
BENCHES    ?= $(filter-out $(LONG_BENCHES),$(sort $(dir $(wildcard dv/units/*/runs dv/top/*/runs))))
MODEL_SRCS := $(filter-out dv/model/vp_model_dpi.c,$(wildcard dv/model/vp_model*.c)) dv/model/test_model.c

.PHONY: all ci lint test test-long elab model synth coverage formal mutants pnr clean model-test

all: ci

ci: lint elab mutants test coverage formal

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(FLIST_$*)
	slang --quiet --top $(TOP) -f $(FLIST_$*)
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/$*.log -c syn/elab.tcl -- $(FLIST_$*) $(TOP)
	@echo "elab $*: clean"

model-test:
	mkdir -p build/model
	cc -O2 -std=c11 -Wall -Werror $(MODEL_SRCS) -lz -lm -o build/model/test_model
	build/model/test_model

# every bench is built with coverage on, so coverage only merges and checks
# the data that test leaves
test: model-test
	VP_COVERAGE=1 dv/run_all $(BENCHES)

ifneq ($(filter test ci all,$(MAKECMDGOALS))$(if $(MAKECMDGOALS),,all),)
coverage: | test
endif

coverage:
	bash dv/coverage/run.sh $(BENCHES)

test-long:
	VP_RUN_TIMEOUT=1800 dv/run_all $(LONG_BENCHES)

model:
	bash dv/model/murphi/run.sh

mutants:
	bash dv/mutants/run_mutants.sh

synth:
	bash syn/run_synth.sh

formal:
	bash dv/formal/run_formal.sh

pnr:
	@echo "make $@: not built yet (see the known issues in README.md)"; exit 1

clean:
	rm -rf build

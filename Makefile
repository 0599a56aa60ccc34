# Vireo-PTP build and check targets
SHELL := /bin/bash
export TMPDIR := /tmp

TOP        := vp_top
BUILDS     := default slave
FLIST_default := rtl/vp_default.f
FLIST_slave   := rtl/vp_slave.f
# the cold start at N = 2^14 takes about 12 minutes alone and over 40 on a
# loaded machine, so it runs in test-long, with a wall limit of 90 minutes,
# and not in ci
LONG_BENCHES := dv/top/two_node_n14/
BENCHES    ?= $(filter-out $(LONG_BENCHES),$(sort $(dir $(wildcard dv/units/*/runs dv/top/*/runs))))
# the vp_xpcs benches run in test and ci beside those of Vireo-PTP; coverage
# counts the Vireo-PTP benches only
XPCS_BENCHES ?= $(sort $(dir $(wildcard dv/xpcs/units/*/runs dv/xpcs/top/*/runs)))
MODEL_SRCS := $(filter-out dv/model/vp_model_dpi.c,$(wildcard dv/model/vp_model*.c)) dv/model/test_model.c
XPCS_MODEL_SRCS := $(filter-out dv/xpcs/model/vpx_model_dpi.c,$(wildcard dv/xpcs/model/vpx_*.c)) \
  dv/xpcs/model/test_vpx_model.c

.PHONY: all ci lint test test-long elab model synth coverage formal mutants pnr pnr-report netlist clean model-test \
  lint-xpcs elab-xpcs synth-xpcs

all: ci

# ci takes the runs of test, the rows of mutants and the tasks of formal
# from one pool of slots, so the long runs overlap the rest, and then checks
# the coverage of the test runs. Every stage reports even when one before it
# failed, and any failure fails ci.
ci: lint elab model-test
	VP_COVERAGE=1 dv/run_all --mutants --formal $(BENCHES) $(XPCS_BENCHES); \
	status=$$?; \
	bash dv/coverage/run.sh $(BENCHES) || status=1; \
	exit $$status

lint: $(addprefix lint-,$(BUILDS)) lint-xpcs

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(FLIST_$*)
	slang --quiet --top $(TOP) -f $(FLIST_$*)
	@echo "lint $*: clean"

elab: $(addprefix elab-,$(BUILDS)) elab-xpcs

elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/$*.log -c syn/elab.tcl -- $(FLIST_$*) $(TOP)
	@echo "elab $*: clean"

# vp_xpcs, the timestamping 10GBASE-R PCS, is built from its own file list
XPCS_TOP   := vp_xpcs
XPCS_FLIST := rtl/vp_xpcs.f

lint-xpcs:
	verilator --lint-only -Wall --top-module $(XPCS_TOP) -f $(XPCS_FLIST)
	slang --quiet --top $(XPCS_TOP) -f $(XPCS_FLIST)
	@echo "lint xpcs: clean"

elab-xpcs:
	mkdir -p build/elab
	yosys -q -l build/elab/xpcs.log -c syn/elab.tcl -- $(XPCS_FLIST) $(XPCS_TOP)
	@echo "elab xpcs: clean"

synth-xpcs:
	bash syn/run_synth.sh vp_xpcs

model-test:
	mkdir -p build/model
	cc -O2 -std=c11 -Wall -Werror $(MODEL_SRCS) -lz -lm -o build/model/test_model
	build/model/test_model
	cc -O2 -std=c11 -Wall -Werror $(XPCS_MODEL_SRCS) -lz -lm -o build/model/test_vpx_model
	build/model/test_vpx_model

# every bench is built with coverage on, so coverage only merges and checks
# the data that test leaves
test: model-test
	VP_COVERAGE=1 dv/run_all $(BENCHES) $(XPCS_BENCHES)

ifneq ($(filter test ci all,$(MAKECMDGOALS))$(if $(MAKECMDGOALS),,all),)
coverage: | test
endif

coverage:
	bash dv/coverage/run.sh $(BENCHES)

test-long:
	VP_RUN_TIMEOUT=5400 dv/run_all $(LONG_BENCHES)

model:
	bash dv/model/murphi/run.sh

mutants:
	bash dv/mutants/run_mutants.sh

synth:
	bash syn/run_synth.sh

formal:
	bash dv/formal/run_formal.sh

# pnr: layout of each unit on its own, from syn/config.mk and
# syn/constraint.sdc, then the sign-off table of syn/pnr_report.sh. The full
# design is about 133,000 cells, over the 40,000 up to which a block is laid
# out whole, so it is synthesized and timed whole by make synth and laid out
# unit by unit. UNITS picks some of the units. A unit whose flow stops
# leaves no sign-off report, so the table at the end fails on it.
UNITS ?= vp_mac vp_ptp vp_tod vp_dmtd vp_cal vp_servo vp_osc vp_csr
PNR_RUNS := $(patsubst vp_%,build/pnr_%,$(UNITS))
PNR_CORES ?= $(shell nproc)

pnr: $(addprefix pnr-,$(UNITS))
	bash syn/pnr_report.sh $(PNR_RUNS)

pnr-report:
	bash syn/pnr_report.sh $(PNR_RUNS)

pnr-vp_%:
	rm -rf build/pnr_$*
	mkdir -p build/pnr_$*
	echo "$$(git rev-parse --short HEAD)$$(git diff --quiet HEAD -- rtl syn || echo -modified)" > build/pnr_$*/commit
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -C build/pnr_$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=vp_$* WORK_HOME=$(CURDIR)/build/pnr_$* \
	  NUM_CORES=$(PNR_CORES) > build/pnr_$*/flow.log 2>&1 || tail -n 20 build/pnr_$*/flow.log; \
	echo $$(( $$(date +%s) - start )) > build/pnr_$*/elapsed

# netlist: tb_gate on the synthesized vp_top of make synth, from an unknown
# state in Icarus, and on the RTL, with the two output traces compared. It
# fails when the netlist is missing or older than a file under rtl/, so make
# synth runs first.
NETLIST ?= build/synth/results/ihp-sg13g2/vireo_ptp/base/1_2_yosys.v

netlist:
	bash dv/gate/run_gate.sh $(NETLIST)

clean:
	rm -rf build

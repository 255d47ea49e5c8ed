# Elkford-TPC build targets

SEED ?= 1
TEST ?=
NENG ?=
MPAR ?=
LLR_WIDTH ?=
EBN0 ?= 3.0
FRAMES ?= 20000
UNIT ?= ekt_lane
PARAMS ?=
SWEEP ?=
ADAPT ?=
IDEAL ?=
CODE ?= 0
SCHEDULE ?= tuned
BER_ARGS ?=
JOBS ?= $(shell nproc)
PYTHON ?= python3
COVERAGE ?= 1
PRUNE ?=

RUN_ARGS := --seed $(SEED) --jobs $(JOBS)
RUN_ARGS += $(if $(TEST),--test $(TEST))
RUN_ARGS += $(if $(NENG),-p NENG=$(NENG))
RUN_ARGS += $(if $(MPAR),-p MPAR=$(MPAR))
RUN_ARGS += $(if $(LLR_WIDTH),-p LLR_WIDTH=$(LLR_WIDTH))
RUN_ARGS += $(if $(filter 1,$(COVERAGE)),--coverage)
RUN_ARGS += $(if $(filter 1,$(PRUNE)),--prune)

.PHONY: all test coverage lint elab formal mutants mutants-draw galois ber power timing synth gates pnr clean

all: lint elab test

test:
	$(PYTHON) dv/run_tests.py $(RUN_ARGS)

coverage:
	$(PYTHON) scripts/coverage.py --seed $(if $(filter command line,$(origin SEED)),$(SEED),11) --jobs $(JOBS)

lint:
	bash scripts/lint.sh

elab:
	bash scripts/elab.sh

# Every proof's default task, and the egress drain again at MPAR=4
FORMAL_TASKS = $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby)) egress_drain:m4

formal:
	@mkdir -p build/formal; failed=0; \
	for proof in $(FORMAL_TASKS); do \
	  name=$${proof%%:*}; task=$${proof#$$name}; task=$${task#:}; \
	  folder=$$name$${task:+_$$task}; \
	  rm -rf build/formal/$$folder; \
	  (cd dv/formal && TMPDIR=/tmp sby -f -d ../../build/formal/$$folder $$name.sby $$task > /dev/null 2>&1); \
	  result=$$(head -n 1 build/formal/$$folder/status 2>/dev/null | cut -d ' ' -f 1); \
	  echo "formal $$folder: $${result:-ERROR}"; \
	  [ "$$result" = PASS ] || failed=1; \
	done; \
	exit $$failed

galois:
	$(PYTHON) dv/py/check_galois.py

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

power:
	$(PYTHON) scripts/power.py --seed $(SEED) --jobs $(JOBS) $(if $(MPAR),-p MPAR=$(MPAR))

timing:
	bash syn/unit_timing.sh $(UNIT) $(PARAMS)

synth:
	bash syn/synth.sh $(or $(NENG),4) $(or $(MPAR),8) $(or $(LLR_WIDTH),5)

gates:
	SEED=$(SEED) JOBS=$(JOBS) bash syn/gates.sh

pnr:
	bash syn/pnr.sh $(if $(filter command line,$(origin UNIT)),$(UNIT) $(PARAMS))

BER_MODE := --code $(CODE) --schedule $(SCHEDULE)
BER_MODE += $(if $(filter 1,$(ADAPT)),--adapt)
BER_MODE += $(if $(filter 1,$(IDEAL)),--ideal,$(if $(filter 0,$(IDEAL)),--no-ideal))

ber:
	$(PYTHON) dv/py/ber.py $(if $(SWEEP),--sweep,--ebn0 $(EBN0)) --frames $(FRAMES) $(BER_MODE) $(BER_ARGS)

clean:
	rm -rf build

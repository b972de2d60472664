BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 1800
TOP_TB ?= tb_ocn
BUILDS := rtl/ocn.f rtl/ocn_lean.f rtl/ocn_small.f

export BUILD JOBS SEED TEST_TIMEOUT TOP_TB
export TMPDIR := /tmp

.PHONY: lint test test-seeds elab coverage formal formal-open model synth pnr gate mutants mutants-ci clean

lint:
	@bash scripts/check.sh lint $(BUILDS)

test:
	@bash scripts/test.sh

# random traffic on more seeds, outside CI; SEED_TEST=top_random for the older family
SEEDS ?= $(shell seq 1 50)
SEED_TEST ?= top_random_full
test-seeds:
	@bash scripts/run_test.sh --build-top
	@printf '%s\n' $(SEEDS) | xargs -P $(JOBS) -I{} bash scripts/run_test.sh $(SEED_TEST)_{} \
	  | sort -k2,2V | tee $(BUILD)/test/seeds.txt
	@pass=$$(grep -c '^PASS' $(BUILD)/test/seeds.txt); fail=$$(grep -c '^FAIL' $(BUILD)/test/seeds.txt); \
	  echo "$(SEED_TEST): $$pass passed, $$fail failed of $(words $(SEEDS)) seeds"; \
	  [ $$fail -eq 0 ] && [ $$pass -eq $(words $(SEEDS)) ]

elab:
	@bash scripts/check.sh elab $(BUILDS)

coverage:
	@bash scripts/coverage.sh

formal:
	@bash scripts/formal.sh

# unbounded proofs that have not closed, outside CI
FORMAL_OPEN_TIMEOUT ?= 1800
formal-open:
	@FORMAL_TIMEOUT=$(FORMAL_OPEN_TIMEOUT) bash scripts/formal.sh $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/open/*.sby))

# protocol models, outside CI
model:
	@command -v rumur >/dev/null || { echo "rumur not found (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/model
	@set -e; for model in dv/murphi/*.m; do \
	  [ -f "$$model" ] || continue; \
	  name=$$(basename $$model .m); \
	  echo "== $$name"; \
	  rumur --threads 2 $$model --output $(BUILD)/model/$$name.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  $(BUILD)/model/$$name; \
	done

# full-size synthesis and timing for ASAP7, outside CI; TOP=<module> for one unit
TOP ?= ocn_top
synth:
	@bash scripts/synth.sh $(TOP)

# place and route for ASAP7 at reduced sizes, unit by unit from syn/pnr_units.txt, outside CI;
# TOP=<layout or module> for one, PNR_JOBS=<n> for several at a time
pnr:
	@bash scripts/pnr.sh $(if $(filter command line environment,$(origin TOP)),$(TOP))

# unit netlists of the reduced build from unknown state in Icarus, then a top-level test in Verilator with the
# netlists of GATE_NETLISTS, outside CI; UNITS=<module> for some, GATE_TEST=<test> for another test
# All 18 netlists at once would take Verilator about 15 GB, judged from smaller builds, so the default is a set that has run.
GATE_NETLISTS ?= ocn_rst_db_track ocn_rst_err ocn_be_if ocn_host_wr ocn_buf_axi ocn_fetch_arb
export GATE_NETLISTS
gate:
	@bash scripts/gate.sh $(UNITS)

mutants:
	@bash scripts/mutant_run.sh --all

mutants-ci:
	@bash scripts/mutant_run.sh

clean:
	rm -rf $(BUILD)

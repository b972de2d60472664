BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 600
TOP_TB ?= tb_ocn
BUILDS := rtl/ocn.f rtl/ocn_lean.f

export BUILD JOBS SEED TEST_TIMEOUT TOP_TB
export TMPDIR := /tmp

.PHONY: lint test test-seeds elab coverage formal model synth mutants mutants-ci clean

lint:
	@bash scripts/check.sh lint $(BUILDS)

test:
	@bash scripts/test.sh

# random traffic on more seeds, outside CI
SEEDS ?= 4 5 6 7 8 9
test-seeds:
	@bash scripts/run_test.sh --build-top
	@for seed in $(SEEDS); do bash scripts/run_test.sh top_random_$$seed; done

elab:
	@bash scripts/check.sh elab $(BUILDS)

coverage:
	@bash scripts/coverage.sh

formal:
	@bash scripts/formal.sh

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

mutants:
	@bash scripts/mutant_run.sh --all

mutants-ci:
	@bash scripts/mutant_run.sh

clean:
	rm -rf $(BUILD)

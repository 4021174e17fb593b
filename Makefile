# Bastnasite-NoC build and regression

BUILD_DIR ?= build
CORES := $(shell nproc)

# Cap the parallel jobs at the core count and at one job per 2 GB of free memory
MEMORY_JOBS := $(shell awk '/^MemAvailable:/ { jobs = int($$2 / 2097152); print (jobs > 1 ? jobs : 1) }' /proc/meminfo)
JOBS ?= $(shell echo $$(( $(CORES) < $(MEMORY_JOBS) ? $(CORES) : $(MEMORY_JOBS) )))

# Compile through ccache, so that a build whose generated C++ matches an earlier one takes its
# objects. Most files of a mutant's build match the unfaulted build of the test step.
OBJCACHE ?= ccache
CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export BUILD_DIR JOBS OBJCACHE CCACHE_DIR

# Give the mutants and the proofs a third of the cores each in CI
CI_SHARE := $(shell echo $$(( ($(JOBS) + 2) / 3 )))

.PHONY: ci test-coverage lint test test-full elab coverage formal formal-full synth pnr gate model mutants mutants-ci mutants-draw enable-count power saturation clean

# Run the CI steps side by side, longest first. Coverage runs outside CI, with make coverage.
# The mutants take their baseline from the test step, which runs the same tests.
ci:
	$(MAKE) -j5 --no-print-directory FORMAL_JOBS=$(CI_SHARE) MUTANT_JOBS=$(CI_SHARE) MUTANT_FLAGS=--no-baseline \
	  ci-step.test ci-step.mutants-ci ci-step.formal ci-step.lint ci-step.elab

# Print when each CI step starts and ends. Lint and elab have no time limit, so they run below
# the priority of the test runs and proofs.
ci-step.lint ci-step.elab: NICE = nice -n 10
ci-step.%:
	@echo "== $* started at $$(date -u +%T)"
	@$(NICE) $(MAKE) --no-print-directory $*; status=$$?; \
	  echo "== $* ended at $$(date -u +%T), exit $$status"; exit $$status

test-coverage:
	scripts/coverage.sh --with-tests

lint:
	scripts/lint.sh

test:
	scripts/run_tests.sh

test-full:
	TEST_LISTS="tests.txt tests_full.txt" scripts/run_tests.sh

elab:
	scripts/elab.sh

coverage:
	scripts/coverage.sh

formal:
	scripts/formal.sh

formal-full:
	FORMAL_LIST=dv/formal/proofs_full.txt scripts/formal.sh

synth:
	syn/synth.sh

pnr:
	syn/pnr.sh

gate:
	syn/gate.sh

model:
	scripts/run_models.sh

mutants:
	scripts/mutants_run.sh

mutants-ci:
	JOBS=$(or $(MUTANT_JOBS),3) scripts/mutants_run.sh --ci $(MUTANT_FLAGS)

mutants-draw:
	scripts/mutants_draw.sh

enable-count:
	scripts/enable_count.sh

power:
	scripts/power.sh

saturation:
	scripts/saturation.sh

clean:
	rm -rf $(BUILD_DIR)

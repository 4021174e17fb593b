# Bastnasite-NoC build and regression

BUILD_DIR ?= build
JOBS ?= 4
export BUILD_DIR JOBS

.PHONY: ci lint test test-full elab coverage formal formal-full synth pnr gate model mutants mutants-ci mutants-draw enable-count power saturation clean

# Run the CI targets side by side, so that the short ones overlap the long top-level builds
ci:
	$(MAKE) -j6 --no-print-directory lint elab test mutants-ci coverage formal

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
	JOBS=3 scripts/mutants_run.sh --ci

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

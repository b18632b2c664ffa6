include tools/tools.mk

UNITS  := axi ctl bsdma hdr cabac ctu resid mvd inter itq intra dbf sao
BUILDS := large small
BUILD  := build
SEED   ?= 1
# tests of one suite run at a time; a top-level simulation can take up to 8 GiB, and the unit suites share
# files between tests, so they keep to one
UNIT_SUITE_JOBS ?= 1
TOP_SUITE_JOBS  ?= 2

export SIM SIM_VERILATE SIM_ELAB SIM_ARGS


.PHONY: all ci lint elab test test-cabac-model test-ctu-clips test-resid-clips formal formal-cover mutants mutants-draw faults $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(addprefix test-,$(UNITS) top)

all: lint test elab

# the per-landing checks, run by .ci/run
ci: lint elab test damage-ci coverage formal mutants

# lint: both simulators' front ends on each build
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	verilator --lint-only -Wall --top-module nv_vdec rtl/lint/waivers.vlt -F rtl/nv_vdec_$*.f
	slang --quiet --top nv_vdec -F rtl/nv_vdec_$*.f

# elab: the synthesis front end refuses latches, loops, undriven and multiply driven nets
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab-$*
	$(ELAB) --top nv_vdec $(ELAB_RULES) -F rtl/nv_vdec_$*.f

# test: every unit's suite, then the top-level suite and the arithmetic decoder's replay of the model's bins
test: $(addprefix test-,$(UNITS) top) test-cabac-model

$(addprefix test-,$(UNITS) top): test-%:
	SUITE_JOBS=$(if $(filter top,$*),$(TOP_SUITE_JOBS),$(UNIT_SUITE_JOBS)) dv/bin/run_suite $* $(BUILD)

test-cabac-model: top-model-refs
	SUITE_JOBS=$(UNIT_SUITE_JOBS) dv/bin/run_suite cabac/model $(BUILD)

# every clip through nv_ctu and through nv_resid alone, against the model's dumps; not part of the per-landing checks
test-ctu-clips test-resid-clips: test-%-clips:
	dv/bin/run_suite $*/clips $(BUILD)

# proofs: the ring's ordering, the single-step renormalization, nv_ctl's jobs and error records, nv_axi's reads
# and write bounds, nv_inter's cache, FORMAL_JOBS at a time; the depth of each bounded proof is in the test plan
formal:
	dv/formal/run_all

# the cover tasks that show how far the depth of each new bounded proof reaches; not part of the per-landing checks
formal-cover:
	dv/formal/prove ctl jobs reach
	dv/formal/prove ctl err_fifo reach
	dv/formal/prove axi axi_read reach
	dv/formal/prove axi axi_write reach
	dv/formal/prove axi axi_write_beats reach
	dv/formal/inter/run reach

# deliberate test bugs of the units listed in dv/mutants/ci_units, on copies under build/mutants, then the
# equivalence proof of the one survivor
mutants:
	dv/mutants/run.py $(BUILD)
	dv/mutants/m35/run $(BUILD)

# the planted faults of dv/mutants/faults.tsv, each on a copy, to show that every test of a unit's suite can
# fail; not part of the per-landing checks
faults:
	dv/mutants/faults.py $(BUILD) $(FAULT_UNITS)

# draws further mutant lines into the table; run once, commit the table before any run
mutants-draw:
	dv/mutants/draw.py 30

clean:
	rm -rf $(BUILD)

include syn/synth.mk
include tools/pnr.mk
include pnr/pnr.mk
-include dv/model/model.mk
-include dv/top/top.mk
-include dv/top/model_pictures.mk
-include dv/damage/damage.mk

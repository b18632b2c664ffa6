# layout of every unit on its own, outside the per-landing checks

PNR_UNITS      ?= $(UNITS)
PNR_THREADS    ?= 4
PNR_EQUIV_WALL ?= 5400
# units proved from reset: without it the checker found no relation between the registers of the routed unit and
# its RTL, where synthesis had merged, tied off or left unread registers (314 in nv_intra, 4,474 in nv_sao,
# 12,383 in nv_dbf)
PNR_EQUIV_RESET_UNITS ?= intra sao itq inter dbf
PNR_DIR         = $(BUILD)/pnr

# units past 40,000 cells that are laid out at the small build's sizes, since a layout run of their full size
# either failed or did not fit the time
PNR_SMALL_UNITS ?= intra sao inter dbf hdr itq
PNR_SMALL_SIZES  = NUM_STREAMS=4 MAX_PIC_WIDTH=1920 MAX_PIC_HEIGHT=1088 MAX_BIT_DEPTH=8
pnr_sizes        = $(if $(filter $(1),$(PNR_SMALL_UNITS)),$(PNR_SMALL_SIZES))

.PHONY: pnr pnr-summary $(addprefix pnr-,$(UNITS)) $(addprefix pnr-equiv-,$(UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) pnr-summary

# the summary of units already laid out
pnr-summary:
	pnr/summary.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt || { cat $(PNR_DIR)/summary.txt; exit 1; }
	cat $(PNR_DIR)/summary.txt

# each step leaves its status in its folder and the summary judges them, so one unit's failure stops no other
$(addprefix pnr-,$(UNITS)): pnr-%:
	@test -d "$(ASAP7_LIB)" || { echo "no ASAP7 libraries at $(ASAP7_LIB)"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/in
	echo $(or $(call pnr_sizes,$*),large) > $(PNR_DIR)/$*/sizes
	$(call pnr_synth,$*,$(PNR_DIR)/$*); echo $$? > $(PNR_DIR)/$*/synth/status
	test "$$(cat $(PNR_DIR)/$*/synth/status)" = 0 || exit 0; \
	  $(call pnr_flow,$*,$(PNR_DIR)/$*,finish,) > $(PNR_DIR)/$*/flow.log 2>&1; echo $$? > $(PNR_DIR)/$*/flow_status
	test "$$(cat $(PNR_DIR)/$*/flow_status)" = 0 || exit 0; \
	  $(call pnr_flow,$*,$(PNR_DIR)/$*,run,RUN_SCRIPT=$(CURDIR)/pnr/report.tcl \
	  PNR_REPORT=$(abspath $(PNR_DIR)/$*)/report.txt PNR_PATHS=$(abspath $(PNR_DIR)/$*)/paths) \
	  > $(PNR_DIR)/$*/report_log.txt 2>&1; echo $$? > $(PNR_DIR)/$*/report_status
	$(pnr_equiv_steps)

# the equivalence check alone, on a unit already laid out
$(addprefix pnr-equiv-,$(UNITS)): pnr-equiv-%:
	$(call pnr_equiv_clean,$(PNR_DIR)/$*)
	$(pnr_equiv_steps)

define pnr_equiv_steps
test "$$(cat $(PNR_DIR)/$*/flow_status)" = 0 || exit 0; \
  cp $(PNR_DIR)/$*/flow/results/asap7/nv_$*/base/6_final.v $(PNR_DIR)/$*/eq/in/net.v && \
  $(call pnr_ref,$*,$(PNR_DIR)/$*) && \
  $(call pnr_equiv,$*,$(PNR_DIR)/$*); echo $$? > $(abspath $(PNR_DIR))/$*/eq/status
endef

# the netlist of each build (make synth, make synth-small) in the top-level register test, from unknown values
GATE_DIR          = $(BUILD)/gate
GATE_BUILDS      ?= large small
GATE_SIZES_large  = NUM_STREAMS=16 MAX_PIC_WIDTH=4096 MAX_PIC_HEIGHT=2176 MAX_BIT_DEPTH=10
GATE_SIZES_small  = $(PNR_SMALL_SIZES)
gate_words        = seed=11 +test=regs $(addprefix -G,$(GATE_SIZES_$(1)))

.PHONY: gate-top $(addprefix gate-top-,$(BUILDS))

gate-top: $(addprefix gate-top-,$(GATE_BUILDS))

$(addprefix gate-top-,$(BUILDS)): gate-top-%:
	@test -f $(SYNTH_DIR)/$*/nv_vdec.v || { echo "no netlist of the $* build: run make synth SYNTH_BUILDS=$*"; exit 1; }
	rm -rf $(GATE_DIR)/$*
	mkdir -p $(GATE_DIR)/$*
	pnr/gate_top.py $(SYNTH_DIR)/$*/nv_vdec.v $(GATE_DIR)/$* $(GATE_SIZES_$*)
	$(call pnr_gate_sim,$(GATE_DIR)/$*,$(call gate_words,$*)) > $(abspath $(GATE_DIR))/$*/regs.log 2>&1; \
	  echo "exit $$?" >> $(abspath $(GATE_DIR))/$*/regs.log
	tail -5 $(GATE_DIR)/$*/regs.log
	grep -q '^exit 0$$' $(GATE_DIR)/$*/regs.log && grep -q '^TEST PASSED' $(GATE_DIR)/$*/regs.log && \
	  ! grep -q '^TEST FAILED' $(GATE_DIR)/$*/regs.log && \
	  grep -q '^gate: reset left with every control output known' $(GATE_DIR)/$*/regs.log

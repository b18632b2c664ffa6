# commands of the unit layout flow (pnr/pnr.mk): synthesis, the stock flow on the layout tool, equivalence

PNR_EXE         ?= $(shell command -v $(PNR))
# unread macros are kept, so that each macro of the RTL has its partner in the equivalence check
PNR_SYNTH_FLAGS  = --same-polarity --keep-macros -D NV_ASAP7_MACROS --threads $(PNR_THREADS) \
                   $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACROS)) \
                   $(foreach pattern,$(SYNTH_DONT_USE),--dont-use '$(pattern)')

# unit netlist and the stages that guide the proof: unit, folder
# the whole file list is read, since some units import the packages of others
pnr_synth = $(SYNTH) --top nv_$(1) $(PNR_SYNTH_FLAGS) $(addprefix -G,$(call pnr_sizes,$(1))) --sdc pnr/unit.sdc \
  --stages $(2)/eq/in/stages --stat $(2)/synth/area.txt -o $(2)/synth/nv_$(1).v \
  -F rtl/nv_vdec.f > $(2)/synth/log.txt 2>&1

# the stock flow, a new make call that shares nothing with this one: unit, folder, target, words
pnr_flow = MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_THREADS) WORK_HOME=$(abspath $(2))/flow PNR_UNIT=$(1) \
  PNR_NETLIST=$(abspath $(2))/synth/nv_$(1).v PNR_DIR=$(CURDIR)/pnr $(4) $(3)

# reference of the RTL with the macros as boxes, and the proof of the routed netlist against it
# the checker refuses inputs in its own folder, so they lie one folder below. An x of the RTL (a read past
# the end of an array) may be any value in the netlist, so such findings relax the check to don't-care.
# The rule on pulses at clock and clear pins is off: the units have one clock, no clock gates and only
# synchronous resets, so no register output reaches a clock or clear pin, and the checker otherwise stops at
# registers that synthesis rebuilt without a partner in the RTL.
pnr_ref = $(SYNTH) ref --top nv_$(1) -D NV_ASAP7_MACROS $(addprefix -G,$(call pnr_sizes,$(1))) \
  $(addprefix --lib ,$(SYNTH_LIBS) $(SYNTH_MACROS)) \
  --findings $(2)/eq/findings.txt -o $(2)/eq/in/ref.v \
  -F rtl/nv_vdec.f > $(2)/eq/ref_log.txt 2>&1

# leftovers of an earlier proof of the unit in folder: folder
pnr_equiv_clean = rm -rf $(1)/eq/eqcheck.work* $(1)/eq/status

pnr_comma := ,
pnr_space := $(subst ,, )

pnr_equiv = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: 'nv_$(1)'" \
  "verilog_design2_top: 'nv_$(1)'" \
  "liberty_files: [$(subst $(pnr_space),$(pnr_comma) ,$(foreach lib,$(SYNTH_LIBS) $(SYNTH_MACROS),'$(lib)'))]" \
  "mode: replace" \
  "golden_x: $$(grep -qE '^(x|undriven|full_case|parallel_case) ' $(2)/eq/findings.txt && echo dont_care || echo free)" \
  "coarse_cells: true" \
  "clock: ['i_clk']" \
  "control_rule: off" \
  $(if $(filter $(1),$(PNR_EQUIV_RESET_UNITS)),"reset: {i_rst_n: 0}" "reset_cycles: 1") \
  "hints: ['in/stages']" \
  "budget_wall_s: $(PNR_EQUIV_WALL)" > $(2)/eq/job.yaml && \
  cd $(2)/eq && $(EQUIV) --config job.yaml > log.txt 2>&1

# the top-level testbench on a netlist in FOLDER, from unknown values with the kit's cell models: folder, words
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v) \
                  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
pnr_gate_sim = cd $(1) && $(SIM) -nospecify -F $(CURDIR)/pnr/gate.f $(addprefix -v ,$(PNR_CELL_MODELS)) \
  nv_vdec_gates.v nv_vdec_gate_top.sv --top tb_nv_vdec $$($(CURDIR)/tools/sim_args $(2))

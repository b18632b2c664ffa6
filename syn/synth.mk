# synthesis and static timing of the builds at the slow corner, outside the per-landing checks

SYNTH_BUILDS  ?= large
SYNTH_THREADS ?= 3
SYNTH_DIR      = $(BUILD)/synth

ASAP7_LIB     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS     = $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS   = $(addprefix $(ASAP7_LIB)/,$(addsuffix .lib,fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
                 fakeram7_256x32 fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: synth synth-small synth-unit synth-without $(addprefix synth-run-,$(BUILDS))

synth: $(addprefix synth-run-,$(SYNTH_BUILDS))
	syn/report.py $(SYNTH_DIR) $(SYNTH_BUILDS) > $(SYNTH_DIR)/report.txt || { rm -f $(SYNTH_DIR)/report.txt; exit 1; }
	cat $(SYNTH_DIR)/report.txt

synth-small:
	$(MAKE) synth SYNTH_BUILDS=small

$(addprefix synth-run-,$(BUILDS)): synth-run-%:
	@test -d "$(ASAP7_LIB)" || { echo "no ASAP7 libraries at $(ASAP7_LIB)"; exit 1; }
	rm -rf $(SYNTH_DIR)/$*
	mkdir -p $(SYNTH_DIR)/$*
	$(SYNTH_RUN) top nv_vdec files rtl/nv_vdec_$*.f sdc syn/nv_vdec.sdc out $(SYNTH_DIR)/$* \
	  libs "$(SYNTH_LIBS)" macros "$(SYNTH_MACROS)" dont_use "$(SYNTH_DONT_USE)" \
	  units "$(UNITS)" threads $(SYNTH_THREADS) define NV_ASAP7_MACROS > $(SYNTH_DIR)/$*/log.txt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/$*/log.txt; exit 1; }

# one unit alone at the large build's sizes, for quick turns on its paths: make synth-unit SYNTH_UNIT=hdr
SYNTH_UNIT ?= hdr

synth-unit:
	@test -d "$(ASAP7_LIB)" || { echo "no ASAP7 libraries at $(ASAP7_LIB)"; exit 1; }
	rm -rf $(SYNTH_DIR)/unit-$(SYNTH_UNIT)
	mkdir -p $(SYNTH_DIR)/unit-$(SYNTH_UNIT)
	$(SYNTH_RUN) top nv_$(SYNTH_UNIT) files rtl/nv_vdec_large.f sdc syn/nv_vdec.sdc out $(SYNTH_DIR)/unit-$(SYNTH_UNIT) \
	  libs "$(SYNTH_LIBS)" macros "$(SYNTH_MACROS)" dont_use "$(SYNTH_DONT_USE)" \
	  units "" threads $(SYNTH_THREADS) define NV_ASAP7_MACROS > $(SYNTH_DIR)/unit-$(SYNTH_UNIT)/log.txt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/unit-$(SYNTH_UNIT)/log.txt; exit 1; }
	syn/report.py --whole $(SYNTH_DIR) unit-$(SYNTH_UNIT)

# the large build with units left out as black boxes, so that the whole timing names the latest path of the
# rest; a diagnostic, never the design's figure: make synth-without SYNTH_WITHOUT=hdr
SYNTH_WITHOUT ?= hdr

synth-without:
	@test -d "$(ASAP7_LIB)" || { echo "no ASAP7 libraries at $(ASAP7_LIB)"; exit 1; }
	rm -rf $(SYNTH_DIR)/without
	mkdir -p $(SYNTH_DIR)/without
	$(SYNTH_RUN) top nv_vdec files rtl/nv_vdec_large.f sdc syn/nv_vdec.sdc out $(SYNTH_DIR)/without \
	  libs "$(SYNTH_LIBS)" macros "$(SYNTH_MACROS)" dont_use "$(SYNTH_DONT_USE)" \
	  units "$(filter-out $(SYNTH_WITHOUT),$(UNITS))" threads $(SYNTH_THREADS) define NV_ASAP7_MACROS \
	  blackbox "$(addprefix nv_,$(SYNTH_WITHOUT))" > $(SYNTH_DIR)/without/log.txt 2>&1 \
	  || { tail -20 $(SYNTH_DIR)/without/log.txt; exit 1; }
	syn/report.py --whole $(SYNTH_DIR) without

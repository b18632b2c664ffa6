# top-level testbench: reference pictures, the full clip set, the two measured figures and a Verilator build

TOP_CASES    := dv/tests/cases
TOP_DIR      := $(BUILD)/top
TOP_SEED     ?= 1
comma        := ,
empty        :=
space        := $(empty) $(empty)
# inter clips of whole 64x64 CTUs for the cycle figure (dv/tests/gen_clips.sh gives their content and settings)
PERF_CLIPS   := p8_pan_256x64 b8_hier_256x128 b8_zoom_320x192
QP22_CLIPS   := $(sort $(basename $(notdir $(wildcard $(TOP_CASES)/intra*_qp22.hevc))))

# damaged copies of clean clips, CLIP:MODE:UNIT, decoded as NAME_MODEUNIT and compared with the model
TOP_DAMAGED  := intra8_64x64:truncate:1 intra8_200x120:flip:1 p8_200x120:truncate:2 b8_hier_200x120:flip:3

# one clip for each error class that a byte edit raises (ARG of damage_clip.py, with - for a byte offset)
TOP_CLASSES  := p8_crop_100x60:xor:50-80 intra8_64x64:set:87-ffff writer_intra_main10:xor:230-10 \
                intra8_nosignhide:xor:89-80 p10_72x40:drop:4 p8_crop_100x60:drop:1 b8_slices:dup:6 \
                writer_deblock_sao:xor:50-40 p10_72x40:xor:914-40 b8_slices:dup:5 p10_72x40:xor:912-02 \
                b8_slices:xor:1369-10 intra8_64x64:xor:51-80
TOP_DAMAGED  += $(TOP_CLASSES)

# byte edits of the other directed error tests: first_slice_segment_in_pic_flag cleared in the first segment of a
# picture of b8_slices and set in the second
TOP_EDITED   := b8_slices:xor:2388-80 b8_slices:xor:2822-80
TOP_DAMAGED  += $(TOP_EDITED)

# one byte edit for each constraint of the standard that the interface specification checks (its Errors section),
# in the order of the suite's tests hdr_tid_irap to hdr_poc_repeat
TOP_CONSTRAINTS := intra8_64x64:xor:84-03 p8_200x120:xor:33-03 p8_200x120:xor:2776-04 p8_crop_100x60:xor:49-01 \
                   p8_crop_100x60:xor:34-01 writer_tile_motion:set:49-1e p8_200x120:set:49-1ea01920796589 \
                   p8_200x120:set:55-90 p8_200x120:xor:56-01 p8_crop_100x60:set:54-00 b8_slices:xor:82-01 \
                   b8_slices:xor:2820-02 b8_slices:xor:2821-03 b8_slices:xor:2823-80 b8_slices:xor:2825-80 \
                   b8_slices:xor:2825-40 b8_slices:xor:3183-80 b8_slices:xor:1841-40 writer_output_flags:xor:174-10 \
                   b8_slices:xor:2828-08 p8_200x120:xor:2777-03 p8_200x120:xor:2776-0c b8_open_gop:xor:1978-10 \
                   p8_200x120:xor:3207-08
TOP_DAMAGED  += $(TOP_CONSTRAINTS)

# the concealment rules: a first slice header that fails after slice_pic_parameter_set_id with no picture before it,
# and independent segments refused for another PPS id and another POC, each followed by dependent segments
TOP_CONCEAL  := intra8_64x64:xor:85-08 writer_slices_dependent:xor:235-20 writer_slices_dependent:xor:3129-04
TOP_DAMAGED  += $(TOP_CONCEAL)

# writer streams that break a rule on purpose (PROFILE:SEED), decoded as writer_PROFILE and compared with the model
# alone, with the access units of the writer as jobs; ctu_bits raises CTU_BITS, which no byte edit of a clip
# reaches, sps_change changes the SPS at a P picture (sps_change_vui only its VUI) and pps_change the active PPS
# between two slices of a picture
TOP_WRITTEN  := ctu_bits:1 sps_change:1 sps_change_vui:1 pps_change:1

# writer streams that break one constraint of the interface specification each: the level's picture size, the
# PCM block sizes, the SPS and slice RPS sizes, and the slice-data limits
TOP_WRITTEN  += level_size:1 pcm_min:1 rps_size:1 lt_sum:1 cu_qp_delta_range:1 mvd:1 level_prefix:1 level_range:1 \
                last_ctu:1 entry_point:1 end_of_subset:1

# the rules of the second detection round: a 9-bit SPS whose P010 rows exceed the 8-bit job's pitch, nuh_layer_id
# 1 in an IDR slice, an SPS naming a VPS never received, a dependent segment dropped before an independent one,
# and a later segment of an IDR picture turned into a RASL segment; and a PPS with a range extension tool
TOP_DETECT   := intra8_ctu16:xor:51-04 intra8_64x64:xor:84-08 b10_hier_72x40:xor:34-80 \
                writer_slices_dependent:drop:6 b8_slices:xor:1839-3a
TOP_DAMAGED  += $(TOP_DETECT)
TOP_WRITTEN  += pps_range:1

# record fields that the damage campaign found apart from the model's: an SPS cut inside
# general_reserved_zero_43bits and a PPS cut after pps_range_extension_flag (TRUNCATED at the element that the
# unit ends in), a slice-data error in a dependent segment (the slice is its independent segment's address), and
# an SPS whose first range extension tool flag is 1 before the unit ends (UNSUPPORTED at that flag), and a PPS that
# ends before entropy_coding_sync_enabled_flag
TOP_FIELDS   := writer_slices_dependent_across:xor:44-02 intra10_64x64:xor:80-04 \
                writer_slices_dependent_across:xor:2446-10 intra8_nosao_nodbk:xor:965-04 writer_inter_ltr:xor:70-02
TOP_DAMAGED  += $(TOP_FIELDS)

.PHONY: top-refs top-model-refs top-iso test-top-full perf-ctu perf-bins top-verilate wm-check-faults coverage

# ffmpeg's pictures of every clip, made at test time
top-refs:
	dv/top/make_refs.sh $(TOP_CASES) $(TOP_DIR)/ref
	@mkdir -p $(TOP_DIR)/out

# the reference model's dumps of every clean and damaged clip
top-model-refs: top-refs $(MODEL_BIN)
	@mkdir -p $(TOP_DIR)/damaged
	for spec in $(TOP_DAMAGED); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  dv/top/damage_clip.py $(TOP_CASES)/$$1.hevc $(TOP_DIR)/damaged/$$1_$$2$$3.hevc $$2 $$3 || exit 1; \
	done
	for spec in $(TOP_WRITTEN); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  dv/writer/hevc_writer.py --seed $$2 --profile $$1 --out $(TOP_DIR)/damaged/writer_$$1.hevc \
	    --jobs $(TOP_DIR)/damaged/writer_$$1.jobs > /dev/null || exit 1; \
	done
	dv/top/model_refs.sh $(MODEL_BIN) $(TOP_CASES) $(TOP_DIR)/damaged -- $(TOP_DIR)/model $(TOP_DIR)/ref

# clean and damaged clips in one folder, with ffmpeg's pictures for the clean ones and the model's for the damaged,
# for the stream-isolation tests
TOP_ISO := $(abspath $(TOP_DIR))/iso
top-iso: top-model-refs
	@mkdir -p $(TOP_ISO)/cases $(TOP_ISO)/ref
	ln -sf $(abspath $(TOP_CASES))/*.hevc $(abspath $(TOP_DIR))/damaged/*.hevc $(TOP_ISO)/cases/
	ln -sf $(abspath $(TOP_DIR))/ref/* $(TOP_ISO)/ref/
	for spec in $(TOP_DAMAGED); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  ln -sf $(abspath $(TOP_DIR))/model/$$1_$$2$$3.yuv $(abspath $(TOP_DIR))/model/$$1_$$2$$3.info $(TOP_ISO)/ref/; \
	done
	for spec in $(TOP_WRITTEN); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  ln -sf $(abspath $(TOP_DIR))/model/writer_$$1.yuv $(abspath $(TOP_DIR))/model/writer_$$1.info $(TOP_ISO)/ref/; \
	done

test-top: top-iso top-model-pictures

test-top-full: top-model-refs
	dv/bin/run_suite top/full $(BUILD)

# cycles per 64x64 CTU over the whole-CTU inter clips, every picture counted, target at most 2,300; the probe of
# the streams is compiled here alone
perf-ctu: top-refs
	@mkdir -p $(TOP_DIR)/perf
	cd $(TOP_DIR) && $(SIM) -F $(CURDIR)/dv/top/tb.f $(CURDIR)/dv/tb/tb_perf_probe.sv --top tb_nv_vdec \
	  $(call sim_seed,$(TOP_SEED)) +test=perf_ctu +cases=$(CURDIR)/$(TOP_CASES) +refs=ref +out=out +max_cycles=50000000 \
	  +clips=$(subst $(space),$(comma),$(PERF_CLIPS)) > perf/perf_ctu.log 2>&1; \
	  status=$$?; grep '^FIGURE' perf/perf_ctu.log || { echo "perf-ctu: no figure, see $(TOP_DIR)/perf/perf_ctu.log"; exit 1; }; \
	  exit $$status

# bins per cycle while the arithmetic decoder is busy on the intra QP 22 clips, target at least 1.0
perf-bins: top-refs
	@mkdir -p $(TOP_DIR)/perf
	cd $(TOP_DIR) && $(SIM) -F $(CURDIR)/dv/top/tb.f --top tb_nv_vdec $(call sim_seed,$(TOP_SEED)) +test=perf_bins \
	  +cases=$(CURDIR)/$(TOP_CASES) +refs=ref +out=out +max_cycles=20000000 \
	  +clips=$(subst $(space),$(comma),$(QP22_CLIPS)) > perf/perf_bins.log 2>&1; \
	  status=$$?; grep '^FIGURE' perf/perf_bins.log || { echo "perf-bins: no figure, see $(TOP_DIR)/perf/perf_bins.log"; exit 1; }; \
	  exit $$status

# deliberate test bugs that the readers' watermark assertion must catch, each on a copy under $(BUILD)/wm_faults
wm-check-faults: top-refs
	dv/top/wm_check_faults.py $(BUILD)

# the same testbench built by Verilator; runs the register test and three decodes
VERILATOR_JOBS  ?= 0
# the testbench's tasks are kept out of line (no_inline_task), because inlined into the test dispatch they made one
# C++ function of 36 MB that the compiler did not finish; Verilator calls their use of module variables IMPURE.
# The model's C++ is compiled without optimization by default, as -Os took hours on a shared machine; the model
# then runs slower, and VERILATOR_OPT=-Os gives Verilator's own setting
VERILATOR_OPT   ?= -O0
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --output-split 5000 \
                   --top-module tb_nv_vdec -j $(VERILATOR_JOBS) -MAKEFLAGS OPT_FAST=$(VERILATOR_OPT)
VERILATOR_TESTS := regs:+test=regs \
                   decode_intra8:+test=decode,+clips=intra8_64x64,+model=model,+max_cycles=2000000,+check_ref_reads \
                   decode_p8:+test=decode,+clips=p8_crop_100x60,+model=model,+max_cycles=3000000,+check_ref_reads \
                   decode_b8:+test=decode,+clips=b8_wpp_ctu16,+model=model,+max_cycles=3000000,+check_ref_reads
top-verilate: top-model-refs
	verilator $(VERILATOR_FLAGS) -Mdir $(TOP_DIR)/verilator -o vtb_nv_vdec -F dv/top/tb.f
	@cd $(TOP_DIR) && failed=0; for spec in $(VERILATOR_TESTS); do \
	  name=$${spec%%:*}; args=$$(echo $${spec#*:} | tr , ' '); start=$$(date +%s); \
	  verilator/vtb_nv_vdec +verilator+seed+1 +verilator+error+limit+100000 $$args +cases=$(CURDIR)/$(TOP_CASES) \
	    +refs=ref +out=out > verilator_$$name.log 2>&1; status=$$?; seconds=$$(( $$(date +%s) - start )); \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' verilator_$$name.log; then echo "PASS verilator/$$name $$seconds s"; \
	  else echo "FAIL verilator/$$name $$seconds s (see $(TOP_DIR)/verilator_$$name.log)"; failed=1; fi; \
	done; exit $$failed

# line, branch and cover-point coverage over the top-level tests below, the small build's and every unit suite,
# each testbench built once by Verilator and its tests run COVERAGE_JOBS cores at a time; the report applies
# dv/coverage/exclusions and fails below 90 % or on an unhit cover point, unless the miss is a listed known issue
COVERAGE_DIR    := $(TOP_DIR)/coverage
COVERAGE_JOBS   ?= 8
# the longest first, as the tests start in this order; the tests of the full suite reach cover points that are
# not reached in this list
COVERAGE_TESTS  ?= full/b8_cra_start damage_truncate job_limit decode_p8 decode_b8 desc_loop decode_split \
                   decode_intra8 class_ref_missing err_fifo_full ctu_watchdog decode_intra10 bus_data queue_full irq \
                   class_syntax_range class_unsupported params_only regs reset_traffic same_cycle unmapped
COVERAGE_SMALL  ?= small_regs small_unmapped small_unsupported
SMALL_PARAMS    := -GNUM_STREAMS=4,-GMAX_PIC_WIDTH=1920,-GMAX_PIC_HEIGHT=1088,-GMAX_BIT_DEPTH=8
COVERAGE_BUILDS ?= top=top:tb_nv_vdec small=top:tb_nv_vdec:$(SMALL_PARAMS) cabac=cabac:tb_nv_cabac \
                   ctu=ctu:tb_nv_ctu ctu_model=ctu:tb_nv_ctu_model hdr=hdr:tb_nv_hdr \
                   intra_model=intra:tb_nv_intra_model itq_model=itq:tb_nv_itq_model \
                   resid=resid:tb_nv_resid resid_model=resid:tb_nv_resid_model \
                   dbf=dbf:tb_nv_dbf sao=sao:tb_nv_sao dbf_sao=sao:tb_dbf_sao sao_writers=sao:tb_sao_writers \
                   intra=intra:tb_nv_intra itq=itq:tb_nv_itq \
                   bsdma=bsdma:tb_nv_bsdma ctl=ctl:tb_nv_ctl axi=axi:tb_nv_axi \
                   ram=axi:tb_nv_ram axi_macros=axi:tb_nv_axi:-DNV_ASAP7_MACROS \
                   ram_macros=axi:tb_nv_ram:-DNV_ASAP7_MACROS inter=inter:tb_nv_inter \
                   inter_model=inter:tb_nv_inter_model mvd=mvd:tb_nv_mvd mvd_model=mvd:tb_nv_mvd_model \
                   param_shadow=mvd:tb_nv_param_shadow
COVERAGE_RUN    := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --output-split 5000 \
                   -MAKEFLAGS OPT_FAST=$(VERILATOR_OPT) --coverage-line --coverage-user
coverage: top-iso
	@rm -rf $(COVERAGE_DIR)/tests $(COVERAGE_DIR)/annotated
	start=$$(date +%s); \
	  dv/bin/coverage_run.py $(COVERAGE_DIR) --build-dir $(BUILD) --jobs $(COVERAGE_JOBS) \
	    --verilator-jobs $(if $(filter 0,$(VERILATOR_JOBS)),2,$(VERILATOR_JOBS)) --verilator "$(COVERAGE_RUN)" \
	    $(addprefix --build ,$(COVERAGE_BUILDS)) --tests "top=$(COVERAGE_TESTS)" \
	    --tests "small=$(COVERAGE_SMALL)"; runs=$$?; \
	  verilator_coverage --write $(COVERAGE_DIR)/coverage.dat $$(find $(COVERAGE_DIR)/tests -name '*.dat' | sort) && \
	  verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	    --write-info $(COVERAGE_DIR)/coverage.info $(COVERAGE_DIR)/coverage.dat > $(COVERAGE_DIR)/annotate.log && \
	  dv/bin/coverage_report.py $(COVERAGE_DIR)/coverage.dat --missed $(COVERAGE_DIR)/missed.txt; \
	  report=$$?; echo "make coverage took $$(( $$(date +%s) - start )) s"; [ $$runs -eq 0 ] && [ $$report -eq 0 ]

# concealment: a flipped bit in the one-CTU middle slice of writer_inter_b's first picture ends that slice, and
# decoding resumes at the next slice
TOP_RESUME   := writer_inter_b:xor:438-80
TOP_DAMAGED  += $(TOP_RESUME)

# concealment: the CTUs after a cut in a P slice with explicit weights are copied without the slice's weights
TOP_UNWEIGHTED := writer_weighted:truncate:1
TOP_DAMAGED    += $(TOP_UNWEIGHTED)

# a missing picture named again by later pictures: writer_sub_layers without its IDR slice, all six access units;
# the interface specification keeps the generated picture in the DPB, so only the first picture records REF_MISSING
TOP_PERSIST    := writer_sub_layers:drop:4
TOP_DAMAGED    += $(TOP_PERSIST)

# a missing reference with no concealment reference, as damage stream d0010 of the seed-1 draw has it: the first two
# access units of writer_sub_layers without the IDR slice, so both list 0 entries of the P picture name one
# mid-grey picture
TOP_GREY_CLIP := writer_sub_layers_keep2drop4

top-model-refs: $(TOP_DIR)/damaged/$(TOP_GREY_CLIP).hevc

$(TOP_DIR)/damaged/$(TOP_GREY_CLIP).hevc: $(TOP_CASES)/writer_sub_layers.hevc dv/top/damage_clip.py
	@mkdir -p $(TOP_DIR)/edits $(TOP_DIR)/damaged
	dv/top/damage_clip.py $< $(TOP_DIR)/edits/writer_sub_layers_keep2.hevc keep 2
	dv/top/damage_clip.py $(TOP_DIR)/edits/writer_sub_layers_keep2.hevc $@ drop 4

# writer streams of the header positions, the range of delta_poc_msb_cycle_lt, the POC of records and the DPB after
# damage: a VPS, SPSs and PPSs cut short inside an element that follows other fixed-length elements, SPSs whose
# second element of a pair is out of range, delta_poc_msb_cycle_lt at its bound and one above, a picture that names
# one never sent, a one-CTB segment lost between two others, a stream that starts with its references missing, and a
# picture concealed whole into a full DPB
TOP_WRITTEN  += cut_vps:1 cut_sps:1 cut_pps:1 pair_range:1 msb_cycle_range:1 ref_missing_poc:1 slice_gap_pcm:1 \
                grey_persist:1 dpb_full:1
# the recovery tests' streams in one folder with ffmpeg's pictures: the writer's PCM pictures, made here, and the
# clips of dv/tests/cases/recovery, which the decode suites, the figures and the damage campaign leave out
TOP_RECOVERY         := $(TOP_DIR)/recovery
TOP_RECOVERY_WRITTEN := pcm_idr:1 pcm_segments:1

.PHONY: top-recovery
top-recovery:
	@mkdir -p $(TOP_RECOVERY)/cases
	for spec in $(TOP_RECOVERY_WRITTEN); do \
	  set -- $$(echo $$spec | tr : ' '); \
	  dv/writer/hevc_writer.py --seed $$2 --profile $$1 --out $(TOP_RECOVERY)/cases/writer_$$1.hevc > /dev/null || exit 1; \
	done
	cp $(TOP_CASES)/recovery/*.hevc $(TOP_RECOVERY)/cases/
	dv/top/make_refs.sh $(TOP_RECOVERY)/cases $(TOP_RECOVERY)/ref

test-top: top-recovery

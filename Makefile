# Forsythia-TF build and checks

PYTHON ?= python3
BUILD_DIR ?= build
TOP ?= fsy_top
BUILD ?= all
TESTS ?=
UNITS ?=
SEED ?= 1
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(NPROC)
TIMEOUT ?= 1800
VERILATOR_FLAGS ?=
RTL_ROOT ?= .

include tools/tools.mk

BUILDS := large small
LIST_large := rtl/fsy_large.f
LIST_small := rtl/fsy_small.f
MODEL_LIST := rtl/sim/fsy_sim_models.f
FILELIST := $(PYTHON) scripts/filelist.py

MODEL_SOURCES = $(shell $(FILELIST) sources $(MODEL_LIST))
MACROS = $(shell $(FILELIST) macros $(MODEL_LIST))

.PHONY: help all check lint elab test format-check coverage formal mutants \
	mutants-draw synth pnr test-model clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

help:
	@echo "make lint          Verilator -Wall and slang on both builds"
	@echo "make elab          elaboration check on both builds (TOP=$(TOP))"
	@echo "make test          cocotb regression (TESTS=, BUILD=large|small, SIM=verilator, SEED=)"
	@echo "make check         lint, elab and test"
	@echo "make format-check  Verible format check of rtl/"
	@echo "make mutants       run the mutation table (UNITS= to pick units)"
	@echo "make coverage      line and branch coverage of rtl/ under Verilator"
	@echo "make formal        every proof in formal/"
	@echo "make mutants-draw  add rows to the mutation table"

all check: lint elab test

# Lint
# Check each build with Verilator and slang. Until the top module exists,
# every module of the list is linted as its own top.
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: $* build"
	@$(FILELIST) same-sources $(LIST_large) $(LIST_small)
	@$(FILELIST) expand $(LIST_$*) -o $(BUILD_DIR)/lint/$*/sources.f
	@$(FILELIST) expand $(MODEL_LIST) -o $(BUILD_DIR)/lint/$*/models.f
	@sed -e '/^+/!s/^/-v /' $(BUILD_DIR)/lint/$*/models.f > $(BUILD_DIR)/lint/$*/library.f
	@if $(FILELIST) has-module $(LIST_$*) $(TOP); then \
		vlt_top="--top-module $(TOP)"; slang_top="--top $(TOP)"; \
	else \
		echo "lint: $(TOP) is not in $(LIST_$*) yet, linting every module as a top"; \
		vlt_top="-Wno-MULTITOP"; slang_top="--lint-only"; \
	fi; \
	echo "lint: Verilator ($* build)"; \
	verilator --lint-only -Wall rtl/lint/verilator.vlt $$vlt_top \
		-f $(BUILD_DIR)/lint/$*/sources.f -f $(BUILD_DIR)/lint/$*/library.f \
		> $(BUILD_DIR)/lint/$*/verilator.log 2>&1; vlt=$$?; \
	cat $(BUILD_DIR)/lint/$*/verilator.log; \
	echo "lint: slang ($* build)"; \
	slang -q -f rtl/lint/slang.f $$slang_top \
		-f $(BUILD_DIR)/lint/$*/sources.f -f $(BUILD_DIR)/lint/$*/library.f \
		> $(BUILD_DIR)/lint/$*/slang.log 2>&1; sl=$$?; \
	cat $(BUILD_DIR)/lint/$*/slang.log; \
	echo "lint: $* build: Verilator exit $$vlt, slang exit $$sl"; \
	test $$vlt -eq 0 -a $$sl -eq 0

# Elaboration
# Refuse latches, loops, and undriven or multiply driven nets.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "elab: $* build, top $(TOP)"
	@$(FILELIST) expand $(LIST_$*) -o $(BUILD_DIR)/elab/$*/sources.f
	@$(FILELIST) expand $(MODEL_LIST) -o $(BUILD_DIR)/elab/$*/models.f
	@$(FILELIST) has-module $(LIST_$*) $(TOP) || \
		{ echo "elab: $(TOP) is not in $(LIST_$*): nothing to elaborate"; exit 1; }
	@cd $(BUILD_DIR)/elab/$* && $(call ELAB_CHECK,$(TOP),sources.f,$(MODEL_SOURCES),$(MACROS)) \
		> elab.log 2>&1; rc=$$?; cat elab.log; \
		echo "elab: $* build: exit $$rc"; test $$rc -eq 0

# Simulation
test:
	@$(PYTHON) dv/run_tests.py --sim $(SIM) \
		--sim-run '$(SIM_RUN_$(SIM))' --random-start '$(SIM_RANDOM_START_$(SIM))' \
		--build $(BUILD) --tests '$(TESTS)' --seed $(SEED) --jobs $(JOBS) \
		--build-jobs $(NPROC) --timeout $(TIMEOUT) --verilator-flags='$(VERILATOR_FLAGS)' \
		--rtl-root $(RTL_ROOT) --out $(BUILD_DIR)/test

# Reference model self-tests
test-model:
	@cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider test_model.py test_model_window.py test_model_polar.py test_model_calo.py test_model_calo_tracks.py

# Format
format-check:
	@files=$$(git ls-files 'rtl/*.sv' 'rtl/*.svh'); \
	test -n "$$files" || { echo "format-check: no sources"; exit 1; }; \
	bad=0; for file in $$files; do \
		verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "format-check: $$file needs formatting"; bad=1; }; \
	done; test $$bad -eq 0 && echo "format-check: clean"

# Mutation testing
# Run at most four rows at a time, since each runs a simulation.
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 1800
MUTANT_UNITS = \
	lane_rx:test_lanes:rtl/fsy_lane_rx.sv \
	aligner:test_lanes:rtl/fsy_aligner.sv,rtl/fsy_align_decide.sv,rtl/fsy_lane_buffers.sv \
	hit_window:hit_window:rtl/fsy_hit_window.sv \
	mask_filter:test_frames:rtl/fsy_wire_mask.sv,rtl/fsy_noise_filter.sv \
	finder:seg:rtl/fsy_seg_finder.sv,rtl/fsy_shift_table.sv \
	suppressor:seg:rtl/fsy_suppressor.sv \
	pairer:test_segments:rtl/fsy_region_pairer.sv \
	compactor:compactor:rtl/fsy_compactor.sv \
	linker:linker:rtl/fsy_road_linker.sv,rtl/fsy_link_marks.sv \
	table_store:linker:rtl/fsy_table_store.sv,rtl/fsy_road_store.sv \
	fitter:test_tracks:rtl/fsy_track_fitter.sv,rtl/fsy_coef_store.sv \
	polar:polar_refine:rtl/fsy_polar_refine.sv,rtl/fsy_polar_store.sv \
	record_fmt:test_frames:rtl/fsy_record_fmt.sv \
	out_fifo:fifo:rtl/fsy_out_fifo.sv,rtl/fsy_gap_queue.sv \
	fifo_store:fifo:rtl/fsy_fifo_store.sv \
	regs:test_regs:rtl/fsy_regs.sv,rtl/fsy_axil_slave.sv,rtl/fsy_err_log.sv \
	scrub_spy:test_spy:rtl/fsy_scrubber.sv,rtl/fsy_spy.sv \
	share:test_share_cases:rtl/fsy_share_tx.sv,rtl/fsy_share_rx.sv \
	calo_rx:calo_rx:rtl/fsy_calo_rx.sv \
	calo_match:calo_match:rtl/fsy_calo_match.sv,rtl/fsy_predict_table.sv

mutants:
	@$(PYTHON) scripts/mutants.py run --table doc/mutants.rst --timeout $(MUTANT_TIMEOUT) \
		--jobs $(MUTANT_JOBS) --units $(UNITS) -- $(MAKE) --no-print-directory test

# MUTANT_SINCE limits a draw to the lines new or changed since that commit,
# and MUTANT_DRAW to other units than the table's
MUTANT_SINCE ?=
MUTANT_DRAW ?= $(MUTANT_UNITS)
MUTANT_COUNT ?= 30

mutants-draw:
	@$(PYTHON) scripts/mutants.py draw --table doc/mutants.rst --count $(MUTANT_COUNT) \
		$(if $(MUTANT_SINCE),--since $(MUTANT_SINCE)) $(MUTANT_DRAW)

# Coverage
# Run every test module under Verilator with line coverage, whose points also
# cover each branch arm, then merge and report rtl/ against the target.
COVERAGE_TARGET ?= 90
COVERAGE_DIR = $(BUILD_DIR)/coverage

# Run only the module runs that reach a line or branch arm that the others
# miss, which are the large build of COVERAGE_TESTS and the small build of
# COVERAGE_TESTS_SMALL. The set was chosen from every module run on both builds
# under Verilator as the cheapest one that reaches all they reach together,
# except three points: two noise filter lines of the widest bleed, which only
# test_segments reaches (about 500 CPU seconds), and the row wrap of a full
# scrub pass, which only the large build of test_scrub reaches (about 650).
# test_scrub runs on the small build, which reaches its table store races for
# the cost of a second Verilator model. test_share_cases and test_share_latency
# were added for the share units and the aligner's queued window, and the
# compactor's unit test for its old segments, without a new measurement of the
# selection. The hit window's unit test was added for the discard of the kept
# frame, which no other run of the set reaches. test_window and test_window_cases
# reach no point beyond the set with it. The refinement unit's bench was added for
# the polar-angle refinement's unit and store, and the unit benches of the
# cluster receiver and of the matching unit with its prediction table. These two
# benches reach every point of the three cluster files but the receiver's
# excluded default arm. The register block's cluster points, which no run of the
# set reached, are reached by test_regs since it checks CALO_CTRL, the prediction
# table window, the cluster lane's counter block and the spy's cluster words.
# test_calo_basic reaches no point beyond the rest of the set, but it is the only
# run that sends cluster frames to the block. Without it the cluster path of the
# aligner, formatter, counters, register block and spy would count as reached on
# idle values alone, so it is run for about 60 CPU seconds on the large build.
COVERAGE_TESTS ?= test_regs test_spy test_lanes test_drift_cases test_drift_coverage \
	test_drift_mutants test_drift_mutants_lanes seg fifo test_share_cases test_share_latency \
	compactor hit_window polar_refine calo_rx calo_match test_calo_basic
COVERAGE_TESTS_SMALL ?= linker test_scrub
COVERAGE_RUN = $(MAKE) --no-print-directory test SIM=verilator VERILATOR_FLAGS=--coverage-line \
	BUILD_DIR=$(COVERAGE_DIR)

# Fail the check on a test that fails under Verilator, which points at a fault
# in the design, the testbench or one of the two simulators.
coverage:
	@rm -rf $(COVERAGE_DIR)
	@$(COVERAGE_RUN) BUILD=large TESTS="$(COVERAGE_TESTS)"; large=$$?; \
	$(COVERAGE_RUN) BUILD=small TESTS="$(COVERAGE_TESTS_SMALL)"; small=$$?; \
	$(PYTHON) scripts/coverage.py --data $(COVERAGE_DIR)/test --out $(COVERAGE_DIR) \
		--exclusions dv/coverage_exclusions.txt --target $(COVERAGE_TARGET); report=$$?; \
	test $$large -eq 0 -a $$small -eq 0 || echo "coverage: a test failed under Verilator, so the check fails"; \
	test $$large -eq 0 -a $$small -eq 0 -a $$report -eq 0

# Proofs
formal:
	@$(PYTHON) scripts/formal.py --out $(BUILD_DIR)/formal --jobs $(JOBS) --timeout $(TIMEOUT)

# Synthesis
# Synthesize one build at the slow corner (ASAP7 RVT, SS) with the RAM macros
# as black boxes timed by their own Liberty views. The cell libraries come
# first, since the first library sets the time unit.
SYNTH_TOP ?= fsy_top
# Parameters of the top as NAME=VALUE words, which also name the result folder
SYNTH_PARAMS ?=
SYNTH_BUILD = $(if $(filter all,$(BUILD)),large,$(BUILD))
SYNTH_DIR = $(BUILD_DIR)/synth/$(SYNTH_BUILD)/$(SYNTH_TOP)$(subst =,,$(addprefix _,$(SYNTH_PARAMS)))
SYNTH_SDC ?= syn/fsy.sdc
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS ?= $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
SYNTH_MACRO_LIBS = $(foreach macro,$(MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
# The platform's barred cells, so that layout finds none in the netlist
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# Time the reset release again with OpenSTA on the flat netlist at the slow
# and fast corners, its reset nets buffered by the script, since the
# synthesized netlist leaves them to layout
SYNTH_FAST_LIBS = $(subst _SS_,_FF_,$(SYNTH_LIBS))
RESET_STA ?= sta -no_init -no_splash -exit

synth:
	@test -n "$(filter $(SYNTH_BUILD),$(BUILDS))" || \
		{ echo "synth: BUILD must be large or small, not $(BUILD)"; exit 1; }
	@for lib in $(SYNTH_LIBS); do \
		test -f $$lib || { echo "synth: library $$lib is missing (is FLOW_HOME set?)"; exit 1; }; \
	done
	@$(FILELIST) has-module $(LIST_$(SYNTH_BUILD)) $(SYNTH_TOP) || \
		{ echo "synth: $(SYNTH_TOP) is not in $(LIST_$(SYNTH_BUILD))"; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@$(FILELIST) expand $(LIST_$(SYNTH_BUILD)) $(MODEL_LIST) -o $(SYNTH_DIR)/read.f
	@grep -v '^+' $(SYNTH_DIR)/read.f | xargs sha256sum > $(SYNTH_DIR)/read.sha256
	@echo "synth: $(SYNTH_BUILD) build, top $(SYNTH_TOP), results in $(SYNTH_DIR)"
	@start=$$(date +%s); \
	$(call SYNTH_RUN,$(SYNTH_TOP),$(SYNTH_DIR)/read.f,$(MACROS),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_PARAMS)); \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	echo "synth: synthesis ended with exit $$rc after $$seconds s"; \
	echo "synth: reset release timing at both corners"; \
	start=$$(date +%s); \
	FSY_NETLIST=$(SYNTH_DIR)/netlist_flat.v FSY_TOP=$(SYNTH_TOP) FSY_SDC=$(SYNTH_SDC) \
		FSY_SLOW_LIBS="$(SYNTH_LIBS)" FSY_FAST_LIBS="$(SYNTH_FAST_LIBS)" \
		$(RESET_STA) syn/reset_release.tcl > $(SYNTH_DIR)/reset.txt 2>&1; \
	reset_rc=$$?; reset_seconds=$$(( $$(date +%s) - start )); \
	echo "synth: reset release timing ended with exit $$reset_rc after $$reset_seconds s"; \
	$(SYNTH_REPORT) --dir $(SYNTH_DIR) --exit-code $$rc --seconds $$seconds \
		--reset-exit-code $$reset_rc --reset-seconds $$reset_seconds \
		--build $(SYNTH_BUILD) --top $(SYNTH_TOP) --macros "$(MACROS)" $(SYNTH_LIBS)

# Equivalence
# Prove a netlist equal to the RTL of its build, led by the stages of the
# synthesis that made it. EQUIV_NETLIST can name a routed netlist of that
# synthesis in place of the synthesized one.
EQUIV_NETLIST ?= $(SYNTH_DIR)/netlist.v
EQUIV_STAGES ?= $(SYNTH_DIR)/stages
EQUIV_DIR ?= $(BUILD_DIR)/equiv/$(SYNTH_BUILD)/$(notdir $(SYNTH_DIR))
EQUIV_BOXES ?=

# A whole build is too big for one proof, so equiv-units synthesizes and
# proves every module that fsy_top instantiates on its own, once for each set of
# parameters that the top gives it, then proves fsy_top with those modules as
# black boxes. The pieces meet only at ports, so together they cover the whole
# design.
EQUIV_UNITS ?= fsy_reset_sync fsy_lane_rx fsy_aligner fsy_hit_window fsy_wire_mask fsy_noise_filter \
	fsy_shift_table fsy_seg_finder fsy_suppressor fsy_region_pairer fsy_compactor \
	fsy_drift_refine fsy_road_linker fsy_track_fitter fsy_polar_refine fsy_calo_match fsy_record_fmt \
	fsy_out_fifo fsy_scrubber fsy_spy fsy_axil_slave fsy_regs fsy_share_tx fsy_share_rx fsy_calo_rx
EQUIV_VARIANTS ?= $(foreach lane,1 2 3 4 5,fsy_lane_rx:LANE=$(lane)) \
	$(foreach superlayer,1 2 3 4 5,fsy_suppressor:SUPERLAYER=$(superlayer)) \
	$(foreach region,1 2,fsy_region_pairer:REGION=$(region)) fsy_share_rx:EDGE=1
EQUIV_APART_DIR = $(BUILD_DIR)/synth/$(SYNTH_BUILD)/fsy_top_apart

.PHONY: equiv equiv-units

equiv:
	@test -n "$(filter $(SYNTH_BUILD),$(BUILDS))" || \
		{ echo "equiv: BUILD must be large or small, not $(BUILD)"; exit 1; }
	@test -f "$(EQUIV_NETLIST)" || { echo "equiv: netlist $(EQUIV_NETLIST) is missing (run make synth)"; exit 1; }
	@test -d "$(EQUIV_STAGES)" || { echo "equiv: synthesis stages $(EQUIV_STAGES) are missing"; exit 1; }
	@mkdir -p $(EQUIV_DIR)
	@$(FILELIST) expand $(LIST_$(SYNTH_BUILD)) $(MODEL_LIST) -o $(EQUIV_DIR)/read.f
	@echo "equiv: $(SYNTH_BUILD) build, top $(SYNTH_TOP), work in $(EQUIV_DIR)"
	@$(call EQUIV_RUN,$(SYNTH_TOP),$(EQUIV_DIR)/read.f,$(EQUIV_NETLIST),$(EQUIV_STAGES),$(SYNTH_LIBS),$(MACROS) $(EQUIV_BOXES),$(EQUIV_DIR),$(SYNTH_PARAMS))

equiv-units:
	@failed=""; \
	for unit in $(EQUIV_UNITS); do \
		echo "equiv-units: $$unit"; \
		{ $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit && \
		  $(MAKE) --no-print-directory equiv SYNTH_TOP=$$unit; } || failed="$$failed $$unit"; \
	done; \
	for variant in $(EQUIV_VARIANTS); do \
		unit=$${variant%%:*}; params=$${variant#*:}; \
		echo "equiv-units: $$unit $$params"; \
		{ $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit SYNTH_PARAMS=$$params && \
		  $(MAKE) --no-print-directory equiv SYNTH_TOP=$$unit SYNTH_PARAMS=$$params; } || \
			failed="$$failed $$unit:$$params"; \
	done; \
	echo "equiv-units: fsy_top with the units as black boxes"; \
	rm -rf $(EQUIV_APART_DIR) && mkdir -p $(EQUIV_APART_DIR) && \
	$(FILELIST) expand $(LIST_$(SYNTH_BUILD)) $(MODEL_LIST) -o $(EQUIV_APART_DIR)/read.f && \
	{ $(call SYNTH_RUN,fsy_top,$(EQUIV_APART_DIR)/read.f,$(MACROS) $(EQUIV_UNITS),$(SYNTH_LIBS),$(SYNTH_DONT_USE),$(SYNTH_SDC),$(EQUIV_APART_DIR)); } && \
	$(MAKE) --no-print-directory equiv SYNTH_TOP=fsy_top EQUIV_BOXES="$(EQUIV_UNITS)" \
		EQUIV_NETLIST=$(EQUIV_APART_DIR)/netlist.v EQUIV_STAGES=$(EQUIV_APART_DIR)/stages \
		EQUIV_DIR=$(BUILD_DIR)/equiv/$(SYNTH_BUILD)/fsy_top_apart || failed="$$failed fsy_top"; \
	if [ -n "$$failed" ]; then echo "equiv-units: $(SYNTH_BUILD) build: not proved:$$failed"; exit 1; fi; \
	echo "equiv-units: $(SYNTH_BUILD) build: every unit and the top proved"

# Gate-level simulation
# Run the gate-level test modules on the small build's synthesized netlist with
# the platform's cell models and the RAM models, from an unknown start. The
# netlist is synthesized again when it is missing or its sources have changed.
GATE_BUILD ?= small
GATE_SYNTH_DIR = $(BUILD_DIR)/synth/$(GATE_BUILD)/fsy_top
GATE_NETLIST ?= $(GATE_SYNTH_DIR)/netlist.v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS ?= $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_TIMEOUT ?= 7200

.PHONY: gatelevel

gatelevel:
	@test -n "$(SIM_NETLIST_$(SIM))" || { echo "gatelevel: no netlist options for the simulator $(SIM)"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do \
		test -f $$model || { echo "gatelevel: cell model $$model is missing (is FLOW_HOME set?)"; exit 1; }; \
	done
	@if [ "$(GATE_NETLIST)" = "$(GATE_SYNTH_DIR)/netlist.v" ]; then \
		if [ -f $(GATE_NETLIST) ] && sha256sum --check --status $(GATE_SYNTH_DIR)/read.sha256; then \
			echo "gatelevel: $(GATE_NETLIST) is up to date"; \
		else \
			$(MAKE) --no-print-directory synth BUILD=$(GATE_BUILD) SYNTH_TOP=fsy_top || \
				echo "gatelevel: synthesis reported a failure (see $(GATE_SYNTH_DIR)/report.txt)"; \
			test -f $(GATE_NETLIST) || { echo "gatelevel: synthesis wrote no netlist"; exit 1; }; \
		fi; \
	fi
	@$(PYTHON) dv/run_tests.py --sim $(SIM) --sim-run '$(SIM_RUN_$(SIM)) $(SIM_NETLIST_$(SIM))' \
		--build $(GATE_BUILD) --netlist $(GATE_NETLIST) --cell-models '$(GATE_CELL_MODELS)' \
		--tests '$(TESTS)' --seed $(SEED) --jobs 1 --timeout $(GATE_TIMEOUT) \
		--out $(BUILD_DIR)/gatelevel

# Layout
# Lay out each unit of one build (small unless BUILD=large) from its
# synthesized netlist with the stock flow, then prove the routed netlist equal
# to the RTL. PNR_UNIT picks one unit, and the results of each build go to
# their own folder. Units past 40,000 cells are laid out whole, since none of
# them has sub-units or size parameters that would take it below that.
PNR_UNITS ?= fsy_lane_rx fsy_out_fifo fsy_track_fitter fsy_axil_slave fsy_scrubber \
	fsy_shift_table fsy_spy fsy_seg_finder fsy_suppressor fsy_drift_refine fsy_road_linker \
	fsy_regs fsy_record_fmt fsy_compactor fsy_aligner fsy_noise_filter fsy_region_pairer \
	fsy_wire_mask fsy_share_tx fsy_share_rx fsy_hit_window fsy_polar_refine fsy_calo_rx \
	fsy_calo_match
PNR_UNIT ?=
PNR_CORES ?= 4
# The whole build is laid out like a unit (PNR_UNIT=fsy_top), but its routed
# netlist is not proved, because a flat proof of the build gives no answer
# within its budget. make equiv-units covers it unit by unit.
PNR_PROVED_APART ?= fsy_top
PNR_BUILD = $(if $(filter all,$(BUILD)),small,$(BUILD))
PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_WORK = $(PNR_DIR)/$(PNR_BUILD)/$(PNR_UNIT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_UNIT)/base

.PHONY: pnr-unit

pnr:
	@test -n "$(filter $(PNR_BUILD),$(BUILDS))" || \
		{ echo "pnr: BUILD must be large or small, not $(BUILD)"; exit 1; }
	@for unit in $(or $(PNR_UNIT),$(PNR_UNITS)); do \
		$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || echo "pnr: $$unit: stopped"; \
	done; \
	$(PYTHON) scripts/pnr_report.py --pnr-dir $(PNR_DIR) --build $(PNR_BUILD) \
		--proved-apart "$(PNR_PROVED_APART)" $(or $(PNR_UNIT),$(PNR_UNITS))

pnr-unit:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the layout flow"; exit 1; }
	@test -n "$(PNR_EXE)" || { echo "pnr: the place and route tool is not on PATH"; exit 1; }
	@echo "pnr: $(PNR_UNIT): synthesis"
	@rm -rf $(PNR_WORK)
	@$(MAKE) --no-print-directory synth BUILD=$(PNR_BUILD) SYNTH_TOP=$(PNR_UNIT)
	@mkdir -p $(PNR_RESULTS)
	@cp $(BUILD_DIR)/synth/$(PNR_BUILD)/$(PNR_UNIT)/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/fsy.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: $(PNR_UNIT): layout in $(PNR_WORK)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_WORK) PNR_UNIT=$(PNR_UNIT) \
		PNR_BUILD=$(PNR_BUILD) PNR_NETLIST=$(PNR_RESULTS)/1_2_yosys.v NUM_CORES=$(PNR_CORES) \
		$(PNR_FLOW_TOOL) \
		-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish \
		> $(PNR_WORK)/flow.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); echo $$seconds > $(PNR_WORK)/flow.seconds; \
	echo "pnr: $(PNR_UNIT): layout flow ended with exit $$rc after $$seconds s"; \
	test $$rc -eq 0 || { tail -n 20 $(PNR_WORK)/flow.log; exit 1; }
ifeq ($(filter $(PNR_UNIT),$(PNR_PROVED_APART)),)
	@echo "pnr: $(PNR_UNIT): equivalence of the routed netlist"
	@$(MAKE) --no-print-directory equiv BUILD=$(PNR_BUILD) SYNTH_TOP=$(PNR_UNIT) \
		EQUIV_NETLIST=$(PNR_RESULTS)/6_final.v; echo $$? > $(PNR_WORK)/equiv.rc
else
	@echo "pnr: $(PNR_UNIT): routed netlist not proved, see make equiv-units"
endif

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/test $(BUILD_DIR)/mutants \
		$(BUILD_DIR)/coverage $(BUILD_DIR)/formal

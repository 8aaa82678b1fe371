# Fulton-DSP build, test and sign-off targets
SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR := /tmp

BUILD ?= build

# Compiles, simulations and mutant runs at once: one per core, and no more
# than fit in the free memory at about 1.5 GB each
ifndef JOBS
JOBS := $(shell awk -v cores=$$(nproc) '/^MemAvailable:/ {jobs = int($$2 / 1572864); \
  print (jobs < 1 ? 1 : (jobs > cores ? cores : jobs))}' /proc/meminfo)
endif
export JOBS

# Verilator's C++ objects are cached here, shared with the mutant copies
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_DIR

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/fd_slice.f
CHECKERS_F := rtl/checkers.f
UNITS := ctrl frontend cdc timing equalizer freq framesync carrier demapper perfmon

# Units whose deliberate test bugs are all killed or proved equivalent
MUTANT_UNITS ?= ctrl frontend cdc timing equalizer freq framesync demapper carrier

# SymbiYosys proofs, one per file in dv/formal. A proof that fails, errors or
# ends undecided fails the target, and so does one past its time limit. Each
# run prints its CPU seconds.
FORMAL_PROOFS := ctrl capture repacker repacker_count demapper frame_mask eq_short eq_long
FORMAL_TIME_LIMIT ?= 900
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

formal-%:
	@mkdir -p $(BUILD)/formal
	cd dv/formal && /usr/bin/time -o $(abspath $(BUILD))/formal/$*.time \
	  -f "formal: $* took %U s user and %S s system CPU time" \
	  timeout $(FORMAL_TIME_LIMIT) sby -f -d $(abspath $(BUILD))/formal/$* $*.sby \
	  > $(abspath $(BUILD))/formal/$*.log 2>&1 \
	  || { tail -n 20 $(abspath $(BUILD))/formal/$*.log; echo "formal: $* failed"; exit 1; }
	@grep -E 'DONE \(PASS' $(BUILD)/formal/$*.log
	@cat $(BUILD)/formal/$*.time

.PHONY: formal pnr gates all lint lint-128 lint-16 lint-8 elab elab-16 elab-8 elab-128 test test-all mutants clean

all: lint test elab

# Verilator -Wall and slang on the shipped build sizes. LANES = 16 is the
# simulation size, which every test build reads again.
lint: lint-128 lint-8
	@echo "lint: passed at LANES = 128 and 8"

lint-128 lint-16 lint-8: lint-%: lint-verilator-% lint-slang-%
	@echo "lint: LANES=$* clean"

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall +define+FD_LANES=$* -f $(RTL_F) -f $(CHECKERS_F) --top-module fd_slice

lint-slang-%:
	$(SLANG) -q -DFD_LANES=$* -f $(RTL_F) -f $(CHECKERS_F) --top fd_slice

# Yosys reads the slice and rejects latches, loops, undriven and multiply
# driven nets. At LANES = 128 the flattened slice does not fit in memory, so
# each unit is read on its own there.
elab: elab-16 elab-8 elab-128
	@echo "elab: passed at LANES = 16 and 8 (whole slice) and 128 (unit by unit)"

elab-16 elab-8: elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/slice_$*.log -c syn/elab.tcl -- $* $(RTL_F) fd_slice
	@echo "elab: LANES=$* clean"

elab-128:
	@mkdir -p $(BUILD)/elab
	@for unit in $(UNITS); do \
	  printf -- "-f rtl/fd_common.f\n-f rtl/fd_%s.f\n" $$unit > $(BUILD)/elab/$$unit.f; \
	  $(YOSYS) -q -l $(BUILD)/elab/$${unit}_128.log -c syn/elab.tcl -- 128 $(BUILD)/elab/$$unit.f fd_$$unit; \
	  echo "elab: fd_$$unit at LANES=128 clean"; \
	done

# Unit and top-level tests listed in dv/tests.txt. CI simulates at
# LANES = 16 only, so it builds one top-level testbench, and leaves out the
# long tests below. The layout size stays in CI through lint-8 and elab-8.
# test-all runs every test at both sizes. The test plan gives the reason for
# each test left out.
TEST_SIZES := 16
TEST_ALL_ONLY := top_search top_search_meet top_search_16qam top_acq_los top_acq_noise top_acq_freq_high \
  top_acq_freq_low top_acq_cd_high top_acq_cd_low top_acq_cd_low_5 top_acq_swap top_acq_dgd_half top_acq_ppm_plus \
  top_acq_ppm_minus top_repacker_pilot top_reconfig top_capture_full \
  top_perfmon_saturation top_acq_soft_reset_scan top_acq_soft_reset_search top_acq_soft_reset_frame \
  top_acq_pin_reset_scan top_acq_pin_reset_search top_acq_pin_reset_frame top_e2e_reload_meet_same \
  top_e2e_reload_meet_after top_acq_los_scan_8 top_acq_los_search_8 top_acq_los_locked_8 \
  top_acq_los_locked_search_8 \
  carrier_16_slip_ml_s[0-9]+ \
  top_acq_blind_high top_acq_blind_low top_blind_drift top_reconfig_blind top_e2e_64qam_rde \
  top_centre_reset top_centre_late top_e2e_ppm_plus top_e2e_ppm_minus top_e2e_rotation top_e2e_rotation_dgd_half
CI_EXCLUDE := ^($(subst $(eval) ,|,$(strip $(TEST_ALL_ONLY))))$$
test:
	+SIZES='$(TEST_SIZES)' EXCLUDE='$(CI_EXCLUDE)' scripts/run_tests.sh $(BUILD)

test-all:
	+scripts/run_tests.sh $(BUILD)

# Line, branch and cover-point coverage of the RTL over the tests of make
# test, read from the data files that those instrumented runs leave behind.
# The target clears the data of earlier runs first.
# Units below 90% that the known issues list are named here and reported
# without failing.
COVERAGE_KNOWN ?=
COVERAGE_KNOWN_POINTS ?= c_restart_on_loss
.PHONY: coverage coverage-report
coverage:
	rm -rf $(BUILD)/coverage
	$(MAKE) test
	$(MAKE) coverage-report

coverage-report:
	python3 scripts/coverage_report.py $(BUILD) --known "$(COVERAGE_KNOWN)" \
	  --known-points "$(COVERAGE_KNOWN_POINTS)"

# Deliberate test bugs, each on a copy of the tree
mutants:
	+python3 scripts/mutants.py run --units "$(MUTANT_UNITS)" --build $(BUILD)/mutants

# Accuracy and slip targets with the C model at LANES = 128 (outside CI).
# NumPy and SciPy come from the interpreter when it has them (the
# distribution's python3-numpy and python3-scipy will do), and otherwise from
# PyPI into the build folder, which needs neither HOME nor a system install.
TARGETS_PYTHONPATH = $(abspath $(BUILD))/targets/python$${PYTHONPATH:+:$$PYTHONPATH}
.PHONY: targets
targets:
	@mkdir -p $(BUILD)/targets
	PYTHONPATH=$(TARGETS_PYTHONPATH) python3 -c 'import numpy, scipy' 2>/dev/null || \
	  python3 -m pip install --quiet --no-cache-dir --disable-pip-version-check \
	  --target $(BUILD)/targets/python numpy scipy
	gcc -std=c11 -O2 -Wall -Wextra -I"$$(verilator --getenv VERILATOR_ROOT)/include/vltstd" \
	  -Idv/model -Idv/channel dv/targets/fd_targets.c dv/model/*.c dv/channel/*.c -lm \
	  -o $(BUILD)/targets/fd_targets
	PYTHONPATH=$(TARGETS_PYTHONPATH) python3 dv/targets/run_targets.py --driver $(BUILD)/targets/fd_targets --work $(BUILD)/targets \
	  --jobs $(JOBS)

# Layout at LANES = 8 (outside CI). Each run is UNIT:MODULE with optional
# parameter overrides (UNIT:MODULE:NAME=VALUE,...), and PNR_JOBS runs go at
# once on PNR_CORES cores each, as many as the cores and about 8 GB each of
# the free memory allow.
# A unit under 40,000 cells is laid out whole, a larger one by its lane-level
# modules. The table script fails on a missing or unreadable report, on a run
# that misses sign-off and on every module of PNR_UNLAID, and the target also
# fails when a run's flow fails.
# Smallest first, by the cells of scripts/pnr_cells.sh at LANES = 8. Control
# (7,626) and the performance monitor (32,571 with its macros) go whole.
# The other units are far past 40,000 cells, so their lane and sample
# modules go one by one. The compensator's 32-point FFTs (147,395 cells
# each) go by stage, with the stage and direction as parameters (stages 2
# to 4: 33,699, 8,275 and 8,307 cells). Stages 0 and 1 (51,121 and 45,993)
# go by butterfly, and the twiddle of 3/32 of a turn stands for every
# butterfly whose twiddle has two non-trivial parts. The pieces outside the
# lane modules follow, smallest first: the equalizer's tap and sum modules,
# its queues and configuration, and the loops, sums, delays and trees of the
# other units. The front end's power sums (42,437 cells per polarization)
# are over the limit until they are split by product, so they are listed as
# unlaid.
PNR_RUNS ?= fd_frontend:fd_fe_deskew_tap fd_cdc:fd_fft_butterfly:TWIDDLE_RE=13623,TWIDDLE_IM=-9102 \
  fd_cdc:fd_fft_butterfly:TWIDDLE_RE=13623,TWIDDLE_IM=9102,SHIFT=0 fd_frontend:fd_fe_correct_sample \
  fd_freq:fd_freq_search_path fd_equalizer:fd_eq_error fd_ctrl:fd_ctrl \
  fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=3 fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=3,INVERSE=1,SHIFT=0 \
  fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=4 fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=4,INVERSE=1,SHIFT=0 \
  fd_freq:fd_freq_lane fd_demapper:fd_demapper_lane fd_cdc:fd_cdc_bin fd_carrier:fd_carrier_lane \
  fd_carrier:fd_carrier_search_lane fd_timing:fd_tr_farrow_output fd_carrier:fd_carrier_back_records \
  fd_framesync:fd_framesync_offset fd_carrier:fd_carrier_output_lane fd_cdc:fd_cdc_scan_path \
  fd_cdc:fd_cdc_tone_bin fd_equalizer:fd_eq_guard_lane fd_perfmon:fd_perfmon \
  fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=2 fd_cdc:fd_fft_stage:FFT_SIZE=32,STAGE=2,INVERSE=1,SHIFT=0 \
  fd_timing:fd_cfg_copy:WIDTH=23 fd_frontend:fd_cfg_copy:WIDTH=75 fd_equalizer:fd_eq_config \
  fd_framesync:fd_framesync_flywheel fd_freq:fd_freq_feedback fd_cdc:fd_cdc_overlap \
  fd_cdc:fd_cdc_output fd_cdc:fd_ram_1r1w:DEPTH=64,WIDTH=12 fd_cdc:fd_ram_1r1w:DEPTH=64,WIDTH=14 \
  fd_framesync:fd_framesync_window fd_frontend:fd_fe_offset_sums fd_equalizer:fd_eq_gradient_sum \
  fd_frontend:fd_fe_loop_state fd_equalizer:fd_eq_gradient_tap fd_cdc:fd_cdc_coeff_gen:FFT_SIZE=32 \
  fd_freq:fd_freq_nco fd_timing:fd_tr_input_delay:STAGES=8,HISTORY=6 fd_demapper:fd_demapper_scale \
  fd_equalizer:fd_eq_queues fd_demapper:fd_demapper_noise fd_equalizer:fd_eq_lane_sum \
  fd_demapper:fd_demapper_align fd_frontend:fd_ram_1r1w:WIDTH=250,DEPTH=16 \
  fd_cdc:fd_adder_tree:COLUMNS=8,IN_W=32,N=16 fd_equalizer:fd_eq_lane_tap \
  fd_timing:fd_tr_loop:GAIN_SCALE=4 fd_frontend:fd_fe_input_power:PAD=4 \
  fd_timing:fd_tr_tone:AVERAGE_SHIFT=4 fd_cdc:fd_cdc_scan_score fd_demapper:fd_demapper_output \
  fd_timing:fd_tr_repacker
PNR_UNLAID ?= fd_frontend:fd_fe_power_sums
PNR_CORES ?= 2
PNR_JOBS ?= $(shell awk -v cores=$$(nproc) -v per=$(PNR_CORES) '/^MemAvailable:/ {jobs = int($$2 / 8388608); \
  if (jobs > int(cores / per)) jobs = int(cores / per); print (jobs < 1 ? 1 : jobs)}' /proc/meminfo)
.PHONY: pnr
pnr:
	@mkdir -p $(BUILD)/pnr
	@runs=0; printf '%s\n' $(PNR_RUNS) | PNR_CORES=$(PNR_CORES) xargs -P $(PNR_JOBS) -I{} bash -c \
	  'IFS=: read -r unit module params <<<"$$1"; nice -n 5 scripts/pnr_unit.sh $$unit $$module $(BUILD)/pnr $${params//,/ }' _ {} \
	  || runs=$$?; \
	python3 scripts/pnr_report.py $(BUILD)/pnr $(PNR_RUNS) --unlaid $(PNR_UNLAID) | tee $(BUILD)/pnr/report.md; \
	if ((runs)); then echo "pnr: a layout flow failed"; exit 1; fi

# Gate-level tests at LANES = 8 (outside CI): the hierarchical netlist leaves
# reset in Icarus with every control output known, and runs one top-level
# test against the model in Verilator
GATES_TEST ?= end_to_end
gates:
	scripts/gates.sh $(BUILD)/gates $(GATES_TEST)

# Synthesis and timing at LANES = 128 for ASAP7, module by module (outside
# CI). Fails on a module without a timed result or with negative slack.
SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_JOBS ?= 3
# Extra driver options, for example --memory 2.5 --big-memory 5.5 --resume
SYNTH_FLAGS ?=
# Build folders of later runs (--top or --only) whose results replace the
# full run's rows in the report
SYNTH_RERUNS ?=
.PHONY: synth
synth:
	python3 scripts/synth_modules.py --lanes 128 --build $(SYNTH_BUILD) --jobs $(SYNTH_JOBS) \
	  $(SYNTH_FLAGS)
	python3 scripts/synth_report.py $(SYNTH_BUILD) $(SYNTH_RERUNS) --output $(SYNTH_BUILD)/report.md \
	  --failing $(SYNTH_BUILD)/failing.md

clean:
	rm -rf $(BUILD)

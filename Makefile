PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     ?= build
export TMPDIR := /tmp

TOP_F      := rtl/bgm_top.f
TOP_SRCS    = $(shell cat $(TOP_F))
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_CASES   = $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
KNOWN       = $(shell grep -v '^\#' dv/known_issues.txt | cut -d' ' -f1)

VFLAGS = --binary --timing --assert -j 0 -Wall -Wno-fatal \
         --x-assign unique --x-initial unique -Irtl

# Unit benches are compiled at -O1. At the default -Os gcc spends minutes on the long initial blocks
# of some benches (replay 495 s of CPU at -Os, 162 s at -O1), while the runs are no slower at -O1.
UNIT_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

# COMPILER CACHE
# Every bench compiles the same Verilator runtime, and the mutants of one unit compile mostly the
# same model, so ccache is used where it is installed. The cache stays in the build folder of the
# tree that started the run, and the mutant copies inherit it.
CCACHE := $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: all ci lint elab test docs mutants setup clean

all: lint elab test

# CONTINUOUS INTEGRATION
# The quick checks run first and the mutants last. In between, the suite runs once on the coverage
# builds for test and coverage alike, and the formal proofs run beside it at normal priority, with
# the suite niced. Each proof is one long job, so alone the proofs would leave most cores idle, and
# the priority keeps them clear of their time-out while the suite fills the rest.
ci:
	@$(MAKE) --no-print-directory lint elab docs
	@mkdir -p $(BUILD)/ci
	@start=$$(date +%s); \
	{ $(MAKE) --no-print-directory formal > $(BUILD)/ci/formal.log 2>&1; \
	  echo "$$? $$(( $$(date +%s) - start ))" > $(BUILD)/ci/formal.rc; } & \
	nice -n 5 $(MAKE) --no-print-directory -k SUITE_COV=1 test coverage; status=$$?; \
	echo "ci: test and coverage took $$(( $$(date +%s) - start )) s"; \
	wait; cat $(BUILD)/ci/formal.log; set -- $$(cat $(BUILD)/ci/formal.rc 2>/dev/null || echo 1 0); \
	echo "ci: formal took $$2 s"; \
	[ $$status -eq 0 ] && [ $$1 -eq 0 ]
	@start=$$(date +%s); $(MAKE) --no-print-directory mutants; status=$$?; \
	echo "ci: mutants took $$(( $$(date +%s) - start )) s"; exit $$status

setup:
	$(PYTHON) -m pip install --quiet scipy numpy docutils

# LINT
# Waivers live next to the code they cover, each with its reason.
lint:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(TOP_F) --top-module bgm_top
	$(VERILATOR) --lint-only -Wall -Irtl -DBGM_ASAP7 -f $(TOP_F) syn/fakeram_stubs.sv --top-module bgm_top
	$(SLANG) -q -f $(TOP_F) --top bgm_top
	$(SLANG) -q -DBGM_ASAP7 -f $(TOP_F) syn/fakeram_stubs.sv --top bgm_top

# DOCUMENTS
# Every reStructuredText file must parse without a warning.
docs:
	$(PYTHON) -c "import sys, docutils.core; \
	  [docutils.core.publish_doctree(open(f).read(), source_path=f, \
	   settings_overrides={'halt_level': 2, 'report_level': 2}) for f in sys.argv[1:]]" \
	  doc/*.rst syn/README.rst
	@echo "docs: every document parses"

# ESTIMATOR MARGIN
# Peak-to-mean with signal and on noise alone over 16 seeds, from the estimator's bit-true model.
model-margin:
	$(PYTHON) dv/unit/estimator/margin.py 11

# MUTANTS
# Deliberate test bugs from dv/mutants/table.tsv, each applied to a copy under $(BUILD)/mutants.
mutants:
	$(PYTHON) dv/mutants/run.py

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p "read_slang -D SYNTHESIS $(TOP_SRCS) --top bgm_top; \
	  hierarchy -check -top bgm_top; proc; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	  select -assert-none t:\$$div t:\$$mod t:\$$divfloor t:\$$modfloor; \
	  check -assert"
	@echo "elab: no latch, no divider, no combinational loop, no undriven or multiply driven net"

# UNIT TESTS
# A unit test lives in dv/unit/<name>/: files.f lists its sources, tb_<name>.sv is the
# bench, and an optional gen.py writes stimulus and expected data into the build folder.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$*; fi
	$(VERILATOR) $(VFLAGS) $(UNIT_OPT) -Mdir $(BUILD)/unit/$*/obj --top-module tb_$* \
	  -f dv/unit/$*/files.f -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 || \
	  (tail -40 $(BUILD)/unit/$*/build.log; exit 1)
	cd $(BUILD)/unit/$* && ./obj/Vtb_$* +verilator+rand+reset+2 +dir=. > run.log 2>&1; \
	  status=$$?; tail -5 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

# TEST SUITE
# Every unit test and top-level case runs, $(JOBS) at a time. A failure of a test listed in
# dv/known_issues.txt is reported but does not fail the suite; a listed test that passes is reported
# too, so that its entry can be removed. With SUITE_COV=1 each test runs on its coverage build in
# $(BUILD)/coverage, and make coverage merges the data that the runs leave there.
SUITE = $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_CASES)) \
        $(addprefix top-random-,$(RANDOM_SEEDS))
SUITE_COV   ?= 0
SUITE_PREFIX = $(if $(filter 1,$(SUITE_COV)),cov-)
SUITE_BENCH  = $(if $(filter 1,$(SUITE_COV)),$(COV_TOP_BIN),$(TOP_TB))

# The unit tests go first, beside the bench build that the top-level cases wait for. The cases follow
# longest first, so that short ones fill the tail. A case counts by its length. A random seed's length
# is drawn in the bench, so each counts as 15 ms, because seeds 1 to 8 drew 11 to 24 ms, and they all
# come before the directed cases, which are 2 to 6.3 ms long.
SUITE_ORDER = $(shell $(PYTHON) -c "import json, sys; \
  top = {'top-' + n: json.load(open(f'dv/tests/cases/{n}.json')).get('duration_us', 0) for n in sys.argv[1].split()}; \
  top.update({'top-random-' + n: 15000 for n in sys.argv[2].split()}); \
  print(*sorted(top, key=lambda n: -top[n]))" "$(TOP_CASES)" "$(RANDOM_SEEDS)")

.PHONY: suite-run

test: suite-run
	@pass=0; fail=0; known=0; \
	for t in $(SUITE); do \
	  rc=$$(cat $(BUILD)/suite/$$t.rc 2>/dev/null || echo 1); \
	  listed=$$(echo " $(KNOWN) " | grep -c " $$t " || true); \
	  if [ "$$rc" = 0 ]; then \
	    echo "PASS $$t"; pass=$$((pass+1)); \
	    [ $$listed -eq 0 ] || echo "  listed as a known issue but passed"; \
	  elif [ $$listed -ne 0 ]; then \
	    echo "KNOWN $$t (dv/known_issues.txt)"; known=$$((known+1)); \
	  else \
	    echo "FAIL $$t"; tail -15 $(BUILD)/suite/$$t.log | sed 's/^/  /'; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "known issues failing: $$known"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# A top-level case waits for the bench, which builds in the background, and is skipped (and fails)
# when the bench does not build. The verdict is left in $(BUILD)/suite/<test>.rc.
suite-run:
	@rm -rf $(BUILD)/suite; mkdir -p $(BUILD)/suite
	@if [ "$(SUITE_COV)" = 1 ]; then \
	  find $(COV_DIR) -name coverage.dat -delete 2> /dev/null; echo coverage > $(BUILD)/suite/build; \
	else echo plain > $(BUILD)/suite/build; fi
	@{ $(MAKE) --no-print-directory $(SUITE_BENCH) > $(BUILD)/suite/top-build.log 2>&1; \
	   echo $$? > $(BUILD)/suite/top-build.rc; } & \
	printf '%s\n' $(addprefix unit-,$(UNIT_TESTS)) $(SUITE_ORDER) | xargs -P $(JOBS) -I{} sh -c \
	  'case {} in top-*) \
	     while [ ! -f $(BUILD)/suite/top-build.rc ]; do sleep 2; done; \
	     [ "$$(cat $(BUILD)/suite/top-build.rc)" = 0 ] || exit 0 ;; \
	   esac; \
	   $(MAKE) --no-print-directory SUITE_RUN=1 $(SUITE_PREFIX){} > $(BUILD)/suite/{}.log 2>&1; \
	   echo $$? > $(BUILD)/suite/{}.rc'; \
	wait
	@[ "$$(cat $(BUILD)/suite/top-build.rc)" = 0 ] || \
	  { tail -20 $(BUILD)/suite/top-build.log; echo "top-level bench does not build"; exit 1; }

clean:
	rm -rf $(BUILD)

# Further targets (formal, coverage, synthesis) live in their own fragments.
include $(sort $(wildcard mk/*.mk))

# TOP-LEVEL TESTBENCH
# top-<case> writes dv/tests/cases/<case>.json into $(BUILD)/top/<case>/ with the reference model
# and runs the class-based bench on it. The Verilator model is built once in $(BUILD)/top/obj, with
# -O2 on the generated C++, which runs the top about 30 % faster than the default -Os.
# The SLP vectorizer that gcc 12 runs at -O2 is turned off, because on some layouts of the model
# it merges neighbouring register copies into an aligned 16-byte load at an offset that is not
# aligned, and the model crashes as soon as it runs.
TOP_TB_F   := dv/tb/files.f
TOP_TB     := $(BUILD)/top/obj/Vtb_bgm_top
TOP_RUN     = ../obj/Vtb_bgm_top +verilator+rand+reset+2 +case=.
TOP_OPT    := -MAKEFLAGS "OPT_FAST=-O2" -CFLAGS -fno-tree-slp-vectorize
JOBS       ?= $(shell nproc)

.PHONY: top-all top-random top-relock-missed top-targets top-acq top-falselock top-ber top-jitter top-recovery top-margins \
        top-onset-probe model-yardstick

$(TOP_TB): $(TOP_F) $(TOP_SRCS) $(TOP_TB_F) $(filter %.sv,$(shell cat $(TOP_TB_F))) $(wildcard dv/tb/*.sv)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(VFLAGS) $(TOP_OPT) -Mdir $(BUILD)/top/obj --top-module tb_bgm_top \
	  -f $(TOP_F) -f $(TOP_TB_F) -o Vtb_bgm_top > $(BUILD)/top/build.log 2>&1 || \
	  (tail -40 $(BUILD)/top/build.log; exit 1)

# Inside the suite the bench is built once beforehand, so a case only orders after it and never
# rebuilds it while other cases run.
TOP_DEP = $(if $(SUITE_RUN),| $(TOP_TB),$(TOP_TB))

# A case that sets tim_lock_band is also judged on its strobe record after the bench: the strobe error
# at the first timing lock must lie in the settled band of the timing section. With delivered_band,
# every bit delivered without a flag must have been read inside that band.
TIM_BAND = if grep -q '"tim_lock_band": *true' dv/tests/cases/$(1).json; then \
  $(PYTHON) dv/model/targets.py band dv/tests/cases/$(1).json $(2) || exit 1; fi; \
  if grep -q '"delivered_band": *true' dv/tests/cases/$(1).json; then \
  $(PYTHON) dv/model/targets.py delivered dv/tests/cases/$(1).json $(2); fi

top-%: $(TOP_DEP)
	$(PYTHON) dv/model/case.py dv/tests/cases/$*.json $(BUILD)/top/$*
	cd $(BUILD)/top/$* && $(TOP_RUN) > run.log 2>&1; \
	  status=$$?; tail -8 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]
	@$(call TIM_BAND,$*,$(BUILD)/top/$*)

# Every default case, $(JOBS) at a time. The cases run the built model directly rather than through
# top-<case>, so that parallel jobs never rebuild it side by side.
top-all: $(TOP_TB)
	@printf '%s\n' $(TOP_CASES) | xargs -P $(JOBS) -I{} sh -c \
	  '$(PYTHON) dv/model/case.py dv/tests/cases/{}.json $(BUILD)/top/{} > $(BUILD)/top-{}.log 2>&1 && \
	   cd $(BUILD)/top/{} && { $(TOP_RUN) > run.log 2>&1; grep -q "TEST PASSED" run.log; } && \
	   echo "PASS top-{}" || echo "FAIL top-{}"'

# RELOCK SELF-CHECK
# dropout_markers_1m relocks only on the clear MISSED bit of frame 9, whose trailing marker follows the
# first dropout. The case must fail on that relock, and on nothing else, when the bench reads every
# frame as MISSED (+relock_missed), and fail on it as well when the model corrupts that marker.
top-relock-missed: $(TOP_DEP)
	$(PYTHON) dv/model/case.py dv/tests/cases/dropout_markers_1m.json $(BUILD)/top/relock-missed
	cd $(BUILD)/top/relock-missed && $(TOP_RUN) +relock_missed > run.log 2>&1; \
	  grep "^ERROR" run.log; [ "$$(grep -c '^ERROR' run.log)" -eq 1 ] && \
	  grep -q "^ERROR: no TRACK with all locks on a marker found after" run.log
	$(PYTHON) dv/model/case.py dv/tests/selfcheck/dropout_bad_marker_1m.json $(BUILD)/top/relock-bad-marker
	cd $(BUILD)/top/relock-bad-marker && $(TOP_RUN) > run.log 2>&1; \
	  grep "^ERROR" run.log; grep -q "^ERROR: no TRACK with all locks on a marker found after" run.log

# RANDOM SCENARIOS
# top-random-<seed> draws a scenario in the bench from the seed, renders it with the model and runs
# it, again in the bench. top-random runs seeds 1 to $(SEEDS), $(JOBS) at a time, outside the suite.
SEEDS ?= 16
RANDOM_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12

top-random-%: $(TOP_DEP)
	@rm -rf $(BUILD)/top/random-$*; mkdir -p $(BUILD)/top/random-$*
	cd $(BUILD)/top/random-$* && ../obj/Vtb_bgm_top +draw=$* +scenario=scenario.json > draw.log 2>&1; \
	  status=$$?; cat draw.log; grep -q "written to" draw.log && [ $$status -eq 0 ]
	$(PYTHON) dv/model/case.py $(BUILD)/top/random-$*/scenario.json $(BUILD)/top/random-$*
	cd $(BUILD)/top/random-$* && $(TOP_RUN) > run.log 2>&1; \
	  status=$$?; tail -8 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

top-random: $(TOP_TB)
	@seq 1 $(SEEDS) | xargs -P $(JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory SUITE_RUN=1 top-random-{} > $(BUILD)/top/random-{}.log 2>&1 && \
	   echo "PASS top-random-{}" || echo "FAIL top-random-{}"'

# MEASURED TARGETS
# Seeded case sets outside the default suite. Each writes its cases, runs them $(JOBS) at a time
# and judges the logs (BER against the float model, acquisition 15 of 16, no false lock 16 of 16,
# phase-error variance against the MCRB, recovery from a dropout on every seed).
model-yardstick: $(BUILD)/model/yardstick.json

$(BUILD)/model/yardstick.json: $(wildcard dv/model/*.py)
	$(PYTHON) dv/model/yardstick.py $(BUILD)/model

top-targets: top-acq top-falselock top-jitter top-ber top-recovery

# ACQ_SEEDS picks the seed set of top-acq. Set 0 is the reference set, and every other set draws all
# of its links and onsets apart from it, into a folder of its own. Each run leaves its exit status
# beside its log, so that the judge can tell a finished run from one that was cut short.
ACQ_SEEDS  ?= 0
TARGET_SET  = $(if $(filter top-acq,$@),$(ACQ_SEEDS),0)
TARGET_DIR  = $(BUILD)/top/$@$(if $(filter-out 0,$(TARGET_SET)),-set$(TARGET_SET))

top-ber: $(BUILD)/model/yardstick.json
top-acq top-falselock top-ber top-jitter top-recovery: $(TOP_TB)
	rm -rf $(TARGET_DIR)
	$(PYTHON) dv/model/targets.py write $(@:top-%=%) $(TARGET_DIR) $(TARGET_SET)
	@ls -d $(TARGET_DIR)/*/ | xargs -P $(JOBS) -I{} sh -c \
	  'cd {} && ../../obj/Vtb_bgm_top +verilator+rand+reset+2 +case=. \
	  $(if $(filter top-jitter,$@),+phase_dump=phase.bin) > run.log 2>&1; echo $$? > run.rc'
	$(PYTHON) dv/model/targets.py judge $(@:top-%=%) $(TARGET_DIR) $(TARGET_SET)

# The two 1 Mbps cases whose verdict moved with one step of the DC corner, each on 8 further
# seeds. Every run must pass.
MARGIN_CASES := loop_late_onset_1m corner_quarter_rate_1m
MARGIN_SEEDS ?= 8

top-margins: $(TOP_TB)
	rm -rf $(BUILD)/top/$@
	$(PYTHON) dv/tests/seeded.py write $(BUILD)/top/$@ $(MARGIN_SEEDS) $(MARGIN_CASES)
	@ls -d $(BUILD)/top/$@/*/ | xargs -P $(JOBS) -I{} sh -c \
	  'cd {} && ../../obj/Vtb_bgm_top +verilator+rand+reset+2 +case=. > run.log 2>&1; true'
	$(PYTHON) dv/tests/seeded.py judge $(BUILD)/top/$@ $(MARGIN_SEEDS) $(MARGIN_CASES)

# The signal onset at 1, 2 and 4 Mbps at 0 to 450 bits before the first complete frame's marker, with
# both frame lengths, both Eb/N0 ends and both estimate sizes. ONSET_SET=edge runs instead 4 Mbps at
# 5 dB with 1,024-bit frames and markers close to the onset, into a folder of its own. Every run must
# pass, and the judge writes the first delivered frame, the frames lost and how they were reported,
# and the state times into table.txt.
ONSET_SET  ?= sweep
ONSET_DIR   = $(BUILD)/top/$@$(if $(filter-out sweep,$(ONSET_SET)),-$(ONSET_SET))

top-onset-probe: $(TOP_TB)
	rm -rf $(ONSET_DIR)
	$(PYTHON) dv/tests/onset_probe.py write $(ONSET_DIR) $(ONSET_SET) $(JOBS)
	@ls -d $(ONSET_DIR)/*/ | xargs -P $(JOBS) -I{} sh -c \
	  'cd {} && ../../obj/Vtb_bgm_top +verilator+rand+reset+2 +case=. > run.log 2>&1; echo $$? > run.rc'
	$(PYTHON) dv/tests/onset_probe.py judge $(ONSET_DIR) $(ONSET_SET)

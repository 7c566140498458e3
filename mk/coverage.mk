# COVERAGE
# make coverage runs the test suite with SUITE_COV=1, so every unit test, top-level case and random
# seed runs on a build with line, branch and user coverage in $(BUILD)/coverage. make ci runs that suite
# once for both targets: test judges the runs and coverage merges their data. The report covers rtl/
# with the exclusions of dv/coverage/exclusions.txt, and every cover point of the bench must be hit.
# A failing unit test fails the target, and so does a test that leaves no data file. A failing
# top-level case does not, because the test target judges the cases, but its data is still merged.
COV_DIR     = $(BUILD)/coverage
COV_MIN    ?= 90
COV_VFLAGS  = $(VFLAGS) $(UNIT_OPT) --coverage-line --coverage-user -j 2
COV_TB_F    = dv/tb/files.f
COV_TOP_BIN = $(COV_DIR)/top/obj/Vtb_bgm_top
COV_MAIN    = dv/coverage/cov_main.cpp

.PHONY: coverage

# The suite is a prerequisite, so that within make ci it runs once for test and coverage alike.
coverage: export SUITE_COV = 1
coverage: suite-run
	@[ "$$(cat $(BUILD)/suite/build 2>/dev/null)" = coverage ] || \
	  { echo "coverage FAIL: the suite in $(BUILD)/suite did not run on the coverage builds"; exit 1; }
	@rm -f $(COV_DIR)/runs.txt $(COV_DIR)/merged.dat $(COV_DIR)/merged.rc
	@for t in $(SUITE); do \
	  case $$t in \
	    unit-*) data=$(COV_DIR)/unit/$${t#unit-}/coverage.dat ;; \
	    *) data=$(COV_DIR)/top/$${t#top-}/coverage.dat ;; \
	  esac; \
	  rc=$$(cat $(BUILD)/suite/$$t.rc 2>/dev/null || echo 1); \
	  if [ ! -s $$data ]; then echo "NODATA $$t"; \
	  elif [ "$$rc" = 0 ]; then echo "PASS $$t"; \
	  else echo "FAIL $$t (coverage data kept)"; fi; \
	done > $(COV_DIR)/runs.txt
	@grep -v '^PASS' $(COV_DIR)/runs.txt || true
	@echo "per run"
# The per-run figures are worked out beside the merge, $(JOBS) at a time, and printed in path order.
	@{ verilator_coverage --write $(COV_DIR)/merged.dat $$(find $(COV_DIR) -name coverage.dat | sort); \
	   echo $$? > $(COV_DIR)/merged.rc; } & \
	find $(COV_DIR) -name coverage.dat | xargs -P $(JOBS) -I{} sh -c \
	  '$(PYTHON) dv/coverage/report.py {} --exclusions dv/coverage/exclusions.txt \
	     --label $$(basename $$(dirname {})) > $$(dirname {})/run-report.txt'; \
	status=$$?; \
	for data in $$(find $(COV_DIR) -name coverage.dat | sort); do \
	  cat $$(dirname $$data)/run-report.txt; \
	done; \
	wait; [ $$status -eq 0 ] && [ "$$(cat $(COV_DIR)/merged.rc)" = 0 ]
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --filelist $(TOP_F) --minimum $(COV_MIN) --unhit dv/coverage/unhit.txt \
	  --bench dv/tb/ > $(COV_DIR)/report.txt; \
	  status=$$?; \
	  cat $(COV_DIR)/report.txt; \
	  if grep -q -E '^(NODATA|FAIL unit-)' $(COV_DIR)/runs.txt; then \
	    echo "coverage FAIL: a unit test failed or a test left no data"; exit 1; \
	  fi; \
	  exit $$status

# UNIT RUNS
cov-unit-%:
	@mkdir -p $(COV_DIR)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(COV_DIR)/unit/$*; fi
	$(VERILATOR) $(COV_VFLAGS) -Mdir $(COV_DIR)/unit/$*/obj --top-module tb_$* \
	  -f dv/unit/$*/files.f -o Vtb_$* > $(COV_DIR)/unit/$*/build.log 2>&1 || \
	  (tail -40 $(COV_DIR)/unit/$*/build.log; exit 1)
	cd $(COV_DIR)/unit/$* && ./obj/Vtb_$* +verilator+rand+reset+2 +dir=. > run.log 2>&1; \
	  status=$$?; tail -5 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

# TOP-LEVEL RUNS
# The top is built with its own main, which also writes the coverage data when a run ends in
# $fatal or a failed assertion. The runs mirror top-<case> and top-random-<seed>.
$(COV_TOP_BIN): $(TOP_F) $(TOP_SRCS) $(COV_TB_F) $(COV_MAIN) $(filter %.sv,$(shell cat $(COV_TB_F) 2>/dev/null))
	@mkdir -p $(COV_DIR)/top
	$(VERILATOR) $(filter-out --binary,$(VFLAGS)) --cc --exe --build --timing $(TOP_OPT) \
	  --coverage-line --coverage-user -Mdir $(COV_DIR)/top/obj --top-module tb_bgm_top \
	  -f $(TOP_F) -f $(COV_TB_F) $(COV_MAIN) -o Vtb_bgm_top > $(COV_DIR)/top/build.log 2>&1 || \
	  (tail -40 $(COV_DIR)/top/build.log; exit 1)

COV_TOP_DEP = $(if $(SUITE_RUN),| $(COV_TOP_BIN),$(COV_TOP_BIN))

cov-top-%: $(COV_TOP_DEP)
	@rm -f $(COV_DIR)/top/$*/coverage.dat
	$(PYTHON) dv/model/case.py dv/tests/cases/$*.json $(COV_DIR)/top/$*
	cd $(COV_DIR)/top/$* && $(TOP_RUN) > run.log 2>&1; \
	  status=$$?; tail -8 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]
	@$(call TIM_BAND,$*,$(COV_DIR)/top/$*)

# The draw leaves a data file of its own, which the run must replace.
cov-top-random-%: $(COV_TOP_DEP)
	@rm -rf $(COV_DIR)/top/random-$*; mkdir -p $(COV_DIR)/top/random-$*
	cd $(COV_DIR)/top/random-$* && ../obj/Vtb_bgm_top +draw=$* +scenario=scenario.json > draw.log 2>&1; \
	  status=$$?; cat draw.log; grep -q "written to" draw.log && [ $$status -eq 0 ]
	@rm -f $(COV_DIR)/top/random-$*/coverage.dat
	$(PYTHON) dv/model/case.py $(COV_DIR)/top/random-$*/scenario.json $(COV_DIR)/top/random-$*
	cd $(COV_DIR)/top/random-$* && $(TOP_RUN) > run.log 2>&1; \
	  status=$$?; tail -8 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

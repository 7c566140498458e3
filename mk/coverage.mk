# COVERAGE
# Each unit test and every top-level case is rebuilt with line, branch and user coverage and run in
# $(BUILD)/coverage. The data files are merged and reported for rtl/, with the hit count of every
# cover point. A failing unit test fails the target. A failing top-level case does not, because the
# test target judges the cases, but its coverage data is still merged.
COV_DIR     = $(BUILD)/coverage
COV_UNITS  ?= $(UNIT_TESTS)
COV_TOP    ?= 1
COV_CASES  ?= $(TOP_CASES)
COV_MIN    ?= 90
COV_JOBS   ?= $(shell nproc)
COV_VFLAGS  = $(VFLAGS) --coverage-line --coverage-user -j 2
COV_TB_F    = dv/tb/files.f
COV_TOP_BIN = $(COV_DIR)/top/obj/Vtb_bgm_top
COV_MAIN    = dv/coverage/cov_main.cpp
COV_RUNS    = $(if $(filter 1,$(COV_TOP)),cov-top) $(addprefix cov-unit-,$(COV_UNITS))

.PHONY: coverage cov-top

coverage:
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@printf '%s\n' $(COV_RUNS) | xargs -P $(COV_JOBS) -I{} sh -c \
	  '$(MAKE) --no-print-directory {} > $(COV_DIR)/{}.log 2>&1 && echo "PASS {}" || echo "FAIL {}"' \
	  | tee $(COV_DIR)/runs.txt
	@if [ -f $(COV_DIR)/cov-top.log ]; then grep -E '^(PASS|FAIL|NODATA) top-' $(COV_DIR)/cov-top.log; fi
	@echo "per run"
	@for data in $$(find $(COV_DIR) -name coverage.dat | sort); do \
	  $(PYTHON) dv/coverage/report.py $$data --exclusions dv/coverage/exclusions.txt \
	    --label $$(basename $$(dirname $$data)); \
	done
	@verilator_coverage --write $(COV_DIR)/merged.dat $$(find $(COV_DIR) -name coverage.dat | sort)
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@$(PYTHON) dv/coverage/report.py $(COV_DIR)/merged.dat --exclusions dv/coverage/exclusions.txt \
	  --filelist $(TOP_F) --minimum $(COV_MIN) --unhit dv/coverage/unhit.txt \
	  $(if $(filter 1,$(COV_TOP)),--bench dv/tb/) > $(COV_DIR)/report.txt; \
	  status=$$?; \
	  cat $(COV_DIR)/report.txt; \
	  if grep -q '^FAIL' $(COV_DIR)/runs.txt; then echo "coverage FAIL: a run failed"; exit 1; fi; \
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
# $fatal or a failed assertion. A case that leaves no data file (a crash) is reported as NODATA.
$(COV_TOP_BIN): $(TOP_F) $(TOP_SRCS) $(COV_TB_F) $(COV_MAIN) $(filter %.sv,$(shell cat $(COV_TB_F) 2>/dev/null))
	@mkdir -p $(COV_DIR)/top
	$(VERILATOR) $(filter-out --binary,$(VFLAGS)) --cc --exe --build --timing $(TOP_OPT) \
	  --coverage-line --coverage-user -Mdir $(COV_DIR)/top/obj --top-module tb_bgm_top \
	  -f $(TOP_F) -f $(COV_TB_F) $(COV_MAIN) -o Vtb_bgm_top > $(COV_DIR)/top/build.log 2>&1 || \
	  (tail -40 $(COV_DIR)/top/build.log; exit 1)

cov-top: $(COV_TOP_BIN)
	@printf '%s\n' $(COV_CASES) | xargs -P $(COV_JOBS) -I{} sh -c \
	  '$(PYTHON) dv/model/case.py dv/tests/cases/{}.json $(COV_DIR)/top/{} > $(COV_DIR)/top/{}.gen.log 2>&1; \
	   cd $(COV_DIR)/top/{} && { ../obj/Vtb_bgm_top +verilator+rand+reset+2 +case=. > run.log 2>&1; true; }; \
	   if [ ! -s coverage.dat ]; then echo "NODATA top-{}"; \
	   elif grep -q "TEST PASSED" run.log; then echo "PASS top-{}"; \
	   else echo "FAIL top-{} (coverage data kept)"; fi'

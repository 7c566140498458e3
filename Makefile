PYTHON    ?= python3
VERILATOR ?= verilator
BUILD     ?= build
export TMPDIR ?= /tmp

VFLAGS = --binary --timing --assert -j 0 -Wall -Wno-fatal \
         --x-assign unique --x-initial unique -Irtl

.PHONY: all lint elab test setup clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet scipy

# UNIT TESTS
# A unit test lives in dv/unit/<name>/: files.f lists its sources, tb_<name>.sv is the
# bench, and an optional gen.py writes stimulus and expected data into the build folder.
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$*; fi
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/unit/$*/obj --top-module tb_$* \
	  -f dv/unit/$*/files.f -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 || \
	  (tail -40 $(BUILD)/unit/$*/build.log; exit 1)
	cd $(BUILD)/unit/$* && ./obj/Vtb_$* +verilator+rand+reset+2 +dir=. | tee run.log

clean:
	rm -rf $(BUILD)

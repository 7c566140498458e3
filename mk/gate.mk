# GATE-LEVEL CHECKS
# Both run on the netlist that make synth leaves in $(BUILD)/syn, with the platform's cell models
# and our own models of the fakeram macros. They run outside CI.
IVERILOG     ?= iverilog
VVP          ?= vvp
GATE_NETLIST ?= $(abspath $(BUILD))/syn/results/asap7/bgm_top/full/1_2_yosys.v
GATE_WORK    := $(abspath $(BUILD))/gate
GATE_CASE    ?= clean_90m_short
GATE_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LOGIC    = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v)
GATE_COMB     = $(foreach file,$(GATE_LOGIC),$(if $(findstring _SEQ_,$(file)),,$(file)))
GATE_ASSIGNS  = $(GATE_WORK)/netlist_assigns.v
GATE_PKGS     = $(filter rtl/%_pkg.sv,$(TOP_SRCS))
GATE_TB       = $(GATE_WORK)/obj/Vtb_bgm_gate
GATE_VFLAGS   = --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
                -Werror-MODDUP --x-assign unique --x-initial unique --timescale 1ps/1ps -Irtl -Idv/tb \
                --output-split-cfuncs 1000

.PHONY: gate-top gate-xreset gate-netlist

gate-netlist:
	@test -n "$(FLOW_HOME)" && test -d "$(GATE_CELLS)" || \
	  { echo "gate: no ASAP7 cell models under FLOW_HOME"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: no netlist at $(GATE_NETLIST), run make synth"; exit 1; }

# Verilator's time to inline the cell instances grows faster than their number, and the build of the
# full block did not finish in an hour, so the combinational cells are rewritten as assigns with the
# functions of the platform's models. An Icarus bench then drives every input combination of each
# rewritten cell type into both the model and the assign, and the netlist is used only when all of
# them agree.
$(GATE_ASSIGNS): $(GATE_NETLIST) dv/gate/cell_assigns.py | gate-netlist
	@mkdir -p $(GATE_WORK)
	$(PYTHON) dv/gate/cell_assigns.py $(GATE_NETLIST) $@.tmp $(GATE_WORK)/tb_bgm_cell_assigns.sv $(GATE_COMB)
	$(IVERILOG) -g2012 -o $(GATE_WORK)/cells.vvp -s tb_bgm_cell_assigns $(GATE_COMB) \
	  $(GATE_WORK)/tb_bgm_cell_assigns.sv > $(GATE_WORK)/cells.log 2>&1 || (tail -20 $(GATE_WORK)/cells.log; exit 1)
	$(VVP) -n $(GATE_WORK)/cells.vvp >> $(GATE_WORK)/cells.log 2>&1; status=$$?; \
	  tail -2 $(GATE_WORK)/cells.log; grep -q "CELLS PASSED" $(GATE_WORK)/cells.log && [ $$status -eq 0 ]
	mv $@.tmp $@

# Verilator does not read the UDP tables of the library flops, so the sequential cells come from
# the platform's dff.v and dv/gate/bgm_gate_flops.sv instead of the SEQ model file. Small model
# functions keep the C++ compile at -O1 short, since GCC slows down sharply on the long ones.
$(GATE_TB): $(GATE_ASSIGNS) dv/gate/tb_bgm_gate.sv dv/gate/bgm_gate_flops.sv \
            dv/gate/bgm_fakeram_models.sv $(wildcard dv/tb/*.sv)
	@mkdir -p $(GATE_WORK)
	$(VERILATOR) $(GATE_VFLAGS) -MAKEFLAGS "OPT_FAST=-O1" -Mdir $(GATE_WORK)/obj \
	  --top-module tb_bgm_gate -o Vtb_bgm_gate $(GATE_COMB) $(GATE_CELLS)/dff.v $(GATE_CELLS)/empty.v \
	  dv/gate/bgm_gate_flops.sv dv/gate/bgm_fakeram_models.sv $(GATE_ASSIGNS) \
	  $(GATE_PKGS) dv/tb/bgm_tb_if.sv dv/tb/bgm_tb_pkg.sv dv/gate/tb_bgm_gate.sv \
	  > $(GATE_WORK)/build.log 2>&1 || (tail -40 $(GATE_WORK)/build.log; exit 1)

# One short top-level case on the netlist, judged by the same bench code as the RTL cases
gate-top: $(GATE_TB)
	$(PYTHON) dv/model/case.py dv/gate/$(GATE_CASE).json $(GATE_WORK)/$(GATE_CASE)
	cd $(GATE_WORK)/$(GATE_CASE) && ../obj/Vtb_bgm_gate +verilator+rand+reset+2 +case=. \
	  > run.log 2>&1; status=$$?; tail -8 run.log; grep -q "TEST PASSED" run.log && [ $$status -eq 0 ]

# Every flop starts unknown in Icarus, which holds X where Verilator picks a value
gate-xreset: gate-netlist
	@mkdir -p $(GATE_WORK)
	$(IVERILOG) -g2012 -o $(GATE_WORK)/xreset.vvp -s tb_bgm_xreset $(GATE_LOGIC) \
	  $(GATE_CELLS)/empty.v dv/gate/bgm_fakeram_models.sv $(GATE_NETLIST) dv/gate/tb_bgm_xreset.sv \
	  > $(GATE_WORK)/xreset_build.log 2>&1 || (tail -20 $(GATE_WORK)/xreset_build.log; exit 1)
	$(VVP) -n $(GATE_WORK)/xreset.vvp > $(GATE_WORK)/xreset.log 2>&1; status=$$?; \
	  tail -8 $(GATE_WORK)/xreset.log; grep -q "XRESET PASSED" $(GATE_WORK)/xreset.log && [ $$status -eq 0 ]

# Team tool commands
# The Makefile names steps and variables only; every command of the team's
# own tools is set here.

# Tool choice
SIM ?= poppy
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck

# Simulation
# The test runner fills {files}, {top} and {seed}. A failed cocotb test still
# ends the run with exit code 0, so the runner reads the results file.
COCOTB_VPI_ICARUS = $(shell cocotb-config --lib-name-path vpi icarus)
SIM_RUN_poppy = poppy sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed {seed} -f {files} --top {top}
SIM_RANDOM_START_poppy = --two-state=random:{seed} --two-state-module {top}
# Gate-level runs: timing checks and specify paths off, and one time precision,
# because the cell models' own 10 ps cannot hold the testbench's 1 ps steps
SIM_NETLIST_poppy = -nospecify --timescale-override 1ns/1ps

# Elaboration check
# $(call ELAB_CHECK,top,sources.f,model files,macro modules)
# The macro models are read as trusted sources and the macros stay black boxes.
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches \
	$(foreach macro,$(4),--blackbox $(macro)) \
	$(foreach model,$(3),--ours $(model)) \
	-f $(2)

# Versions
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Synthesis
# $(call SYNTH_RUN,top,read list,macro modules,libraries,dont-use cells,sdc,result folder,parameters)
# Standard output carries the reports, standard error the messages.
SYNTH_THREADS ?= 4
SYNTH_RUN = gatesyn tools/synth.tcl top=$(1) sources=$(2) "macros=$(3)" "libs=$(4)" \
	"dont_use=$(5)" sdc=$(6) out=$(7) threads=$(SYNTH_THREADS) "params=$(8)" \
	> $(7)/reports.txt 2> $(7)/synth.log
SYNTH_REPORT = $(PYTHON) tools/synth_report.py

# Equivalence
# $(call EQUIV_RUN,top,read list,netlist,stages folder,libraries,black boxes,work folder,parameters)
# The script writes the reference with gatesyn and proves the netlist with eqcheck.
EQUIV_THREADS ?= 4
EQUIV_BUDGET ?= 3600
EQUIV_RUN = $(PYTHON) tools/equiv.py --top $(1) --sources $(2) --netlist $(3) --stages $(4) \
	--libs "$(5)" --macros "$(6)" --work $(7) --params "$(8)" --threads $(EQUIV_THREADS) \
	--budget $(EQUIV_BUDGET)

# Layout
# The stock flow runs the team's place and route tool in place of openroad.
PNR_EXE = $(shell command -v laypnr)
PNR_FLOW_TOOL = OPENROAD_EXE=$(PNR_EXE)

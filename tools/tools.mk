# tool commands, included by the Makefile and the testbench makefiles

# simulator
SIM_VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim

# a SystemVerilog testbench run event-driven: top, work folder, seed, then files and plusargs
sim_tb_run = $(SIM_RUN) --timescale 1ns/1ps --top $(1) --cache $(2) --seed $(3) $(4)

# elaboration check
# The chip rules refuse latches, combinational loops, undriven and multiply
# driven nets in logic that reaches an output. --portable extends the loop and
# driver checks to logic that reaches none. The log is also searched for their
# messages, so that a warning that slips past the exit status still fails.
ELAB_LINT ?= gatesyn lint --rules chip --no-latches --portable
ELAB_FAIL_PATTERN ?= \[(LINT-00[12]|SV-226|SV-233)\]
elab_check = $(ELAB_LINT) --top $(1) -f $(2)

# synthesis
SYNTH ?= gatesyn
SYNTH_SCRIPT ?= tools/synth.tcl
synth_run = $(SYNTH) $(SYNTH_SCRIPT) $(1) $(2) $(3) $(4)
synth_report = python3 tools/synth_report.py $(1) $(2)

# hold before layout with ideal clocks, at the corner of the libraries given
PNR ?= laypnr
HOLD_SCRIPT ?= tools/hold.tcl
hold_run = NKS_NETLIST=$(1) NKS_SDC=$(2) NKS_LIBS="$(3)" NKS_REPORTS=$(4) $(PNR) -exit -no_init $(HOLD_SCRIPT)

# layout under the stock flow, from the synthesized netlist
FLOW_JOBS ?= $(shell jobs=$$(nproc); echo $$(( jobs < 4 ? jobs : 4 )))
PNR_EXE ?= $(shell command -v $(PNR))
pnr_run = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(1)) NKS_BUILD=$(2) \
  SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(FLOW_JOBS) finish
pnr_report = python3 tools/pnr_report.py $(1) $(2)

# equivalence of RTL and netlist, module by module
# Each module is synthesized on its own and checked with its own stages. The
# limits hold for each module's job.
EQUIV ?= eqcheck
EQUIV_TIME_LIMIT ?= 1800
EQUIV_MEMORY_GB ?= 6
EQUIV_THREADS ?= 2
EQUIV_JOBS ?= 2
equiv_run = tools/equiv.sh $(1) $(2) $(3) $(EQUIV_TIME_LIMIT) $(EQUIV_MEMORY_GB) $(EQUIV_THREADS) $(EQUIV_JOBS) $(4)

# equivalence of a whole routed netlist in one job, against the reference and stages of its synthesis
# Exit status 2 is no answer within the limits, and 124 a job stopped past them. A fifth argument names a
# reset input, held low for EQUIV_RESET_CYCLES clocks before the netlists are compared.
EQUIV_ROUTED_TIME_LIMIT ?= 1800
EQUIV_ROUTED_MEMORY_GB ?= 8
EQUIV_ROUTED_THREADS ?= 4
EQUIV_RESET_CYCLES ?= 2
EQUIV_NO_ANSWER := 2 124
equiv_netlist_run = NKS_RESET=$(strip $(5)) NKS_RESET_CYCLES=$(EQUIV_RESET_CYCLES) tools/equiv.sh netlist $(1) $(2) \
  $(3) $(EQUIV_ROUTED_TIME_LIMIT) $(EQUIV_ROUTED_MEMORY_GB) $(EQUIV_ROUTED_THREADS) $(4)

# gate-level simulation from unknown values, with the kit's cell models and no timing
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gls_run = $(SIM_RUN) --timescale 1ns/1ps -nospecify --top $(1) --cache $(2)/cache $(3) \
  $(filter-out %/dff.v,$(wildcard $(GLS_CELLS)/*RVT*.v)) $(GLS_CELLS)/empty.v $(4)

# programs that every CI run needs on PATH
CI_PROGRAMS ?= gatesyn poppy

# tool commands, included by the Makefile and dv/dv.mk

# simulator
SIM_VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim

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

# layout and equivalence
PNR ?= laypnr
EQUIV ?= eqcheck

# programs that every CI run needs on PATH
CI_PROGRAMS ?= gatesyn poppy

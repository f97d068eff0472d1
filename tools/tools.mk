# tool commands, included by the Makefile and dv/dv.mk
SIM_VERILATE ?= poppy verilate
SIM_RUN ?= poppy sim
ELAB_LINT ?= gatesyn lint --rules chip --no-latches
SYNTH ?= gatesyn
PNR ?= laypnr
EQUIV ?= eqcheck

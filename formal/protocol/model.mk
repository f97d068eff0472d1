# model check of the protocol between the engine and detector rings, run outside CI

BUILD ?= build
PROTOCOL_OUT = $(BUILD)/protocol
PROTOCOL_THREADS ?= $(shell nproc 2> /dev/null || echo 1)
PROTOCOL_CONTEXTS ?= 4
PROTOCOL_VECTORS ?= 5

protocol_run = bash formal/protocol/run_variant.sh -m formal/protocol/rings.m -o $(PROTOCOL_OUT)
protocol_size = CONTEXTS=$(PROTOCOL_CONTEXTS) VECTORS=$(PROTOCOL_VECTORS)
protocol_summary = cat $(addprefix $(PROTOCOL_OUT)/,$(addsuffix .result,$(1))) > $(PROTOCOL_OUT)/$(2).txt

PROTOCOL_PASS := equal-rings larger-engine
PROTOCOL_FAIL := no-hold hold-later-only no-open-limit no-hold-full hold-later-only-full no-open-limit-full

.PHONY: model model-counterexamples

# the design's rules, expected to hold
model:
	$(protocol_run) -n equal-rings -e pass -t $(PROTOCOL_THREADS) $(protocol_size)
	$(protocol_run) -n larger-engine -e pass -t $(PROTOCOL_THREADS) $(protocol_size) ENGINE_SLOTS=3
	@$(call protocol_summary,$(PROTOCOL_PASS),model)

# one rule removed each, expected to fail, first at the smallest size that shows the fault
# and then at the size of the passing runs; one thread keeps the traces short and repeatable
model-counterexamples:
	$(protocol_run) -n no-hold -e "assertion=binding differs" -t 1 \
	  CONTEXTS=2 VECTORS=1 HOLD_RULE=HOLD_NONE SAME_CYCLE=0
	$(protocol_run) -n hold-later-only -e "assertion=binding differs" -t 1 \
	  -r "channel packet and vector in one cycle" CONTEXTS=2 VECTORS=1 HOLD_RULE=HOLD_LATER
	$(protocol_run) -n no-open-limit -e deadlock -t 1 \
	  CONTEXTS=3 VECTORS=1 ENGINE_SLOTS=3 OPEN_LIMIT=0
	$(protocol_run) -n no-hold-full -e "assertion=binding differs" -t 1 \
	  $(protocol_size) HOLD_RULE=HOLD_NONE SAME_CYCLE=0
	$(protocol_run) -n hold-later-only-full -e "assertion=binding differs" -t 1 \
	  -r "channel packet and vector in one cycle" $(protocol_size) HOLD_RULE=HOLD_LATER
	$(protocol_run) -n no-open-limit-full -e deadlock -t 1 \
	  $(protocol_size) ENGINE_SLOTS=3 OPEN_LIMIT=0
	@$(call protocol_summary,$(PROTOCOL_FAIL),counterexamples)

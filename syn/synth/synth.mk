# Unit synthesis and timing at the ASAP7 slow corner
SYNTH_UNITS ?=

.PHONY: synth
synth:
	OUT=$(CURDIR)/$(BUILD)/synth sh syn/synth/run.sh $(SYNTH_UNITS)

# Output arrival of every unit against the port budget, then the linked core
# timed at the slow corner, from the netlists of make synth
STA_CORE_STEPS ?= boundary core

.PHONY: sta-core
sta-core:
	SYNTH_OUT=$(CURDIR)/$(BUILD)/synth OUT=$(CURDIR)/$(BUILD)/sta_core sh syn/synth/core.sh $(STA_CORE_STEPS)

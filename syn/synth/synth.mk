# Unit synthesis and timing at the ASAP7 slow corner
SYNTH_UNITS ?=

.PHONY: synth
synth:
	OUT=$(CURDIR)/$(BUILD)/synth sh syn/synth/run.sh $(SYNTH_UNITS)

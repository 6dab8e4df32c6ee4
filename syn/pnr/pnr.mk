# Unit layout on ASAP7 and gate-level simulation of the routed netlists
PNR_ALL   := wp_cond wp_timing_loop wp_agc wp_metrics wp_wenc wp_ctrl wp_wout wp_ldpc_enc wp_release \
             wp_sched wp_interp wp_det
PNR_SLICES := wp_acs_slice wp_ldpc_read wp_sbuf_arb_slice wp_frame_score wp_eq_fdts
PNR_UNITS ?= $(PNR_ALL)
GATE_UNITS ?= $(PNR_UNITS)
PNR_BUILD ?= $(BUILD)

.PHONY: pnr pnr-report pnr-clock pnr-synth gate-sim gate-sim-synth gate-top
pnr:
	OUT=$(CURDIR)/$(BUILD)/pnr sh syn/pnr/run.sh $(PNR_UNITS); \
	  python3 syn/pnr/report.py $(BUILD)/pnr $(PNR_UNITS)

pnr-report:
	python3 syn/pnr/report.py $(PNR_BUILD)/pnr $(PNR_UNITS)

# Clock insertion delay of each unit's clock-tree stage (CLOCK_STAGE, 4_cts by default)
pnr-clock:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) -s -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$$unit/config.mk \
	    WORK_HOME=$(abspath $(PNR_BUILD))/pnr/$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr/clock_stage.tcl \
	    RUN_LOG_NAME_STEM=clock_stage run >/dev/null || { echo "pnr-clock: $$unit FAILED, see its clock_stage.log"; exit 1; }; \
	  sed "s/^/$$unit /" $(PNR_BUILD)/pnr/$$unit/reports/asap7/$$unit/base/$${CLOCK_STAGE:-4_cts}_clock.rpt; \
	done

gate-sim:
	PNR_BUILD=$(PNR_BUILD) python3 syn/pnr/gate_sim.py $(BUILD) $(GATE_UNITS)

# Flow synthesis only, for gate-level runs of units that are not laid out
pnr-synth:
	OUT=$(CURDIR)/$(BUILD)/pnr_synth PNR_TARGET=synth sh syn/pnr/run.sh $(PNR_UNITS)

gate-sim-synth:
	PNR_BUILD=$(PNR_BUILD) GATE_STAGE=synth python3 syn/pnr/gate_sim.py $(BUILD) $(GATE_UNITS)

# One top-level test with the named units replaced by their flow netlists
GATE_TOP_UNITS ?= wp_agc wp_cond wp_timing_loop
GATE_TOP_TEST  ?= clean_2g2_512
GATE_TOP_STAGE ?= synth
GATE_TOP_CELLS ?= liberty
GATE_TOP_NETLIST_OPT ?=
GATE_TOP_FLATTEN ?= yosys

gate-top:
	python3 syn/pnr/gate_top.py --build $(BUILD)/gate_top --flow-build $(PNR_BUILD) \
	  --stage $(GATE_TOP_STAGE) --cells $(GATE_TOP_CELLS) --flatten $(GATE_TOP_FLATTEN) --test $(GATE_TOP_TEST) --jobs $(JOBS) \
	  $(if $(GATE_TOP_NETLIST_OPT),--netlist-opt=$(GATE_TOP_NETLIST_OPT)) $(GATE_TOP_UNITS)

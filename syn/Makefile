# Synthesis and layout through the OpenROAD flow

FLOW_HOME ?= $(error FLOW_HOME must point to OpenROAD-flow-scripts/flow)
WORK ?= $(CURDIR)/../build/flow
NUM_CORES ?= 4
DESIGN_NAME ?= mnr_top
UNITS ?= mnr_rx_corr mnr_rx_engine mnr_rx_front mnr_tx mnr_sequencer mnr_dma

FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(DESIGN_NAME)

.PHONY: synth synth-units pnr

synth:
	@echo "[synth] $(DESIGN_NAME) at the slow corner"
	$(FLOW) synth
	@echo "[synth] setup timing of $(DESIGN_NAME) on the synthesized netlist"
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing

# Run the largest units one at a time, each as its own top
synth-units:
	@for unit in $(UNITS); do \
	  $(MAKE) synth DESIGN_NAME=$$unit || exit 1; \
	done

pnr:
	@echo "[pnr] $(DESIGN_NAME) through detailed route"
	$(FLOW)
	@echo "[pnr] sign-off timing of $(DESIGN_NAME) at both corners"
	$(FLOW) run RUN_SCRIPT=$(CURDIR)/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_pnr_check

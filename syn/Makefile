# Synthesis and layout through the OpenROAD flow

FLOW_HOME ?= $(error FLOW_HOME must point to OpenROAD-flow-scripts/flow)
WORK ?= $(CURDIR)/../build/flow
NUM_CORES ?= 4
DESIGN_NAME ?= mnr_top
UNITS ?= mnr_rx_corr mnr_rx_engine mnr_rx_front mnr_tx mnr_sequencer mnr_dma

# Units laid out by make pnr, one after another
# The full design is far past 40,000 cells, so every unit is laid out as its
# own top. The units that change least come first.
PNR_UNITS ?= mnr_tx mnr_sequencer mnr_dma mnr_regs mnr_sts_keystream \
  mnr_rx_payload mnr_rx_corr mnr_rx_engine mnr_rx_notch mnr_rx_notch_search \
  mnr_rx_cond mnr_rx_derot \
  mnr_rx_label mnr_rx_sts mnr_rx_sts_check mnr_rx_sts_place mnr_rx_agc \
  mnr_rx_ctrl mnr_rx_dump mnr_rf_ctrl mnr_timebase mnr_sts_owner \
  mnr_reset_sync mnr_rx_acq mnr_rx_header mnr_rx_delim mnr_rx_track mnr_rx_fp

# Reduced sizes of units above 40,000 cells, as parameter and value pairs
PNR_PARAMS_mnr_rx_corr = MAX_CODE_LENGTH 31
PNR_PARAMS_mnr_rx_cond = NOTCHES 1
PNR_PARAMS_mnr_rx_fp = ESTIMATE_WIDTH 12 OPERAND_WIDTH 8

# Units of a few hundred cells: a lower utilization gives their ports and
# hold buffers room, and their shallow clock tree a smaller port clock delay
SMALL_UNITS = mnr_reset_sync mnr_rf_ctrl mnr_timebase mnr_sts_owner
$(foreach unit,$(SMALL_UNITS),$(eval PNR_UTILIZATION_$(unit) = 10))
$(foreach unit,$(SMALL_UNITS),$(eval PNR_CLOCK_DELAY_$(unit) = 50))

# The dump and receive control units have more ports than a die at 40% holds
# along its edge
PNR_UTILIZATION_mnr_rx_dump = 10
PNR_UTILIZATION_mnr_rx_ctrl = 10

# The derotator met hold on the global route and lost 25 ps of it to the
# detailed-route parasitics at the fast corner, so its repair keeps a wider margin
PNR_HOLD_MARGIN_mnr_rx_derot = 50

PNR_RESULTS = $(WORK)/pnr_results.txt
PNR_COMMIT ?= $(shell git -C $(CURDIR) rev-parse --short HEAD)$(shell \
  git -C $(CURDIR)/.. diff --quiet HEAD -- rtl syn || echo +changes)

FLOW = PORT_CLOCK_DELAY=$(PNR_CLOCK_DELAY_$(DESIGN_NAME)) \
  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(DESIGN_NAME) \
  VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(DESIGN_NAME))" \
  $(if $(PNR_UTILIZATION_$(DESIGN_NAME)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(DESIGN_NAME))) \
  $(if $(PNR_HOLD_MARGIN_$(DESIGN_NAME)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$(DESIGN_NAME)))

.PHONY: synth synth-units pnr pnr-unit pnr-check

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

# Lay out every unit, then fail if any of them failed
# A failing unit does not stop the list, so one run reports every unit.
pnr:
	@mkdir -p $(WORK)
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  echo "[pnr] $$unit: layout starts at $$(date -u +%H:%M)"; \
	  if $(MAKE) pnr-unit DESIGN_NAME=$$unit; then \
	    echo "[pnr] $$unit: pass"; \
	  else \
	    echo "[pnr] $$unit: FAIL"; \
	    failed="$$failed $$unit"; \
	  fi; \
	done; \
	if [ -n "$$failed" ]; then \
	  echo "[pnr] FAIL:$$failed"; \
	  exit 1; \
	fi; \
	echo "[pnr] PASS, every unit of the list"

pnr-unit:
	@echo "[pnr] $(DESIGN_NAME) through detailed route, parameters: $(or $(PNR_PARAMS_$(DESIGN_NAME)),none)"
	$(FLOW)
	$(MAKE) pnr-check

# Check the reports of a unit that is already laid out
pnr-check:
	@echo "[pnr] sign-off checks of $(DESIGN_NAME) at both corners"
	PNR_RESULTS=$(PNR_RESULTS) PNR_COMMIT=$(PNR_COMMIT) PNR_PARAMS="$(PNR_PARAMS_$(DESIGN_NAME))" \
	  $(FLOW) run RUN_SCRIPT=$(CURDIR)/pnr_check.tcl RUN_LOG_NAME_STEM=6_3_pnr_check

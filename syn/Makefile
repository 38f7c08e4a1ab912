# Synthesis and layout through the OpenROAD flow

FLOW_HOME ?= $(error FLOW_HOME must point to OpenROAD-flow-scripts/flow)
WORK ?= $(CURDIR)/../build/flow
FLOW = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/config.mk \
  WORK_HOME=$(WORK) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	$(FLOW) synth

pnr:
	$(FLOW)

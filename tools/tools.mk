SIM_RUN := tools/sim.sh
ELAB_RUN := tools/elab.sh
SIMULATOR := poppy
SYNTHESIS := gatesyn
ROUTER := laypnr
EQUIVALENCE := eqcheck

.PHONY: tool-versions

tool-versions:
	@for tool in $(SYNTHESIS) $(ROUTER) $(SIMULATOR) $(EQUIVALENCE); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done
	$(SYNTHESIS) --version
	$(ROUTER) -version
	$(SIMULATOR) --version
	$(EQUIVALENCE) --version

.PHONY: tool-check

tool-check:
	@for tool in $(SYNTHESIS) $(SIMULATOR); do \
	  command -v $$tool >/dev/null || { echo "error: $$tool not found on PATH"; exit 1; }; \
	done
	@$(SYNTHESIS) --version
	@$(SIMULATOR) --version

# synthesis

SYNTH_RUN := tools/synth.sh
SYNTH_CELLS_RUN := tools/synth_cells.sh

# layout

ROUTER_EXE := $(shell command -v $(ROUTER))
EQUIV_RUN := tools/equiv.sh

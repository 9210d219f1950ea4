# ============================================================================
# pnr.mk : synthesis netlist into the stock flow, placed and routed
# ============================================================================

# The flow runs on laypnr with the netlist of gatesyn. LAYOUT_TOP is sbg_top,
# or one unit (sbg_filter and so on) for a unit-by-unit run.

LAYOUT_TOP   ?= sbg_top
LAYOUT_CORES ?= $(shell nproc)
LAYOUT_DIR    = build/layout/$(LAYOUT_TOP)
LAYOUT_NET    = $(if $(filter sbg_top,$(LAYOUT_TOP)),build/synth/sbg_top.v,build/synth/units/$(patsubst sbg_%,%,$(LAYOUT_TOP))/$(LAYOUT_TOP).v)
LAYOUT_FLOW   = $(MAKE) -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk \
                LAYOUT_ROOT=$(CURDIR) \
                DESIGN_NAME=$(LAYOUT_TOP) \
                WORK_HOME=$(CURDIR)/$(LAYOUT_DIR) \
                OPENROAD_EXE=/usr/local/bin/laypnr \
                SYNTH_NETLIST_FILES=$(CURDIR)/$(LAYOUT_NET) \
                NUM_CORES=$(LAYOUT_CORES)

.PHONY: pnr pnr-gates

pnr: $(LAYOUT_NET)
	mkdir -p $(LAYOUT_DIR)
	$(LAYOUT_FLOW) > $(LAYOUT_DIR)/flow.log 2>&1 || { tail -n 30 $(LAYOUT_DIR)/flow.log; exit 1; }
	$(MAKE) -f tools/pnr.mk pnr-gates

# Clock gate enables and unclocked registers of the routed layout. The flow's
# run target pipes the tool into tee and so always exits 0, which is why the
# old report is removed first and the new one must exist afterwards.
GATE_REPORT = $(LAYOUT_DIR)/reports/asap7/$(LAYOUT_TOP)/base/6_gates.txt

pnr-gates:
	rm -f $(GATE_REPORT)
	$(LAYOUT_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/layout/gate_enable.tcl RUN_LOG_NAME_STEM=6_gates \
	  > $(LAYOUT_DIR)/gates.log 2>&1 || { tail -n 30 $(LAYOUT_DIR)/gates.log; exit 1; }
	test -s $(GATE_REPORT) || { tail -n 30 $(LAYOUT_DIR)/gates.log; echo "FAIL no gate report"; exit 1; }

build/synth/sbg_top.v:
	$(MAKE) -f tools/synth.mk synth

build/synth/units/%.v:
	$(MAKE) -f tools/synth.mk build/synth/units/$(firstword $(subst /, ,$*))/summary.txt

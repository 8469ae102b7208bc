LAYOUT_TOOL_NAME := laypnr

# PLACE AND ROUTE
# Every unit is synthesized and laid out on its own, at full size. A name ending in _cd is the
# unit as the CD build instantiates it.
LAYOUT_UNITS ?= regs regs_cd snap code fold fft ncacc det sched sched_cd axim cd
PNR_OUT ?= build/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 4
LAYOUT_CONFIG := syn/layout/config.mk
LAYOUT_CHECK := syn/layout/check.tcl

layout_top = brq_$(patsubst %_cd,%,$(1))
layout_params = $(if $(filter %_cd,$(1)),CD_BUILD=1,$(if $(filter regs sched,$(1)),CD_BUILD=0))

# The flow of OpenROAD-flow-scripts runs with the router in place of OpenROAD and the netlist of
# synthesis in place of its own. Each call redoes every step.
# $(call layout_flow,name,target and variables)
layout_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(LAYOUT_CONFIG)) \
	WORK_HOME=$(abspath $(PNR_OUT)/$(1)/flow) OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL_NAME)) \
	NUM_CORES=$(PNR_CORES) LAYOUT_TOP=$(call layout_top,$(1)) LAYOUT_NAME=$(1) \
	LAYOUT_NETLIST=$(abspath $(PNR_OUT)/$(1)/synth/$(call layout_top,$(1)).v) $(2)

# Lines of check.txt that must be there, and the limits of each.
# $(call layout_judge,name) prints one line per failure.
define layout_judge
	awk -v name=$(1) ' \
		/^(setup|hold) +(WC|BC) / { seen[$$1 " " $$2] = 1; if ($$3 + 0 < 0) print name ": " $$1 " slack " $$3 " ps at corner " $$2; next } \
		/^unrouted / { seen["unrouted"] = 1; if ($$2 != "0") print name ": " $$2 " unrouted nets"; next } \
		/^drc / { seen["drc"] = 1; if ($$2 != "0") print name ": " $$2 " router DRC violations"; next } \
		END { n = split("setup WC,hold WC,setup BC,hold BC,unrouted,drc", need, ","); \
			for (i = 1; i <= n; i++) if (!(need[i] in seen)) print name ": no " need[i] " line in check.txt" }' \
		$(PNR_OUT)/$(1)/check.txt
endef

.PHONY: pnr $(addprefix pnr-,$(LAYOUT_UNITS))

pnr:
	@command -v $(LAYOUT_TOOL_NAME) > /dev/null || { echo "ERROR: $(LAYOUT_TOOL_NAME) is not on PATH"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "ERROR: no OpenROAD-flow-scripts in '$(FLOW_HOME)'"; exit 1; }
	@mkdir -p $(PNR_OUT) && rm -f $(PNR_OUT)/summary.txt
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(LAYOUT_UNITS)) || status=1; \
	for name in $(LAYOUT_UNITS); do \
		if [ -f $(PNR_OUT)/$$name/result.txt ]; then cat $(PNR_OUT)/$$name/result.txt; \
		else echo "$$name: FAIL (no result)"; status=1; fi; \
	done > $(PNR_OUT)/summary.txt; \
	cat $(PNR_OUT)/summary.txt; \
	if grep -qv ': PASS' $(PNR_OUT)/summary.txt; then status=1; fi; \
	if [ $$status -ne 0 ]; then echo "ERROR: make pnr failed, summary in $(PNR_OUT)/summary.txt"; exit 1; fi

# One layout: synthesis, the flow, the final checks and the equivalence of the routed netlist.
pnr-%: SYNTH_STAGES = $(PNR_OUT)/$*/stages
$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%:
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*
	$(call synth_run,$(call layout_top,$*),$(call layout_params,$*),$(PNR_OUT)/$*/synth,rtl/$(call layout_top,$*).v,rtl)
	@echo "layout of $* into $(PNR_OUT)/$*/flow"
	@start=$$(date +%s); \
	if ! $(call layout_flow,$*,) > $(PNR_OUT)/$*/flow.log 2>&1; then \
		grep -E '^\[ERROR|^Error' $(PNR_OUT)/$*/flow.log | head -5; \
		echo "$*: FAIL (layout flow, log in $(PNR_OUT)/$*/flow.log)" > $(PNR_OUT)/$*/result.txt; \
		cat $(PNR_OUT)/$*/result.txt; exit 1; \
	fi; \
	echo "layout time $$(( $$(date +%s) - start )) s" > $(PNR_OUT)/$*/times.txt
	@if ! $(call layout_flow,$*,run RUN_SCRIPT=$(abspath $(LAYOUT_CHECK)) \
		LAYOUT_CHECK_REPORT=$(abspath $(PNR_OUT)/$*/check.txt)) > $(PNR_OUT)/$*/check.log 2>&1; then \
		echo "$*: FAIL (final checks, log in $(PNR_OUT)/$*/check.log)" > $(PNR_OUT)/$*/result.txt; \
		cat $(PNR_OUT)/$*/result.txt; exit 1; \
	fi
	@cat $(PNR_OUT)/$*/check.txt
	@$(call layout_judge,$*) > $(PNR_OUT)/$*/misses.txt; \
	if [ -s $(PNR_OUT)/$*/misses.txt ]; then \
		{ echo "$*: FAIL"; cat $(PNR_OUT)/$*/misses.txt; } > $(PNR_OUT)/$*/result.txt; \
		cat $(PNR_OUT)/$*/result.txt; exit 1; \
	fi
	@echo "$*: PASS ($$(paste -sd, $(PNR_OUT)/$*/check.txt | tr -s ' '))" > $(PNR_OUT)/$*/result.txt
	@cat $(PNR_OUT)/$*/result.txt

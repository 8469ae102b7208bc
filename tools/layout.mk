LAYOUT_TOOL_NAME := laypnr

# PLACE AND ROUTE
# Every unit is synthesized and laid out on its own, at full size. A name ending in _cd is the
# unit as the CD build instantiates it.
LAYOUT_UNITS ?= regs regs_cd snap code fold fft ncacc det sched sched_cd axim cd
PNR_OUT ?= build/pnr
PNR_JOBS ?= 2
PNR_CORES ?= 4
PNR_TIMEOUT ?= 7200
PNR_CHECK_TIMEOUT ?= 1800
PNR_EQUIV_WALL ?= 1800
# The synthesized top netlists run one at a time after the layouts, because each takes 6 to 9 GB.
PNR_NETLIST_RUNS ?= gates gates-cd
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

# A step that outlives its time-out is ended with its process group and leaves status 124.
# timeout puts the step in a group of its own, out of reach of an interrupt of make, so the
# recipe passes an interrupt on to that group by hand.
# $(call layout_step,name,target and variables,log,seconds) sets status.
define layout_step
	timeout --kill-after=60 $(4) $(call layout_flow,$(1),$(2)) > $(3) 2>&1 & step=$$!; \
	trap 'kill -TERM -$$step 2> /dev/null' INT TERM HUP; \
	wait $$step; status=$$?; trap - INT TERM HUP
endef

# Every line of check.txt must be one of these, and each but instances and die must be there.
# A line in any other form fails the layout.
# $(call layout_judge,name) prints one line per failure.
define layout_judge
	{ awk -v name=$(1) ' \
		BEGIN { text["unrouted"] = "unrouted nets"; text["open"] = "nets whose wires miss a pin"; \
			text["drc"] = "violations in the router DRC report"; \
			text["final_drc"] = "DRC violations in the final layout"; \
			text["undelayed"] = "ports without a minimum and a maximum delay"; \
			text["unclocked"] = "registers that no stated clock reaches" } \
		/^(setup|hold) +(WC|BC) +-?[0-9]+\.[0-9]+ ps$$/ { seen[$$1 " " $$2] = 1; \
			if ($$3 ~ /^-/) print name ": " $$1 " slack " $$3 " ps at corner " $$2; next } \
		/^(setup|hold) +(WC|BC) +untimed$$/ { seen[$$1 " " $$2] = 1; \
			print name ": no " $$1 " path is timed at corner " $$2; next } \
		/^(unrouted|open|drc|final_drc|undelayed|unclocked) +[0-9]+$$/ { seen[$$1] = 1; \
			if ($$2 != 0) print name ": " $$2 " " text[$$1]; next } \
		/^instances +[0-9]+$$/ || /^die +[0-9.]+ x [0-9.]+ um$$/ { next } \
		{ print name ": unreadable line in check.txt: " $$0 } \
		END { n = split("setup WC,hold WC,setup BC,hold BC,unclocked,unrouted,open,drc,final_drc,undelayed", need, ","); \
			for (i = 1; i <= n; i++) if (!(need[i] in seen)) print name ": no " need[i] " line in check.txt" }' \
		$(PNR_OUT)/$(1)/check.txt || echo "$(1): check.txt could not be judged"; }
endef

.PHONY: pnr $(addprefix pnr-,$(LAYOUT_UNITS))

pnr:
	@test -n "$(strip $(LAYOUT_UNITS))" || { echo "ERROR: LAYOUT_UNITS names no layout"; exit 1; }
	@command -v $(LAYOUT_TOOL_NAME) > /dev/null || { echo "ERROR: $(LAYOUT_TOOL_NAME) is not on PATH"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "ERROR: no OpenROAD-flow-scripts in '$(FLOW_HOME)'"; exit 1; }
	@mkdir -p $(PNR_OUT) && rm -f $(PNR_OUT)/summary.txt
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(LAYOUT_UNITS)) || status=1; \
	for name in $(LAYOUT_UNITS); do \
		if [ -f $(PNR_OUT)/$$name/result.txt ]; then cat $(PNR_OUT)/$$name/result.txt; \
		else echo "$$name: FAIL (no result)"; status=1; fi; \
	done > $(PNR_OUT)/summary.txt; \
	for target in $(PNR_NETLIST_RUNS); do \
		echo "netlist run make $$target, log in $(PNR_OUT)/$$target.log"; \
		if $(MAKE) --no-print-directory $$target > $(PNR_OUT)/$$target.log 2>&1; then \
			echo "$$target: PASS (synthesized netlist: job test and reset from X)" >> $(PNR_OUT)/summary.txt; \
		else \
			echo "$$target: FAIL (log in $(PNR_OUT)/$$target.log)" >> $(PNR_OUT)/summary.txt; status=1; \
		fi; \
	done; \
	cat $(PNR_OUT)/summary.txt; \
	if grep -qv ': PASS' $(PNR_OUT)/summary.txt; then status=1; fi; \
	if [ $$status -ne 0 ]; then echo "ERROR: make pnr failed, summary in $(PNR_OUT)/summary.txt"; exit 1; fi

# One layout: synthesis, the flow, the final checks and the equivalence of the routed netlist.
# The intermediate databases are removed at the end to keep a full run to a few gigabytes.
# $(call layout_failed,name,step,log,seconds) records a failed step with its error lines.
define layout_failed
	grep -E '^\[ERROR|^Error' $(3) | head -5; \
	if [ $$status -eq 124 ]; then why="$(2) timed out after $(4) s"; else why="$(2), exit $$status"; fi; \
	echo "$(1): FAIL ($$why, log in $(3))" > $(PNR_OUT)/$(1)/result.txt; \
	cat $(PNR_OUT)/$(1)/result.txt; exit 1
endef

pnr-%: SYNTH_STAGES = $(PNR_OUT)/$*/stages
$(addprefix pnr-,$(LAYOUT_UNITS)): pnr-%:
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*
	$(call synth_run,$(call layout_top,$*),$(call layout_params,$*),$(PNR_OUT)/$*/synth,rtl/$(call layout_top,$*).v,rtl)
	@echo "layout of $* into $(PNR_OUT)/$*/flow"
	@start=$$(date +%s); \
	$(call layout_step,$*,,$(PNR_OUT)/$*/flow.log,$(PNR_TIMEOUT)); \
	if [ $$status -ne 0 ]; then $(call layout_failed,$*,layout flow,$(PNR_OUT)/$*/flow.log,$(PNR_TIMEOUT)); fi; \
	echo "layout time $$(( $$(date +%s) - start )) s" > $(PNR_OUT)/$*/times.txt
	@$(call layout_step,$*,run RUN_SCRIPT=$(abspath $(LAYOUT_CHECK)) \
		LAYOUT_CHECK_REPORT=$(abspath $(PNR_OUT)/$*/check.txt),$(PNR_OUT)/$*/check.log,$(PNR_CHECK_TIMEOUT)); \
	if [ $$status -ne 0 ]; then \
		$(call layout_judge,$*) 2> /dev/null | grep -v ' line in check.txt$$'; \
		$(call layout_failed,$*,final checks,$(PNR_OUT)/$*/check.log,$(PNR_CHECK_TIMEOUT)); \
	fi
	@cat $(PNR_OUT)/$*/check.txt
	@$(call layout_judge,$*) > $(PNR_OUT)/$*/misses.txt; \
	echo "equivalence of the routed $* into $(PNR_OUT)/$*/equiv"; \
	$(PYTHON) tools/layout_equiv.py --top $(call layout_top,$*) --params '$(call layout_params,$*)' \
		--netlist $(PNR_OUT)/$*/flow/results/asap7/$*/base/6_final.v --stages $(PNR_OUT)/$*/stages \
		--out $(PNR_OUT)/$*/equiv --wall $(PNR_EQUIV_WALL) --threads $(PNR_CORES) \
		|| echo "$*: the routed netlist is not proved equal to the RTL ($$(cat $(PNR_OUT)/$*/equiv/equiv.txt 2>/dev/null || echo no result))" \
		>> $(PNR_OUT)/$*/misses.txt; \
	rm -f $(PNR_OUT)/$*/flow/results/asap7/$*/base/[1-5]_*.odb $(PNR_OUT)/$*/flow/results/asap7/$*/base/6_1_*; \
	if [ -s $(PNR_OUT)/$*/misses.txt ]; then \
		{ echo "$*: FAIL"; cat $(PNR_OUT)/$*/misses.txt; } > $(PNR_OUT)/$*/result.txt; \
		cat $(PNR_OUT)/$*/result.txt; exit 1; \
	fi
	@echo "$*: PASS ($$(paste -sd, $(PNR_OUT)/$*/check.txt | tr -s ' '), equivalent)" > $(PNR_OUT)/$*/result.txt
	@cat $(PNR_OUT)/$*/result.txt

SYN_TOOL := gatesyn
SIM_TOOL := poppy

# Synthesis lint, which refuses latches, combinational loops, undriven nets and nets with
# several drivers. A guess of the reader, such as an implicit net, is an error too.
# $(call syn_lint,top,parameters as NAME=VALUE,include folder,trusted models,sources)
syn_lint = $(SYN_TOOL) --no-guess lint --language 1364-2005 --rules chip --no-latches --portable \
	--top $(1) $(addprefix -G,$(2)) -I $(3) $(addprefix --ours ,$(4)) $(5)

# Versions for the record, one line each.
tool_versions = $(SYN_TOOL) --version; $(SIM_TOOL) --version

# SYNTHESIS
# Slow corner (SS) with the RVT cells, and the fakeram Liberty files for the RAM macros. The
# cells barred are those the ASAP7 platform bars for layout.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_OUT ?= build/synth
SYNTH_THREADS ?= 3
SYNTH_SDC ?= syn/brq.sdc
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_STAGES ?=
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# One synthesis run, its checks and its report. A folder in SYNTH_STAGES also receives the
# inner stages of the run, which the equivalence check of its layout takes as hints.
# $(call synth_run,top,parameters as NAME=VALUE,output folder,sources,library folders)
# SDC-002 is a constraint that was not applied and FLOW-031 a register start value, which cells
# drop. Both are only warnings of the tool, so they are made to fail the run here.
define synth_run
	@test -d $(ASAP7_LIB_DIR) || { echo "ERROR: no ASAP7 libraries in '$(ASAP7_LIB_DIR)': set FLOW_HOME or ASAP7_LIB_DIR"; exit 1; }
	@mkdir -p $(3) && rm -f $(3)/report.txt $(3)/$(1).v
	@echo "synthesis of $(strip $(1) $(2)) into $(3)"
	@start=$$(date +%s); \
	$(SYN_TOOL) tools/synth.tcl -top $(1) -params '$(2)' -out $(3) -sdc $(SYNTH_SDC) \
		-libs '$(SYNTH_CELL_LIBS)' -macro_dir $(ASAP7_LIB_DIR) -models '$(MACROS)' \
		-sources '$(4)' -include rtl -library_dir '$(5)' -reset rst_n \
		-dont_use '$(SYNTH_DONT_USE)' -memory_max_bits $(SYNTH_MEMORY_MAX_BITS) \
		-threads $(SYNTH_THREADS) $(if $(SYNTH_STAGES),-stages $(SYNTH_STAGES)) > $(3)/synth.log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ]; then \
		grep -E '^(ERROR|FATAL)|^  at ' $(3)/synth.log; \
		echo "ERROR: synthesis of $(1) failed (exit $$status), log in $(3)/synth.log"; exit 1; \
	fi; \
	if grep -q 'SDC-002' $(3)/synth.log; then \
		grep 'SDC-002' $(3)/synth.log; \
		echo "ERROR: synthesis of $(1) could not apply every constraint of $(SYNTH_SDC)"; exit 1; \
	fi; \
	if grep -q 'FLOW-031' $(3)/synth.log; then \
		grep 'FLOW-031' $(3)/synth.log; \
		echo "ERROR: $(1) relies on register start values, which synthesis drops"; exit 1; \
	fi; \
	grep -qE '^worst slack +-?[0-9.]+ ps' $(3)/report.txt 2>/dev/null \
		|| { echo "ERROR: $(3)/report.txt has no worst slack figure"; exit 1; }; \
	sed -nE -e 's/.*\[FLOW-041\].* would have some ([0-9]+) ps to spare.*/speed build            about \1 ps to spare/p' \
		-e 's/^Note: \[FLOW-042\] /note                   /p' \
		-e 's/^Note: \[FLOW-070\] [^:]*: ([^;]*);.*/note                   \1/p' $(3)/synth.log >> $(3)/report.txt; \
	printf '%-22s %s s\n' "run time" $$seconds >> $(3)/report.txt; \
	cat $(3)/report.txt; \
	if grep -qE '^worst slack +-' $(3)/report.txt; then \
		echo "NOTICE: $(1) misses the clock, worst slack $$(sed -nE 's/^worst slack +//p' $(3)/report.txt)"; \
	fi
endef

# The rules keep the default goal of the including Makefile.
synth_saved_goal := $(.DEFAULT_GOAL)

.PHONY: synth-cd

synth:
	$(call synth_run,brq_top,CD_BUILD=$(CD_base),$(SYNTH_OUT)/brq_top,$(RTL_base),)

synth-cd:
	$(call synth_run,brq_top,CD_BUILD=$(CD_cd),$(SYNTH_OUT)/brq_top_cd,$(RTL_cd),)

synth-unit:
	@test -n "$(UNIT)" && test -f rtl/$(UNIT).v \
		|| { echo "ERROR: make synth-unit needs UNIT=brq_NAME, with the file rtl/brq_NAME.v"; exit 1; }
	$(call synth_run,$(UNIT),,$(SYNTH_OUT)/$(UNIT),rtl/$(UNIT).v,rtl)

include tools/layout.mk

.DEFAULT_GOAL := $(synth_saved_goal)

SYN_TOOL := gatesyn
SIM_TOOL := poppy

# Synthesis lint, which refuses latches, combinational loops, undriven nets and nets with
# several drivers. A guess of the reader, such as an implicit net, is an error too.
# $(call syn_lint,top,parameters as NAME=VALUE,include folder,trusted models,sources)
syn_lint = $(SYN_TOOL) --no-guess lint --language 1364-2005 --rules chip --no-latches --portable \
	--top $(1) $(addprefix -G,$(2)) -I $(3) $(addprefix --ours ,$(4)) $(5)

# Versions for the record, one line each.
tool_versions = $(SYN_TOOL) --version; $(SIM_TOOL) --version

[options]
mode bmc
depth 90
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit brq_two_contexts.vh brq_sched_write.v brq_sched_write_formal.sv --top brq_sched_write_formal
prep -top brq_sched_write_formal

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_write.v
brq_two_contexts.vh
brq_sched_write_formal.sv

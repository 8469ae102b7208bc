[options]
mode bmc
depth 34
timeout 1500

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit brq_two_contexts.vh brq_sched_ctx.v brq_sched_write.v brq_sched_record_formal.sv --top brq_sched_record_formal -G WRITE_ERRORS=0
prep -top brq_sched_record_formal

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_ctx.v
../../rtl/brq_sched_write.v
brq_two_contexts.vh
brq_sched_record_formal.sv

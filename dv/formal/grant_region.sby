[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit brq_two_contexts.vh brq_sched_arb_free.sv brq_sched_grant.v brq_sched_grant_formal.sv --top brq_sched_grant_formal
prep -top brq_sched_grant_formal

[files]
../../rtl/brq_defs.vh
brq_sched_arb_free.sv
../../rtl/brq_sched_grant.v
brq_two_contexts.vh
brq_sched_grant_formal.sv

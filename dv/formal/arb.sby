[options]
mode prove
timeout 600
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang brq_sched_arb.v brq_sched_arb_formal.sv --top brq_sched_arb_formal
prep -top brq_sched_arb_formal

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_arb.v
brq_sched_arb_formal.sv

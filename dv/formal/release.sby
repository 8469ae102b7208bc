[options]
mode prove
depth 10
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang brq_sched_release.v brq_sched_release_formal.sv --top brq_sched_release_formal
prep -top brq_sched_release_formal

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_release.v
brq_sched_release_formal.sv

[options]
mode prove
depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit brq_two_contexts.vh brq_sched_check.v brq_sched_check_formal.sv --top brq_sched_check_formal
prep -top brq_sched_check_formal
chformal -assert -remove brq_sched_check_formal/a_window brq_sched_check_formal/a_check_done

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_check.v
brq_two_contexts.vh
brq_sched_check_formal.sv

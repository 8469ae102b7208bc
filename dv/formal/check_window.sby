[options]
mode bmc
depth 45
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --single-unit brq_two_contexts.vh brq_sched_check.v brq_sched_check_formal.sv --top brq_sched_check_formal
prep -top brq_sched_check_formal
chformal -assert -remove brq_sched_check_formal/a_decision brq_sched_check_formal/a_region brq_sched_check_formal/a_open brq_sched_check_formal/a_owner brq_sched_check_formal/a_head brq_sched_check_formal/a_head_wait brq_sched_check_formal/a_product brq_sched_check_formal/a_cells brq_sched_check_formal/a_check_fields brq_sched_check_formal/a_check_wait brq_sched_check_formal/a_check_request brq_sched_check_formal/a_check_done brq_sched_check_formal/a_count brq_sched_check_formal/a_check_need

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_check.v
brq_two_contexts.vh
brq_sched_check_formal.sv

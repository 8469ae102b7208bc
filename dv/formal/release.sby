[options]
mode bmc
depth 18
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D BRQ_DEFS_VH -D BRQ_ENTRY_W=2 -D BRQ_CTX_W=1 -D BRQ_JOB_W=1 brq_sched_release.v brq_sched_release_formal.sv --top brq_sched_release_formal -G PORTS=2 -G DEPTH=6 -G LAUNCH_GAP=5 -G SLOT_PUSHES=3 -G HELD_LIMIT=8
prep -top brq_sched_release_formal
memory_map
opt_clean

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_release.v
brq_sched_release_formal.sv

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -G PORTS_F=3 -G DEPTH_F=10 brq_sched_release.v brq_sched_release_formal.sv --top brq_sched_release_formal
prep -top brq_sched_release_formal
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/brq_defs.vh
../../rtl/brq_sched_release.v
brq_sched_release_formal.sv

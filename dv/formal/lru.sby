[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D BRQ_DEFS_VH -D BRQ_NENTRY=8 -D BRQ_ENTRY_W=3 brq_code_lru.v brq_code_lru_formal.sv --top brq_code_lru_formal
prep -top brq_code_lru_formal

[files]
../../rtl/brq_defs.vh
../../rtl/brq_code_lru.v
brq_code_lru_formal.sv

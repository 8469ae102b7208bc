[options]
mode prove
depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D BRQ_DEFS_VH -D BRQ_NENTRY=8 -D BRQ_ENTRY_W=3 -D BRQ_CODE_W=3 -D BRQ_RATE_W=4 -D BRQ_CTX_W=3 -D BRQ_JOB_W=3 brq_code_lru.v brq_code_cache.v brq_code_cache_formal.sv --top brq_code_cache_formal
prep -top brq_code_cache_formal
chformal -assert -remove brq_code_cache_formal/a_rsp_live brq_code_cache_formal/a_shared

[files]
../../rtl/brq_defs.vh
../../rtl/brq_code_lru.v
../../rtl/brq_code_cache.v
brq_code_cache_formal.sv

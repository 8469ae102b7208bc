`include "brq_defs.vh"

// Two contexts, read ahead of the unit as one compilation unit
`undef BRQ_NCTX
`define BRQ_NCTX 2
`undef BRQ_CTX_W
`define BRQ_CTX_W 1

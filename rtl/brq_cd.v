// Collective detection of a CD job over its satellites' accumulator cells.
`include "brq_defs.vh"

module brq_cd (
    input wire clk,
    input wire rst_n,

    // JOB START
    input wire                     job_valid,
    input wire [   `BRQ_CTX_W-1:0] job_ctx,
    input wire [   `BRQ_JOB_W-1:0] job_job,
    input wire                     job_state,
    input wire [     `BRQ_SAT_W:0] job_k,
    input wire [  `BRQ_CELL_W-1:0] job_cell,
    input wire [3*`BRQ_AXI_DW-1:0] job_grid,   // {G2, G1, G0}

    // GEOMETRY DONE AND STATE USE
    output wire                   geo_done_valid,
    output wire [ `BRQ_CTX_W-1:0] geo_done_ctx,
    output wire                   geo_done_state,
    output wire                   geo_done_err,
    output wire [2*`BRQ_NCTX-1:0] state_busy,

    // CELL MEANS
    input wire                  mean_valid,
    input wire [`BRQ_CTX_W-1:0] mean_ctx,
    input wire [`BRQ_JOB_W-1:0] mean_job,
    input wire [`BRQ_SAT_W-1:0] mean_ord,
    input wire [`BRQ_ACC_W-1:0] mean_value,

    // SCAN SLOTS
    input wire                  scan_first,
    input wire [`BRQ_TAG_W-1:0] scan_tag,

    // BANK READS
    output wire [                 `BRQ_LANES-1:0] bank_rd_valid,
    output wire [     `BRQ_LANES*`BRQ_CELL_W-1:0] bank_rd_cell,
    output wire [`BRQ_LANES*(`BRQ_PHASE_W-3)-1:0] bank_rd_row,
    input  wire [   `BRQ_LANES*16*`BRQ_ACC_W-1:0] bank_rd_data,

    // GEOMETRY READ CLIENT
    output wire                   geo_rd_req_valid,
    input  wire                   geo_rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] geo_rd_req_addr,
    output wire [            3:0] geo_rd_req_len,
    input  wire                   geo_rd_valid,
    output wire                   geo_rd_ready,
    input  wire [`BRQ_AXI_DW-1:0] geo_rd_data,
    input  wire                   geo_rd_last,
    input  wire                   geo_rd_err,

    // JOB KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // RESULTS
    output wire                   m_res_valid,
    input  wire                   m_res_ready,
    output wire [`BRQ_AXI_DW-1:0] m_res_data,
    output wire                   m_res_last,
    output wire [ `BRQ_CTX_W-1:0] m_res_ctx,
    output wire [ `BRQ_JOB_W-1:0] m_res_job
);

endmodule

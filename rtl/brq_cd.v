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

    // GEOMETRY DONE
    output wire                  geo_done_valid,
    output wire [`BRQ_CTX_W-1:0] geo_done_ctx,
    output wire                  geo_done_state,
    output wire                  geo_done_err,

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

    localparam LANES = `BRQ_LANES;
    localparam KW = `BRQ_SAT_W + 1;
    localparam GRID_W = 3 * `BRQ_AXI_DW;
    localparam WEIGHT_W = `BRQ_CD_RECIP_W + `BRQ_CD_MEXP_W;
    localparam CW = `BRQ_CD_CONTRIB_W;
    localparam ACC_W = `BRQ_ACC_W;

    genvar lane;

    // SLOT CYCLE
    // Cycle 0 is the cycle of scan_first, and the count runs on through slots that have no pulse.
    reg  [`BRQ_SLOT_W-1:0] cycle_reg;
    wire [`BRQ_SLOT_W-1:0] slot_cycle = scan_first ? {`BRQ_SLOT_W{1'b0}} : cycle_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cycle_reg <= {`BRQ_SLOT_W{1'b0}};
        end else begin
            cycle_reg <= slot_cycle + {{(`BRQ_SLOT_W - 1) {1'b0}}, 1'b1};
        end
    end

    // JOBS
    wire [15:0] state_killed;
    wire [15:0] clear_states;
    wire [16*`BRQ_JOB_W-1:0] table_job;
    wire [16*KW-1:0] table_k;
    wire [16*`BRQ_CELL_W-1:0] table_cell;
    wire [16*GRID_W-1:0] table_grid;
    wire mean_hit;
    wire [3:0] mean_state;
    wire scan_ok;
    wire [3:0] scan_state;
    wire geo_mem_block;
    wire geo_mem_we;
    wire [7:0] geo_mem_addr;
    wire handoff_done;
    wire [3:0] handoff_state;

    brq_cd_jobs u_jobs (
        .clk             (clk),
        .rst_n           (rst_n),
        .job_valid       (job_valid),
        .job_ctx         (job_ctx),
        .job_job         (job_job),
        .job_state       (job_state),
        .job_k           (job_k),
        .job_cell        (job_cell),
        .job_grid        (job_grid),
        .kill_valid      (kill_valid),
        .kill_ctx        (kill_ctx),
        .kill_jobs       (kill_jobs),
        .handoff_done    (handoff_done),
        .handoff_state   (handoff_state),
        .state_killed    (state_killed),
        .clear_states    (clear_states),
        .table_job       (table_job),
        .table_k         (table_k),
        .table_cell      (table_cell),
        .table_grid      (table_grid),
        .mean_valid      (mean_valid),
        .mean_ctx        (mean_ctx),
        .mean_job        (mean_job),
        .mean_hit        (mean_hit),
        .mean_state      (mean_state),
        .scan_tag        (scan_tag),
        .scan_ok         (scan_ok),
        .scan_state      (scan_state),
        .geo_rd_req_valid(geo_rd_req_valid),
        .geo_rd_req_ready(geo_rd_req_ready),
        .geo_rd_req_addr (geo_rd_req_addr),
        .geo_rd_req_len  (geo_rd_req_len),
        .geo_rd_valid    (geo_rd_valid),
        .geo_rd_ready    (geo_rd_ready),
        .geo_rd_last     (geo_rd_last),
        .geo_rd_err      (geo_rd_err),
        .geo_mem_block   (geo_mem_block),
        .geo_mem_we      (geo_mem_we),
        .geo_mem_addr    (geo_mem_addr),
        .geo_done_valid  (geo_done_valid),
        .geo_done_ctx    (geo_done_ctx),
        .geo_done_state  (geo_done_state),
        .geo_done_err    (geo_done_err)
    );

    // SCAN SLOTS
    // The sequencer runs two cycles ahead of the bank ports, in cycles 94 to 509 of an accepted
    // scan slot while its job lives, so that the reads leave in cycles 96 to 511.
    wire start = scan_first && scan_ok && !state_killed[scan_state];
    reg scan_slot_reg;
    reg [3:0] front_state_reg;

    // A kill of the slot's job ends the slot. Its state can be taken by a waiting job before
    // the slot ends, so the state's own flags are not read after the start.
    wire front_killed = state_killed[front_state_reg];

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_slot_reg <= 1'b0;
        end else if (start) begin
            scan_slot_reg <= 1'b1;
        end else if (scan_first || slot_cycle == {`BRQ_SLOT_W{1'b1}} || front_killed) begin
            scan_slot_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (start) begin
            front_state_reg <= scan_state;
        end
    end

    localparam [`BRQ_SLOT_W-1:0] ISSUE_FIRST = `BRQ_CD_BUDGET_START - 2;
    localparam [`BRQ_SLOT_W-1:0] ISSUE_LAST = {{(`BRQ_SLOT_W - 2) {1'b1}}, 2'b01};

    // Job fields of the scan slot's state, a cycle behind the table
    reg [KW-1:0] front_k_reg;
    reg [`BRQ_CELL_W-1:0] front_cell_reg;
    reg [GRID_W-1:0] front_grid_reg;

    always @(posedge clk) begin
        front_k_reg    <= table_k[front_state_reg*KW+:KW];
        front_cell_reg <= table_cell[front_state_reg*`BRQ_CELL_W+:`BRQ_CELL_W];
        front_grid_reg <= table_grid[front_state_reg*GRID_W+:GRID_W];
    end

    // The issue window is registered a cycle ahead, so that scan_first only gates the budget
    // and does not reach the sequencer through the slot cycle compares.
    reg issue_window_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            issue_window_reg <= 1'b0;
        end else begin
            issue_window_reg <= (start || scan_slot_reg && !scan_first &&
                slot_cycle != {`BRQ_SLOT_W{1'b1}}) && slot_cycle >= ISSUE_FIRST - 9'd1 &&
                slot_cycle <= ISSUE_LAST - 9'd1;
        end
    end

    wire budget = issue_window_reg && !scan_first && scan_slot_reg;

    // WEIGHTS
    wire weight_valid;
    wire [3:0] weight_state;
    wire [`BRQ_SAT_W-1:0] weight_sat;
    wire [`BRQ_CD_RECIP_W-1:0] weight_recip;
    wire [`BRQ_CD_MEXP_W-1:0] weight_exp;
    wire weight_busy;
    wire weight_rd_en;
    wire [`BRQ_SAT_W-1:0] weight_rd_sat;
    wire [WEIGHT_W-1:0] weight_rd_word;
    wire weight_write = weight_valid && !weight_busy;

    brq_cd_weight u_weight (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (mean_hit),
        .in_state (mean_state),
        .in_sat   (mean_ord),
        .in_mean  (mean_value),
        .out_valid(weight_valid),
        .out_ready(!weight_busy),
        .out_state(weight_state),
        .out_sat  (weight_sat),
        .out_recip(weight_recip),
        .out_exp  (weight_exp)
    );

    brq_ram_sp #(
        .DEPTH(256),
        .WIDTH(WEIGHT_W)
    ) u_weight_mem (
        .clk  (clk),
        .en   (weight_write || weight_rd_en),
        .we   (weight_write),
        .addr (weight_write ? {weight_state, weight_sat} : {front_state_reg, weight_rd_sat}),
        .wdata({weight_recip, weight_exp}),
        .rdata(weight_rd_word)
    );

    // GEOMETRY MEMORY
    wire geo_rd_en;
    wire [`BRQ_SAT_W-1:0] geo_rd_sat;
    wire [`BRQ_AXI_DW-1:0] geo_rd_word;

    assign geo_mem_block = geo_rd_en;

    brq_ram_sp #(
        .DEPTH(256),
        .WIDTH(`BRQ_AXI_DW)
    ) u_geo_mem (
        .clk  (clk),
        .en   (geo_mem_we || geo_rd_en),
        .we   (geo_mem_we),
        .addr (geo_mem_we ? geo_mem_addr : {front_state_reg, geo_rd_sat}),
        .wdata(geo_rd_data),
        .rdata(geo_rd_word)
    );

    // SEQUENCER
    wire [3:0] active_state;
    wire [15:0] done_states;
    wire [`BRQ_CD_THETA_W-1:0] best_theta;
    wire [`BRQ_CD_RHO_W-1:0] best_rho;
    wire [`BRQ_CD_BIAS_W-1:0] best_bias;
    wire issue_valid;
    wire issue_replay;
    wire issue_first;
    wire issue_last;
    wire [1:0] issue_q;
    wire [`BRQ_CD_BIAS_W-1:0] issue_bias_first;
    wire [`BRQ_CD_BIAS_W-1:0] issue_bias_second;
    wire issue_fine;
    wire issue_discard;
    wire [`BRQ_CD_THETA_W-1:0] issue_theta;
    wire [`BRQ_CD_RHO_W-1:0] issue_rho;
    wire [15:0] lane_active;
    wire [16*`BRQ_CELL_W-1:0] lane_cell;
    wire [16*`BRQ_CD_TAU_W-1:0] lane_base;
    wire [16*`BRQ_CD_W_W-1:0] lane_weight;
    wire [16*`BRQ_CD_MEXP_W-1:0] lane_shift;
    wire restored;

    brq_cd_scan u_scan (
        .clk              (clk),
        .rst_n            (rst_n),
        .start            (start),
        .start_state      (scan_state),
        .slot_cycle       (slot_cycle),
        .slot_count       (cycle_reg),
        .budget           (budget),
        .halt             (state_killed[active_state]),
        .halt_load        (front_killed),
        .clear_states     (clear_states),
        .active_state     (active_state),
        .done_states      (done_states),
        .restored         (restored),
        .job_k            (front_k_reg),
        .job_cell         (front_cell_reg),
        .job_grid         (front_grid_reg),
        .best_theta       (best_theta),
        .best_rho         (best_rho),
        .best_bias        (best_bias),
        .geo_rd_en        (geo_rd_en),
        .geo_rd_sat       (geo_rd_sat),
        .geo_rd_word      (geo_rd_word),
        .weight_busy      (weight_busy),
        .weight_rd_en     (weight_rd_en),
        .weight_rd_sat    (weight_rd_sat),
        .weight_rd_word   (weight_rd_word),
        .patch_valid      (weight_write && weight_state == front_state_reg),
        .patch_sat        (weight_sat),
        .patch_word       ({weight_recip, weight_exp}),
        .issue_valid      (issue_valid),
        .issue_replay     (issue_replay),
        .issue_first      (issue_first),
        .issue_last       (issue_last),
        .issue_q          (issue_q),
        .issue_bias_first (issue_bias_first),
        .issue_bias_second(issue_bias_second),
        .issue_fine       (issue_fine),
        .issue_discard    (issue_discard),
        .issue_theta      (issue_theta),
        .issue_rho        (issue_rho),
        .lane_active      (lane_active),
        .lane_cell        (lane_cell),
        .lane_base        (lane_base),
        .lane_weight      (lane_weight),
        .lane_shift       (lane_shift)
    );

    // LANES
    wire [2*LANES*CW-1:0] lane_contrib;
    wire [2*LANES*19-1:0] lane_phase;
    wire [2*LANES*ACC_W-1:0] lane_value;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            brq_cd_lane u_lane (
                .clk           (clk),
                .rst_n         (rst_n),
                .in_valid      (issue_valid),
                .in_q          (issue_q),
                .in_bias_first (issue_bias_first),
                .in_bias_second(issue_bias_second),
                .sat_active    (lane_active[lane*4+:4]),
                .sat_cell      (lane_cell[lane*4*`BRQ_CELL_W+:4*`BRQ_CELL_W]),
                .sat_base      (lane_base[lane*4*`BRQ_CD_TAU_W+:4*`BRQ_CD_TAU_W]),
                .sat_weight    (lane_weight[lane*4*`BRQ_CD_W_W+:4*`BRQ_CD_W_W]),
                .sat_shift     (lane_shift[lane*4*`BRQ_CD_MEXP_W+:4*`BRQ_CD_MEXP_W]),
                .bank_rd_valid (bank_rd_valid[lane]),
                .bank_rd_cell  (bank_rd_cell[lane*`BRQ_CELL_W+:`BRQ_CELL_W]),
                .bank_rd_row   (bank_rd_row[lane*(`BRQ_PHASE_W-3)+:`BRQ_PHASE_W-3]),
                .bank_rd_data  (bank_rd_data[lane*16*ACC_W+:16*ACC_W]),
                .out_contrib   (lane_contrib[lane*2*CW+:2*CW]),
                .out_phase     (lane_phase[lane*2*19+:2*19]),
                .out_value     (lane_value[lane*2*ACC_W+:2*ACC_W])
            );
        end
    endgenerate

    // LISTS AND SATELLITE WORDS
    wire finished_valid;
    wire [3:0] finished_state;
    wire tail_mem_busy;
    wire tail_mem_en;
    wire tail_mem_we;
    wire [7:0] tail_mem_addr;
    wire [255:0] tail_mem_wdata;
    wire [255:0] result_rdata;

    brq_cd_tail u_tail (
        .clk              (clk),
        .rst_n            (rst_n),
        .issue_valid      (issue_valid),
        .issue_replay     (issue_replay),
        .issue_first      (issue_first),
        .issue_last       (issue_last),
        .issue_q          (issue_q),
        .issue_fine       (issue_fine),
        .issue_discard    (issue_discard),
        .issue_theta      (issue_theta),
        .issue_rho        (issue_rho),
        .issue_bias_first (issue_bias_first),
        .issue_bias_second(issue_bias_second),
        .lane_contrib     (lane_contrib),
        .lane_phase       (lane_phase),
        .lane_value       (lane_value),
        .budget           (budget),
        .load             (restored && !front_killed),
        .load_state       (front_state_reg),
        .load_ntop        (front_grid_reg[`BRQ_G0_NTOP]),
        .load_k           (front_k_reg),
        .load_cell        (front_cell_reg),
        .state_killed     (state_killed),
        .clear_states     (clear_states),
        .done_states      (done_states),
        .finished_valid   (finished_valid),
        .finished_state   (finished_state),
        .best_theta       (best_theta),
        .best_rho         (best_rho),
        .best_bias        (best_bias),
        .mem_busy         (tail_mem_busy),
        .mem_en           (tail_mem_en),
        .mem_we           (tail_mem_we),
        .mem_addr         (tail_mem_addr),
        .mem_wdata        (tail_mem_wdata),
        .mem_rdata        (result_rdata)
    );

    // RESULT MEMORY
    wire out_mem_en;
    wire [7:0] out_mem_addr;

    brq_ram_sp #(
        .DEPTH(256),
        .WIDTH(256)
    ) u_result_mem (
        .clk  (clk),
        .en   (tail_mem_en || out_mem_en),
        .we   (tail_mem_we),
        .addr (tail_mem_en ? tail_mem_addr : out_mem_addr),
        .wdata(tail_mem_wdata),
        .rdata(result_rdata)
    );

    // HAND-OFF
    brq_cd_out u_out (
        .clk           (clk),
        .rst_n         (rst_n),
        .finished_valid(finished_valid),
        .finished_state(finished_state),
        .state_killed  (state_killed),
        .table_job     (table_job),
        .table_k       (table_k),
        .mem_busy      (tail_mem_busy),
        .mem_en        (out_mem_en),
        .mem_addr      (out_mem_addr),
        .mem_rdata     (result_rdata),
        .m_res_valid   (m_res_valid),
        .m_res_ready   (m_res_ready),
        .m_res_data    (m_res_data),
        .m_res_last    (m_res_last),
        .m_res_ctx     (m_res_ctx),
        .m_res_job     (m_res_job),
        .done_valid    (handoff_done),
        .done_state    (handoff_state)
    );

endmodule

// Detection of the strongest code and Doppler peaks of each satellite.
`include "brq_defs.vh"

module brq_det (
    input wire clk,
    input wire rst_n,

    // FINAL PASS
    input wire                         s_valid,
    input wire                         s_first,
    input wire                         s_last,
    input wire [       `BRQ_TAG_W-1:0] s_tag,
    input wire [  `BRQ_LANE_ACC_W-1:0] s_data,
    input wire [`BRQ_LANE_PHASE_W-1:0] s_phase,
    input wire [      `BRQ_AEXP_W-1:0] s_aexp,
    input wire                         s_sat,

    // READS OF THE PREVIOUS CELL
    output wire                    rd_valid,
    output wire [ `BRQ_CELL_W-1:0] rd_cell,
    output wire [`BRQ_PHASE_W-1:0] rd_phase,
    input  wire                    rd_rsp_valid,
    input  wire [  `BRQ_ACC_W-1:0] rd_rsp_data,

    // JOB KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // RESULTS
    output wire                     m_res_valid,
    input  wire                     m_res_ready,
    output wire [  `BRQ_AXI_DW-1:0] m_res_data,
    output wire                     m_res_last,
    output wire [   `BRQ_CTX_W-1:0] m_res_ctx,
    output wire [   `BRQ_JOB_W-1:0] m_res_job,
    output wire                     m_res_cd,
    output wire [`BRQ_RESBUF_W-1:0] res_space,

    // CELL MEANS OF CD JOBS
    output wire                  mean_valid,
    output wire [`BRQ_CTX_W-1:0] mean_ctx,
    output wire [`BRQ_JOB_W-1:0] mean_job,
    output wire [`BRQ_SAT_W-1:0] mean_ord,
    output wire [`BRQ_ACC_W-1:0] mean_value
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam KEY_W = 1 + ACC_W + PHASE_W;
    localparam PAIR_W = `BRQ_CTX_W + `BRQ_JOB_W;  // {ctx, job}
    localparam PAIRS = `BRQ_NCTX * `BRQ_NJOB;
    localparam KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;
    localparam RESULTS = `BRQ_NRESBUF;

    integer index;

    function hits;
        input [`BRQ_CTX_W-1:0] ctx;
        input [`BRQ_JOB_W-1:0] job;
        input [KILL_W-1:0] request;  // {valid, ctx, jobs}
        reg [`BRQ_NJOB-1:0] jobs;
        begin
            jobs = request[`BRQ_NJOB-1:0];
            hits = request[KILL_W-1] && request[`BRQ_NJOB+:`BRQ_CTX_W] == ctx && jobs[job];
        end
    endfunction

    wire [KILL_W-1:0] kill = {kill_valid, kill_ctx, kill_jobs};

    // GENERATIONS
    reg  [ PAIRS-1:0] gen_reg;
    reg  [ PAIRS-1:0] flip;

    always @(*) begin
        for (index = 0; index < PAIRS; index = index + 1) begin
            flip[index] = hits(index[PAIR_W-1:`BRQ_JOB_W], index[`BRQ_JOB_W-1:0], kill);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            gen_reg <= {PAIRS{1'b0}};
        end else begin
            gen_reg <= gen_reg ^ flip;
        end
    end

    // INPUT
    reg                         in_valid_reg;
    reg                         in_first_reg;
    reg                         in_last_reg;
    reg                         in_sat_reg;
    reg [       `BRQ_TAG_W-1:0] in_tag_reg;
    reg [      `BRQ_AEXP_W-1:0] in_aexp_reg;
    reg [  `BRQ_LANE_ACC_W-1:0] in_data_reg;
    reg [`BRQ_LANE_PHASE_W-1:0] in_phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_valid_reg <= 1'b0;
            in_first_reg <= 1'b0;
            in_last_reg  <= 1'b0;
        end else begin
            in_valid_reg <= s_valid;
            in_first_reg <= s_valid && s_first;
            in_last_reg  <= s_valid && s_last;
        end
    end

    always @(posedge clk) begin
        in_data_reg  <= s_data;
        in_phase_reg <= s_phase;
        in_sat_reg   <= s_sat;
        if (s_valid && s_first) begin
            in_tag_reg  <= s_tag;
            in_aexp_reg <= s_aexp;
        end
    end

    // PASS TRACKING
    // A pass of an older generation, or whose job is killed while it streams or before its peaks
    // are out, makes no event. The accumulator drops such passes too, but the word it sends in the
    // cycle of a kill still arrives here, and it may be the first of a pass.
    reg cut_reg;
    reg end_cut_reg;
    reg [`BRQ_TAG_W-1:0] end_tag_reg;
    reg [`BRQ_AEXP_W-1:0] end_aexp_reg;
    reg end_sat_reg;
    reg [ACC_W-1:0] end_mean_reg;

    // The kill is matched with the tag itself, which keeps the pair decode of flip off the
    // reservation.
    wire [PAIR_W-1:0] in_pair = {in_tag_reg[`BRQ_TAG_CTX], in_tag_reg[`BRQ_TAG_JOB]};
    wire in_stale = in_tag_reg[`BRQ_TAG_GEN] != gen_reg[in_pair] || hits(
        in_tag_reg[`BRQ_TAG_CTX], in_tag_reg[`BRQ_TAG_JOB], kill
    );
    wire cut_now = (in_first_reg ? 1'b0 : cut_reg) || (in_valid_reg && in_stale);

    always @(posedge clk) begin
        if (!rst_n) begin
            cut_reg     <= 1'b0;
            end_cut_reg <= 1'b0;
        end else begin
            if (in_valid_reg) begin
                cut_reg <= cut_now;
            end else if (flip[in_pair]) begin
                cut_reg <= 1'b1;
            end
            if (in_last_reg) begin
                end_cut_reg <= cut_now;
            end else if (hits(end_tag_reg[`BRQ_TAG_CTX], end_tag_reg[`BRQ_TAG_JOB], kill)) begin
                end_cut_reg <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (in_last_reg) begin
            end_tag_reg  <= in_tag_reg;
            end_aexp_reg <= in_aexp_reg;
            end_sat_reg  <= in_sat_reg;
        end
    end

    // MEAN
    wire             mean_done;
    wire [ACC_W-1:0] mean;

    brq_det_mean u_mean (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(in_valid_reg),
        .s_first(in_first_reg),
        .s_last (in_last_reg),
        .s_data (in_data_reg),
        .m_valid(mean_done),
        .m_mean (mean)
    );

    always @(posedge clk) begin
        if (mean_done) begin
            end_mean_reg <= mean;
        end
    end

    // MEANS TO CD
    // The cell's ordinal is its satellite, because a CD job has one cell per satellite. A pass
    // that was cut or whose job is killed by now sends nothing.
    wire [`BRQ_CELL_W-1:0] end_ord = end_tag_reg[`BRQ_TAG_ORD];
    wire unused_ord = end_ord[`BRQ_CELL_W-1];

    reg mean_valid_reg;
    reg [`BRQ_CTX_W-1:0] mean_ctx_reg;
    reg [`BRQ_JOB_W-1:0] mean_job_reg;
    reg [`BRQ_SAT_W-1:0] mean_ord_reg;
    reg [ACC_W-1:0] mean_value_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            mean_valid_reg <= 1'b0;
        end else begin
            mean_valid_reg <= mean_done && end_tag_reg[`BRQ_TAG_CD] && !end_cut_reg &&
                !hits(end_tag_reg[`BRQ_TAG_CTX], end_tag_reg[`BRQ_TAG_JOB], kill);
        end
    end

    always @(posedge clk) begin
        if (mean_done) begin
            mean_ctx_reg   <= end_tag_reg[`BRQ_TAG_CTX];
            mean_job_reg   <= end_tag_reg[`BRQ_TAG_JOB];
            mean_ord_reg   <= end_ord[`BRQ_SAT_W-1:0];
            mean_value_reg <= mean;
        end
    end

    assign mean_valid = mean_valid_reg;
    assign mean_ctx   = mean_ctx_reg;
    assign mean_job   = mean_job_reg;
    assign mean_ord   = mean_ord_reg;
    assign mean_value = mean_value_reg;

    // PEAKS
    wire               kept_valid;
    wire [4*KEY_W-1:0] kept_key;
    wire [8*ACC_W-1:0] kept_data;

    brq_det_peaks u_peaks (
        .clk      (clk),
        .rst_n    (rst_n),
        .s_valid  (in_valid_reg),
        .s_discard(cut_reg && !in_first_reg),
        .s_first  (in_first_reg),
        .s_last   (in_last_reg),
        .s_data   (in_data_reg),
        .s_phase  (in_phase_reg),
        .m_valid  (kept_valid),
        .m_key    (kept_key),
        .m_data   (kept_data)
    );

    // DOPPLER NEIGHBOURS FROM THE STREAM
    wire [`BRQ_CTX_W-1:0] look_ctx;
    wire [           3:0] target_valid;
    wire [ 4*PHASE_W-1:0] target_index;
    wire                  high_valid;
    wire [   4*ACC_W-1:0] high_value;

    brq_det_capture u_capture (
        .clk         (clk),
        .rst_n       (rst_n),
        .s_valid     (in_valid_reg),
        .s_first     (in_first_reg),
        .s_last      (in_last_reg),
        .s_ctx       (in_tag_reg[`BRQ_TAG_CTX]),
        .s_data      (in_data_reg),
        .s_base      (in_phase_reg[PHASE_W-1:0]),
        .look_ctx    (look_ctx),
        .target_valid(target_valid),
        .target_index(target_index),
        .m_valid     (high_valid),
        .m_value     (high_value)
    );

    // CELL DECISIONS
    wire                        job_valid;
    wire [     `BRQ_AREA_W-1:0] job_area;
    wire [      `BRQ_CTX_W-1:0] job_ctx;
    wire [      `BRQ_JOB_W-1:0] job_job;
    wire                        job_gen;
    wire [        `BRQ_SAT_W:0] job_nsat;
    wire                        job_sat;
    wire [     `BRQ_AEXP_W-1:0] job_aexp;
    wire                        job_cd;
    wire                        area_rd_valid;
    wire [    `BRQ_AREA_AW-1:0] area_rd_addr;
    wire                        area_rd_grant;
    wire [`BRQ_PEAK_DATA_W-1:0] area_rd_data;
    wire                        free_valid;
    wire [     `BRQ_AREA_W-1:0] free_area;

    brq_det_back #(
        .RESULTS(RESULTS)
    ) u_back (
        .clk(clk),
        .rst_n(rst_n),
        .ev_valid(kept_valid && !end_cut_reg && !hits(
            end_tag_reg[`BRQ_TAG_CTX], end_tag_reg[`BRQ_TAG_JOB], kill
        )),
        .ev_tag(end_tag_reg),
        .ev_aexp(end_aexp_reg),
        .ev_sat(end_sat_reg),
        .ev_mean(end_mean_reg),
        .ev_key(kept_key),
        .ev_data(kept_data),
        .gh_valid(high_valid),
        .gh_value(high_value),
        .look_ctx(look_ctx),
        .target_valid(target_valid),
        .target_index(target_index),
        .rd_valid(rd_valid),
        .rd_cell(rd_cell),
        .rd_phase(rd_phase),
        .rd_rsp_valid(rd_rsp_valid),
        .rd_rsp_data(rd_rsp_data),
        .kill_valid(kill_valid),
        .kill_ctx(kill_ctx),
        .kill_jobs(kill_jobs),
        .job_valid(job_valid),
        .job_area(job_area),
        .job_ctx(job_ctx),
        .job_job(job_job),
        .job_gen(job_gen),
        .job_nsat(job_nsat),
        .job_sat(job_sat),
        .job_aexp(job_aexp),
        .job_cd(job_cd),
        .area_rd_valid(area_rd_valid),
        .area_rd_addr(area_rd_addr),
        .area_rd_grant(area_rd_grant),
        .area_rd_data(area_rd_data),
        .free_valid(free_valid),
        .free_area(free_area)
    );

    // HAND-OFF
    brq_det_out #(
        .RESULTS(RESULTS)
    ) u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .job_valid    (job_valid),
        .job_area     (job_area),
        .job_ctx      (job_ctx),
        .job_job      (job_job),
        .job_gen      (job_gen),
        .job_nsat     (job_nsat),
        .job_sat      (job_sat),
        .job_aexp     (job_aexp),
        .job_cd       (job_cd),
        .reserve_valid(in_first_reg && in_tag_reg[`BRQ_TAG_JLAST] && !cut_now),
        .reserve_ctx  (in_tag_reg[`BRQ_TAG_CTX]),
        .reserve_job  (in_tag_reg[`BRQ_TAG_JOB]),
        .area_rd_valid(area_rd_valid),
        .area_rd_addr (area_rd_addr),
        .area_rd_grant(area_rd_grant),
        .area_rd_data (area_rd_data),
        .free_valid   (free_valid),
        .free_area    (free_area),
        .kill_valid   (kill_valid),
        .kill_ctx     (kill_ctx),
        .kill_jobs    (kill_jobs),
        .pair_gen     (gen_reg),
        .m_res_valid  (m_res_valid),
        .m_res_ready  (m_res_ready),
        .m_res_data   (m_res_data),
        .m_res_last   (m_res_last),
        .m_res_ctx    (m_res_ctx),
        .m_res_job    (m_res_job),
        .m_res_cd     (m_res_cd),
        .res_space    (res_space)
    );

endmodule

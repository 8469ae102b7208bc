// Per-cell decisions of detection: Doppler neighbours, candidates, refinement and ranking.
`include "brq_defs.vh"

module brq_det_back #(
    parameter RESULTS = 8
) (
    input wire clk,
    input wire rst_n,

    // CELL EVENT
    input wire                                     ev_valid,
    input wire [                   `BRQ_TAG_W-1:0] ev_tag,
    input wire [                  `BRQ_AEXP_W-1:0] ev_aexp,
    input wire                                     ev_sat,
    input wire [                   `BRQ_ACC_W-1:0] ev_mean,
    input wire [4*(1+`BRQ_ACC_W+`BRQ_PHASE_W)-1:0] ev_key,
    input wire [                 8*`BRQ_ACC_W-1:0] ev_data,

    // NEIGHBOURS CAPTURED FROM THIS CELL FOR THE PENDING CELL
    input wire                    gh_valid,
    input wire [4*`BRQ_ACC_W-1:0] gh_value,

    // CAPTURE TARGETS
    input  wire [    `BRQ_CTX_W-1:0] look_ctx,
    output wire [               3:0] target_valid,
    output wire [4*`BRQ_PHASE_W-1:0] target_index,

    // DETECTION READS
    output wire                    rd_valid,
    output wire [ `BRQ_CELL_W-1:0] rd_cell,
    output wire [`BRQ_PHASE_W-1:0] rd_phase,
    input  wire                    rd_rsp_valid,
    input  wire [  `BRQ_ACC_W-1:0] rd_rsp_data,

    // JOB KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // FINISHED JOBS
    output wire                   job_valid,
    output wire [            3:0] job_area,
    output wire [ `BRQ_CTX_W-1:0] job_ctx,
    output wire [ `BRQ_JOB_W-1:0] job_job,
    output wire                   job_gen,
    output wire [   `BRQ_SAT_W:0] job_nsat,
    output wire                   job_sat,
    output wire [`BRQ_AEXP_W-1:0] job_aexp,

    // RESULT AREAS
    input  wire        area_rd_valid,
    input  wire [ 9:0] area_rd_addr,
    output wire        area_rd_grant,
    output wire [79:0] area_rd_data,
    input  wire        free_valid,
    input  wire [ 3:0] free_area
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam HALF_W = ACC_W / 2;
    localparam NCTX = `BRQ_NCTX;
    localparam JOB_W = `BRQ_JOB_W;
    localparam KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;
    localparam KEY_W = 1 + ACC_W + PHASE_W;
    localparam ENTRY_W = 91;
    localparam SORT_W = 41;
    localparam AREAS = NCTX + RESULTS;
    localparam PEND_W = 294;
    localparam PEAK_W = 66;

    // STATES
    localparam [3:0] S_IDLE = 4'd0;
    localparam [3:0] S_READ = 4'd1;
    localparam [3:0] S_WAIT = 4'd2;
    localparam [3:0] S_TEST = 4'd3;
    localparam [3:0] S_DIVIDE = 4'd4;
    localparam [3:0] S_COLLECT = 4'd5;
    localparam [3:0] S_LOAD = 4'd6;
    localparam [3:0] S_RANK = 4'd7;
    localparam [3:0] S_STORE = 4'd8;
    localparam [3:0] S_FINISH = 4'd9;

    genvar peak;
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

    // Split compare: {a > b, a == b} from the halves, joined in the next stage.
    function [3:0] halves;
        input [ACC_W-1:0] a;
        input [ACC_W-1:0] b;
        begin
            halves = {
                a[ACC_W-1:HALF_W] > b[ACC_W-1:HALF_W],
                a[ACC_W-1:HALF_W] == b[ACC_W-1:HALF_W],
                a[HALF_W-1:0] > b[HALF_W-1:0],
                a[HALF_W-1:0] == b[HALF_W-1:0]
            };
        end
    endfunction

    function wins;
        input [3:0] part;
        input tie;
        begin
            wins = part[3] || (part[2] && (part[1] || (tie && part[0])));
        end
    endfunction

    reg  [                 3:0] state_reg;
    reg  [                 3:0] step_reg;

    wire                        idle = state_reg == S_IDLE;
    wire                        start = idle && ev_valid;

    // EVENT FIELDS
    // The tag travels whole, and only its detection fields are used here.
    wire                        unused_tag = ^ev_tag;
    wire [      `BRQ_CTX_W-1:0] tag_ctx = ev_tag[`BRQ_TAG_CTX];
    wire [           JOB_W-1:0] tag_job = ev_tag[`BRQ_TAG_JOB];
    wire                        tag_dlo = ev_tag[`BRQ_TAG_DLO];
    wire [     `BRQ_CELL_W-1:0] tag_ord = ev_tag[`BRQ_TAG_ORD];

    reg  [      `BRQ_CTX_W-1:0] ctx_reg;
    reg  [           JOB_W-1:0] job_reg;
    reg                         gen_reg;
    reg  [     `BRQ_CELL_W-1:0] ord_reg;
    reg  [      `BRQ_SAT_W-1:0] sat_index_reg;
    reg                         dlo_reg;
    reg                         dhi_reg;
    reg                         jlast_reg;
    reg  [      `BRQ_THR_W-1:0] thr_reg;
    reg  [     `BRQ_AEXP_W-1:0] aexp_reg;
    reg                         job_sat_reg;
    reg  [           ACC_W-1:0] mean_reg;
    reg  [                 3:0] kept_valid_reg;
    reg  [         4*ACC_W-1:0] kept_value_reg;
    reg  [       4*PHASE_W-1:0] kept_index_reg;
    reg  [         4*ACC_W-1:0] kept_below_reg;
    reg  [         4*ACC_W-1:0] kept_after_reg;
    reg                         killed_reg;

    // PER-CONTEXT STATE
    reg  [            NCTX-1:0] pend_valid_reg;
    reg  [      NCTX*JOB_W-1:0] pend_job_reg;
    reg  [NCTX*`BRQ_CELL_W-1:0] pend_cell_reg;
    reg  [          4*NCTX-1:0] pend_peak_reg;
    reg  [  NCTX*4*PHASE_W-1:0] pend_index_reg;
    reg  [            NCTX-1:0] area_valid_reg;
    reg  [      NCTX*JOB_W-1:0] area_job_reg;
    reg  [          NCTX*4-1:0] area_id_reg;
    reg  [           AREAS-1:0] free_reg;

    assign target_valid = pend_valid_reg[look_ctx] ? pend_peak_reg[look_ctx*4+:4] : 4'd0;
    assign target_index = pend_index_reg[look_ctx*4*PHASE_W+:4*PHASE_W];

    // Previous cell of this event, taken at the start.
    reg prev_reg;
    reg [`BRQ_CELL_W-1:0] prev_cell_reg;
    reg [3:0] prev_peak_reg;
    reg [4*PHASE_W-1:0] prev_index_reg;
    reg [3:0] area_reg;

    wire ev_prev = pend_valid_reg[tag_ctx] && pend_job_reg[tag_ctx*JOB_W+:JOB_W] == tag_job && !tag_dlo;
    wire own_area = area_valid_reg[tag_ctx] && area_job_reg[tag_ctx*JOB_W+:JOB_W] == tag_job;

    reg [3:0] alloc;
    reg alloc_ok;

    always @(*) begin
        alloc    = 4'd0;
        alloc_ok = 1'b0;
        for (index = AREAS - 1; index >= 0; index = index - 1) begin
            if (free_reg[index]) begin
                alloc    = index[3:0];
                alloc_ok = 1'b1;
            end
        end
    end

    wire new_job = tag_ord == {`BRQ_CELL_W{1'b0}};
    wire start_lost = hits(tag_ctx, tag_job, kill) || (new_job ? !alloc_ok : !own_area);

    always @(posedge clk) begin
        if (start) begin
            ctx_reg        <= tag_ctx;
            job_reg        <= tag_job;
            gen_reg        <= ev_tag[`BRQ_TAG_GEN];
            ord_reg        <= tag_ord;
            sat_index_reg  <= ev_tag[`BRQ_TAG_SAT];
            dlo_reg        <= tag_dlo;
            dhi_reg        <= ev_tag[`BRQ_TAG_DHI];
            jlast_reg      <= ev_tag[`BRQ_TAG_JLAST];
            thr_reg        <= ev_tag[`BRQ_TAG_THR];
            aexp_reg       <= ev_aexp;
            job_sat_reg    <= ev_sat;
            mean_reg       <= ev_mean;
            prev_reg       <= ev_prev;
            prev_cell_reg  <= pend_cell_reg[tag_ctx*`BRQ_CELL_W+:`BRQ_CELL_W];
            prev_peak_reg  <= pend_peak_reg[tag_ctx*4+:4];
            prev_index_reg <= pend_index_reg[tag_ctx*4*PHASE_W+:4*PHASE_W];
            area_reg       <= new_job ? alloc : area_id_reg[tag_ctx*4+:4];
            for (index = 0; index < 4; index = index + 1) begin
                kept_valid_reg[index] <= ev_key[index*KEY_W+KEY_W-1];
                kept_value_reg[index*ACC_W+:ACC_W] <= ev_key[index*KEY_W+PHASE_W+:ACC_W];
                kept_index_reg[index*PHASE_W+:PHASE_W] <= ~ev_key[index*KEY_W+:PHASE_W];
                kept_below_reg[index*ACC_W+:ACC_W] <= ev_data[index*2*ACC_W+:ACC_W];
                kept_after_reg[index*ACC_W+:ACC_W] <= ev_data[index*2*ACC_W+ACC_W+:ACC_W];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            killed_reg <= 1'b0;
        end else if (start) begin
            killed_reg <= start_lost;
        end else if (!idle && hits(ctx_reg, job_reg, kill)) begin
            killed_reg <= 1'b1;
        end
    end

    // CONTEXT BOOKKEEPING
    // A kill in the same cycle as an event start of the same job wins.
    wire start_keep = start && !start_lost;

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_valid_reg <= {NCTX{1'b0}};
            pend_job_reg   <= {(NCTX * JOB_W) {1'b0}};
            pend_cell_reg  <= {(NCTX * `BRQ_CELL_W) {1'b0}};
            pend_peak_reg  <= {(4 * NCTX) {1'b0}};
            area_valid_reg <= {NCTX{1'b0}};
            area_job_reg   <= {(NCTX * JOB_W) {1'b0}};
            area_id_reg    <= {(NCTX * 4) {1'b0}};
            free_reg       <= {AREAS{1'b1}};
        end else begin
            if (start_keep) begin
                pend_valid_reg[tag_ctx] <= !ev_tag[`BRQ_TAG_DHI];
                pend_job_reg[tag_ctx*JOB_W+:JOB_W] <= tag_job;
                pend_cell_reg[tag_ctx*`BRQ_CELL_W+:`BRQ_CELL_W] <= ev_tag[`BRQ_TAG_CELL];
                for (index = 0; index < 4; index = index + 1) begin
                    pend_peak_reg[tag_ctx*4+index] <= ev_key[index*KEY_W+KEY_W-1];
                end
                if (new_job) begin
                    area_valid_reg[tag_ctx]            <= 1'b1;
                    area_job_reg[tag_ctx*JOB_W+:JOB_W] <= tag_job;
                    area_id_reg[tag_ctx*4+:4]          <= alloc;
                    free_reg[alloc]                    <= 1'b0;
                end
            end

            if (state_reg == S_FINISH && jlast_reg && !killed_reg) begin
                area_valid_reg[ctx_reg] <= 1'b0;
            end

            if (free_valid) begin
                free_reg[free_area] <= 1'b1;
            end

            if (kill_valid) begin
                if (pend_valid_reg[kill_ctx] && kill_jobs[pend_job_reg[kill_ctx*JOB_W+:JOB_W]]) begin
                    pend_valid_reg[kill_ctx] <= 1'b0;
                end
                if (area_valid_reg[kill_ctx] && kill_jobs[area_job_reg[kill_ctx*JOB_W+:JOB_W]]) begin
                    area_valid_reg[kill_ctx] <= 1'b0;
                    free_reg[area_id_reg[kill_ctx*4+:4]] <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (start_keep) begin
            pend_index_reg[tag_ctx*4*PHASE_W+:4*PHASE_W] <= ~{
                ev_key[3*KEY_W+:PHASE_W],
                ev_key[2*KEY_W+:PHASE_W],
                ev_key[1*KEY_W+:PHASE_W],
                ev_key[0*KEY_W+:PHASE_W]
            };
        end
    end

    // PENDING CELL RECORDS
    // Per context: ordinal, first-cell flag, mean, then per kept peak the value, refined code
    // phase, detected bit and the value of the cell before it.
    reg  [PEND_W-1:0] pend_wdata;
    wire [PEND_W-1:0] pend_rdata;
    wire              pend_write = state_reg == S_FINISH && !dhi_reg && !killed_reg;

    brq_ram_sp #(
        .DEPTH(NCTX),
        .WIDTH(PEND_W)
    ) u_pend (
        .clk  (clk),
        .en   (start || pend_write),
        .we   (pend_write),
        .addr (start ? tag_ctx : ctx_reg),
        .wdata(pend_wdata),
        .rdata(pend_rdata)
    );

    reg [PEND_W-1:0] pend_reg;
    reg              pend_load_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_load_reg <= 1'b0;
        end else begin
            pend_load_reg <= start;
        end
    end

    always @(posedge clk) begin
        if (pend_load_reg) begin
            pend_reg <= pend_rdata;
        end
    end

    wire [`BRQ_CELL_W-1:0] pend_ord = pend_reg[4:0];
    wire                   pend_dlo = pend_reg[5];
    wire [      ACC_W-1:0] pend_mean = pend_reg[29:6];

    // READS OF THE PREVIOUS CELL
    // Four reads in four cycles right after the event, answered three cycles later in order.
    reg                    read_reg;
    reg  [            1:0] read_count_reg;
    reg  [    4*ACC_W-1:0] low_reg;
    reg  [            2:0] answers_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_reg    <= 1'b0;
            answers_reg <= 3'd0;
        end else begin
            read_reg <= (start && ev_prev) || (read_reg && read_count_reg != 2'd3);
            if (start) begin
                answers_reg <= 3'd0;
            end else if (rd_rsp_valid) begin
                answers_reg <= answers_reg + 3'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            read_count_reg <= 2'd0;
        end else if (read_reg) begin
            read_count_reg <= read_count_reg + 2'd1;
        end
        if (rd_rsp_valid) begin
            low_reg[answers_reg[1:0]*ACC_W+:ACC_W] <= rd_rsp_data;
        end
    end

    assign rd_valid = read_reg;
    assign rd_cell  = prev_cell_reg;
    assign rd_phase = kept_index_reg[read_count_reg*PHASE_W+:PHASE_W];

    // NEIGHBOURS FROM THIS CELL
    reg               high_ready_reg;
    reg [4*ACC_W-1:0] high_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            high_ready_reg <= 1'b0;
        end else if (start) begin
            high_ready_reg <= 1'b0;
        end else if (gh_valid) begin
            high_ready_reg <= 1'b1;
        end
        if (gh_valid) begin
            high_reg <= gh_value;
        end
    end

    // THRESHOLD PRODUCT mean times THR, IN FOUR STAGES
    // The limit is needed in the first test cycle, at least seven cycles after the start.
    reg [15:0] thr_part_reg[0:3];  // {mean half, THR nibble}: 00, 01, 10, 11
    reg [19:0] thr_low_reg;
    reg [19:0] thr_high_reg;
    reg [11:0] thr_sum_low_reg;
    reg [12:0] thr_mid_reg;
    reg [7:0] thr_top_reg;
    reg [31:0] limit_reg;

    always @(posedge clk) begin
        thr_part_reg[0] <= mean_reg[11:0] * thr_reg[3:0];
        thr_part_reg[1] <= mean_reg[11:0] * thr_reg[7:4];
        thr_part_reg[2] <= mean_reg[23:12] * thr_reg[3:0];
        thr_part_reg[3] <= mean_reg[23:12] * thr_reg[7:4];
        thr_low_reg <= {thr_part_reg[1] + {4'd0, thr_part_reg[0][15:4]}, thr_part_reg[0][3:0]};
        thr_high_reg <= {thr_part_reg[3] + {4'd0, thr_part_reg[2][15:4]}, thr_part_reg[2][3:0]};
        thr_sum_low_reg <= thr_low_reg[11:0];
        thr_mid_reg <= {1'b0, thr_high_reg[11:0]} + {5'd0, thr_low_reg[19:12]};
        thr_top_reg <= thr_high_reg[19:12];
        limit_reg <= {thr_top_reg + {7'd0, thr_mid_reg[12]}, thr_mid_reg[11:0], thr_sum_low_reg};
    end

    // CANDIDATE TESTS
    // In the first test cycle every compare is split into halves, in the second they join.
    reg  [    4*4-1:0] cur_low_reg;  // value against the previous cell
    reg  [    4*4-1:0] pend_low_reg;  // pending value against its previous cell
    reg  [    4*4-1:0] pend_high_reg;  // pending value against this cell
    reg  [    4*4-1:0] detect_reg;  // 16 value against mean times THR, per half of 32 bits
    reg  [        3:0] cur_cand_reg;
    reg  [        3:0] pend_cand_reg;
    reg  [        3:0] detected_reg;

    wire [4*ACC_W-1:0] pend_value;
    wire [   4*17-1:0] pend_phase;
    wire [        3:0] pend_detected;
    wire [4*ACC_W-1:0] pend_low;

    generate
        for (peak = 0; peak < 4; peak = peak + 1) begin : g_test
            wire [PEAK_W-1:0] record = pend_reg[30+peak*PEAK_W+:PEAK_W];
            wire [ACC_W-1:0] value = kept_value_reg[peak*ACC_W+:ACC_W];
            wire [31:0] scaled = {4'd0, value, 4'd0};

            assign pend_value[peak*ACC_W+:ACC_W] = record[23:0];
            assign pend_phase[peak*17+:17]       = record[40:24];
            assign pend_detected[peak]           = record[41];
            assign pend_low[peak*ACC_W+:ACC_W]   = record[65:42];

            always @(posedge clk) begin
                if (state_reg == S_TEST && step_reg == 4'd0) begin
                    cur_low_reg[peak*4+:4] <= halves(value, low_reg[peak*ACC_W+:ACC_W]);
                    pend_low_reg[peak*4+:4] <= halves(record[23:0], record[65:42]);
                    pend_high_reg[peak*4+:4] <= halves(record[23:0], high_reg[peak*ACC_W+:ACC_W]);
                    detect_reg[peak*4+:4] <= {
                        scaled[31:16] > limit_reg[31:16],
                        scaled[31:16] == limit_reg[31:16],
                        scaled[15:0] > limit_reg[15:0],
                        scaled[15:0] == limit_reg[15:0]
                    };
                end
                if (state_reg == S_TEST && step_reg == 4'd1) begin
                    cur_cand_reg[peak] <= kept_valid_reg[peak] && (!prev_reg || wins(
                        cur_low_reg[peak*4+:4], 1'b0
                    ));
                    pend_cand_reg[peak] <= prev_reg && prev_peak_reg[peak] && (pend_dlo || wins(
                        pend_low_reg[peak*4+:4], 1'b0
                    )) && wins(
                        pend_high_reg[peak*4+:4], 1'b1
                    );
                    detected_reg[peak] <= wins(detect_reg[peak*4+:4], 1'b0);
                end
            end
        end
    endgenerate

    // REFINEMENT
    // Divisions 0 to 3 give the pending candidates' Doppler offsets, 4 to 7 the code phase
    // offsets of this cell's kept peaks.
    wire div_pend = !step_reg[2];
    wire [1:0] div_peak = step_reg[1:0];
    wire       div_issue = state_reg == S_DIVIDE && (div_pend ?
        (pend_cand_reg[div_peak] && !pend_dlo) : kept_valid_reg[div_peak]);

    wire div_valid;
    wire [2:0] div_tag;
    wire [6:0] div_frac;

    brq_det_div #(
        .TAG_W(3)
    ) u_div (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(div_issue),
        .s_tag(step_reg[2:0]),
        .s_low(div_pend ? pend_low[div_peak*ACC_W+:ACC_W] : kept_below_reg[div_peak*ACC_W+:ACC_W]),
        .s_mid  (div_pend ? pend_value[div_peak*ACC_W+:ACC_W] : kept_value_reg[div_peak*ACC_W+:ACC_W]),
        .s_high(div_pend ? high_reg[div_peak*ACC_W+:ACC_W] : kept_after_reg[div_peak*ACC_W+:ACC_W]),
        .m_valid(div_valid),
        .m_tag(div_tag),
        .m_frac(div_frac)
    );

    reg [3:0] issued_reg;
    reg [3:0] returned_reg;
    reg [4*7-1:0] doppler_reg;
    reg [4*7-1:0] code_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            issued_reg   <= 4'd0;
            returned_reg <= 4'd0;
        end else if (start) begin
            issued_reg   <= 4'd0;
            returned_reg <= 4'd0;
        end else begin
            if (div_issue) begin
                issued_reg <= issued_reg + 4'd1;
            end
            if (div_valid) begin
                returned_reg <= returned_reg + 4'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (div_valid) begin
            if (div_tag[2]) begin
                code_reg[div_tag[1:0]*7+:7] <= div_frac;
            end else begin
                doppler_reg[div_tag[1:0]*7+:7] <= div_frac;
            end
        end
    end

    // ENTRIES
    // {index, mean, valid, edge, detected, Doppler, ordinal, phase, value}; an empty entry is zero.
    reg [8*ENTRY_W-1:0] fresh;
    reg [     4*17-1:0] code_phase;

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            code_phase[index*17+:17] = {
                kept_index_reg[index*PHASE_W+:PHASE_W] + {PHASE_W{code_reg[index*7+6]}},
                code_reg[index*7+:6]
            };
            fresh[index*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            if (pend_cand_reg[index]) begin
                fresh[index*ENTRY_W+:ENTRY_W] = {
                    prev_index_reg[index*PHASE_W+:PHASE_W],
                    pend_mean,
                    1'b1,
                    pend_dlo,
                    pend_detected[index],
                    pend_dlo ? 7'd0 : doppler_reg[index*7+:7],
                    pend_ord,
                    pend_phase[index*17+:17],
                    pend_value[index*ACC_W+:ACC_W]
                };
            end
            fresh[(4+index)*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            if (dhi_reg && cur_cand_reg[index]) begin
                fresh[(4+index)*ENTRY_W+:ENTRY_W] = {
                    kept_index_reg[index*PHASE_W+:PHASE_W],
                    mean_reg,
                    1'b1,
                    1'b1,
                    detected_reg[index],
                    7'd0,
                    ord_reg,
                    code_phase[index*17+:17],
                    kept_value_reg[index*ACC_W+:ACC_W]
                };
            end
        end
        pend_wdata = {PEND_W{1'b0}};
        pend_wdata[29:0] = {mean_reg, dlo_reg, ord_reg};
        for (index = 0; index < 4; index = index + 1) begin
            pend_wdata[30+index*PEAK_W+:PEAK_W] = {
                low_reg[index*ACC_W+:ACC_W],
                detected_reg[index],
                code_phase[index*17+:17],
                kept_value_reg[index*ACC_W+:ACC_W]
            };
        end
    end

    // SATELLITE LIST
    // The list of the satellite lives in its slot of the job's result area: loaded, ranked
    // against the pending candidates and then this cell's, and stored back.
    reg  [4*ENTRY_W-1:0] list_reg;
    wire [4*ENTRY_W-1:0] ranked;
    wire [ 4*SORT_W-1:0] ranked_key;
    reg  [8*ENTRY_W-1:0] rank_data;
    reg  [ 8*SORT_W-1:0] rank_key;

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            rank_data[index*ENTRY_W+:ENTRY_W] = list_reg[index*ENTRY_W+:ENTRY_W];
            rank_data[(4+index)*ENTRY_W+:ENTRY_W] = step_reg[3] ?
                fresh[(4+index)*ENTRY_W+:ENTRY_W] : fresh[index*ENTRY_W+:ENTRY_W];
        end
        for (index = 0; index < 8; index = index + 1) begin
            rank_key[index*SORT_W+:SORT_W] = {
                rank_data[index*ENTRY_W+55],
                rank_data[index*ENTRY_W+:ACC_W],
                ~rank_data[index*ENTRY_W+41+:5],
                ~rank_data[index*ENTRY_W+80+:PHASE_W]
            };
            if (!rank_data[index*ENTRY_W+55]) begin
                rank_key[index*SORT_W+:SORT_W] = {SORT_W{1'b0}};
            end
        end
    end

    wire unused_ranked_key = ^ranked_key;

    brq_det_top4 #(
        .KEY_W (SORT_W),
        .DATA_W(ENTRY_W)
    ) u_rank (
        .clk   (clk),
        .s_key (rank_key),
        .s_data(rank_data),
        .m_key (ranked_key),
        .m_data(ranked)
    );

    // RESULT AREAS
    // Address {area, satellite, rank}. Loads and stores of the list come first, and the hand-off
    // reads in any other cycle.
    localparam AREA_DEPTH = AREAS * 64;

    wire        list_read = state_reg == S_LOAD && step_reg < 4'd4 && !dlo_reg;
    wire        list_write = state_reg == S_STORE && !killed_reg;
    wire        busy_area = state_reg == S_LOAD || state_reg == S_STORE;
    wire [ 9:0] list_addr = {area_reg, sat_index_reg, step_reg[1:0]};
    wire [90:0] area_rdata;

    brq_ram_sp #(
        .DEPTH(AREA_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_area (
        .clk  (clk),
        .en   (list_read || list_write || (area_rd_valid && !busy_area)),
        .we   (list_write),
        .addr (busy_area ? list_addr : area_rd_addr),
        .wdata(list_reg[step_reg[1:0]*ENTRY_W+:ENTRY_W]),
        .rdata(area_rdata)
    );

    assign area_rd_grant = area_rd_valid && !busy_area;
    assign area_rd_data  = area_rdata[79:0];

    reg       list_load_reg;
    reg [1:0] list_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            list_load_reg <= 1'b0;
        end else begin
            list_load_reg <= list_read;
        end
        list_slot_reg <= step_reg[1:0];
    end

    always @(posedge clk) begin
        if (start) begin
            list_reg <= {(4 * ENTRY_W) {1'b0}};
        end else if (list_load_reg) begin
            list_reg[list_slot_reg*ENTRY_W+:ENTRY_W] <= area_rdata;
        end else if (state_reg == S_RANK && (step_reg == 4'd2 || step_reg == 4'd10)) begin
            list_reg <= ranked;
        end
    end

    // SEQUENCE
    wire reads_done = !prev_reg || (answers_reg == 3'd4 && !read_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg <= S_IDLE;
            step_reg  <= 4'd0;
        end else begin
            step_reg <= step_reg + 4'd1;
            case (state_reg)
                S_IDLE: begin
                    step_reg <= 4'd0;
                    if (ev_valid) begin
                        state_reg <= S_READ;
                    end
                end
                S_READ: begin
                    if (step_reg == 4'd5) begin
                        state_reg <= S_WAIT;
                    end
                end
                S_WAIT: begin
                    step_reg <= 4'd0;
                    if (reads_done && (high_ready_reg || !prev_reg)) begin
                        state_reg <= S_TEST;
                    end
                end
                S_TEST: begin
                    if (step_reg == 4'd1) begin
                        state_reg <= S_DIVIDE;
                        step_reg  <= 4'd0;
                    end
                end
                S_DIVIDE: begin
                    if (step_reg == 4'd7) begin
                        state_reg <= S_COLLECT;
                    end
                end
                S_COLLECT: begin
                    step_reg <= 4'd0;
                    if (returned_reg == issued_reg) begin
                        state_reg <= S_LOAD;
                    end
                end
                S_LOAD: begin
                    if (step_reg == 4'd4) begin
                        state_reg <= S_RANK;
                        step_reg  <= 4'd0;
                    end
                end
                S_RANK: begin
                    // Pending candidates rank in steps 0 to 2, this cell's in steps 8 to 10.
                    if (step_reg == 4'd2) begin
                        step_reg <= 4'd8;
                    end
                    if (step_reg == 4'd10) begin
                        state_reg <= S_STORE;
                        step_reg  <= 4'd0;
                    end
                end
                S_STORE: begin
                    if (step_reg == 4'd3) begin
                        state_reg <= S_FINISH;
                    end
                end
                default: begin
                    state_reg <= S_IDLE;
                end
            endcase
        end
    end

    // FINISHED JOB
    reg job_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            job_valid_reg <= 1'b0;
        end else begin
            job_valid_reg <= state_reg == S_FINISH && jlast_reg && !killed_reg &&
                !hits(ctx_reg, job_reg, kill);
        end
    end

    assign job_valid = job_valid_reg;
    assign job_area  = area_reg;
    assign job_ctx   = ctx_reg;
    assign job_job   = job_reg;
    assign job_gen   = gen_reg;
    assign job_nsat  = {1'b0, sat_index_reg} + 1'b1;
    assign job_sat   = job_sat_reg;
    assign job_aexp  = aexp_reg;

endmodule

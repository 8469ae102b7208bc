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
    output wire [`BRQ_AREA_W-1:0] job_area,
    output wire [ `BRQ_CTX_W-1:0] job_ctx,
    output wire [ `BRQ_JOB_W-1:0] job_job,
    output wire                   job_gen,
    output wire [   `BRQ_SAT_W:0] job_nsat,
    output wire                   job_sat,
    output wire [`BRQ_AEXP_W-1:0] job_aexp,
    output wire                   job_cd,

    // RESULT AREAS
    input  wire                        area_rd_valid,
    input  wire [    `BRQ_AREA_AW-1:0] area_rd_addr,
    output wire                        area_rd_grant,
    output wire [`BRQ_PEAK_DATA_W-1:0] area_rd_data,
    input  wire                        free_valid,
    input  wire [     `BRQ_AREA_W-1:0] free_area
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam NCTX = `BRQ_NCTX;
    localparam JOB_W = `BRQ_JOB_W;
    localparam KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;
    localparam KEY_W = 1 + ACC_W + PHASE_W;
    localparam CELL_W = `BRQ_CELL_W;
    localparam AREA_W = `BRQ_AREA_W;
    localparam AREAS = NCTX + RESULTS;
    localparam ENTRY_W = `BRQ_AREA_DATA_W;
    localparam CODE_W = PHASE_W + `BRQ_FRAC_W;  // refined code phase
    localparam OFFSET_W = `BRQ_FRAC_W + 1;  // vertex offset from the divider

    // PENDING CELL RECORD
    // {mean, first-cell flag, ordinal}, then per kept peak {value of the cell before it,
    // detected bit, refined code phase, value}.
    localparam R_ORD = 0;
    localparam R_DLO = CELL_W;
    localparam R_MEAN = CELL_W + 1;
    localparam HEAD_W = R_MEAN + ACC_W;
    localparam P_VALUE = 0;
    localparam P_PHASE = ACC_W;
    localparam P_DET = P_PHASE + CODE_W;
    localparam P_LOW = P_DET + 1;
    localparam PEAK_W = P_LOW + ACC_W;
    localparam PEND_W = HEAD_W + `BRQ_PEAKS * PEAK_W;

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

    wire [          KILL_W-1:0] kill = {kill_valid, kill_ctx, kill_jobs};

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
    reg  [    2*`BRQ_THR_W-1:0] thr_copies_reg;  // one for each half of the mean
    reg  [     `BRQ_AEXP_W-1:0] aexp_reg;
    reg                         job_sat_reg;
    reg                         cd_reg;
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
    reg  [     NCTX*AREA_W-1:0] area_id_reg;
    reg  [           AREAS-1:0] free_reg;

    assign target_valid = pend_valid_reg[look_ctx] ? pend_peak_reg[look_ctx*4+:4] : 4'd0;
    assign target_index = pend_index_reg[look_ctx*4*PHASE_W+:4*PHASE_W];

    // Previous cell of this event, taken at the start.
    reg prev_reg;
    reg [`BRQ_CELL_W-1:0] prev_cell_reg;
    reg [3:0] prev_peak_reg;
    reg [4*PHASE_W-1:0] prev_index_reg;
    reg [AREA_W-1:0] area_reg;

    wire ev_prev = pend_valid_reg[tag_ctx] && pend_job_reg[tag_ctx*JOB_W+:JOB_W] == tag_job && !tag_dlo;
    wire own_area = area_valid_reg[tag_ctx] && area_job_reg[tag_ctx*JOB_W+:JOB_W] == tag_job;

    // AREA RELEASE
    // The hand-off's release comes after the scheduler's late ready, so it is registered here
    // and set in free_reg a cycle later. The allocation sees it through free_now in the cycle
    // after the release as before, which keeps the choice of areas unchanged.
    reg release_reg;
    reg [AREA_W-1:0] release_area_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            release_reg <= 1'b0;
        end else begin
            release_reg <= free_valid;
        end
    end

    always @(posedge clk) begin
        release_area_reg <= free_area;
    end

    wire [AREAS-1:0] released = {{(AREAS - 1) {1'b0}}, release_reg} << release_area_reg;
    wire [AREAS-1:0] free_now = free_reg | released;

    reg [AREA_W-1:0] alloc;
    reg alloc_ok;

    always @(*) begin
        alloc    = {AREA_W{1'b0}};
        alloc_ok = 1'b0;
        for (index = AREAS - 1; index >= 0; index = index - 1) begin
            if (free_now[index]) begin
                alloc    = index[AREA_W-1:0];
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
            aexp_reg       <= ev_aexp;
            job_sat_reg    <= ev_sat;
            cd_reg         <= ev_tag[`BRQ_TAG_CD];
            mean_reg       <= ev_mean;
            prev_reg       <= ev_prev;
            prev_cell_reg  <= pend_cell_reg[tag_ctx*`BRQ_CELL_W+:`BRQ_CELL_W];
            prev_peak_reg  <= pend_peak_reg[tag_ctx*4+:4];
            prev_index_reg <= pend_index_reg[tag_ctx*4*PHASE_W+:4*PHASE_W];
            area_reg       <= new_job ? alloc : area_id_reg[tag_ctx*AREA_W+:AREA_W];
            for (index = 0; index < 4; index = index + 1) begin
                kept_valid_reg[index] <= ev_key[index*KEY_W+KEY_W-1];
                kept_value_reg[index*ACC_W+:ACC_W] <= ev_key[index*KEY_W+PHASE_W+:ACC_W];
                kept_index_reg[index*PHASE_W+:PHASE_W] <= ~ev_key[index*KEY_W+:PHASE_W];
                kept_below_reg[index*ACC_W+:ACC_W] <= ev_data[index*2*ACC_W+:ACC_W];
                kept_after_reg[index*ACC_W+:ACC_W] <= ev_data[index*2*ACC_W+ACC_W+:ACC_W];
            end
        end
    end

    // The copies are marked keep so that synthesis does not merge them.
    (* keep *)
    always @(posedge clk) begin
        if (start) begin
            thr_copies_reg <= {2{ev_tag[`BRQ_TAG_THR]}};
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

    // Each context compares its own job with the kill, so the kill inputs meet only registered
    // job and area numbers and do not select a context first.
    wire [NCTX-1:0] pend_killed;
    wire [NCTX-1:0] area_killed;
    reg [AREAS-1:0] kill_free;

    genvar c;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_kill
            localparam [`BRQ_CTX_W-1:0] CTX = c;
            assign pend_killed[c] = pend_valid_reg[c] && hits(
                CTX, pend_job_reg[c*JOB_W+:JOB_W], kill
            );
            assign area_killed[c] = area_valid_reg[c] && hits(
                CTX, area_job_reg[c*JOB_W+:JOB_W], kill
            );
        end
    endgenerate

    always @(*) begin
        kill_free = {AREAS{1'b0}};
        for (index = 0; index < NCTX; index = index + 1) begin
            kill_free = kill_free |
                ({{(AREAS - 1) {1'b0}}, area_killed[index]} << area_id_reg[index*AREA_W+:AREA_W]);
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pend_valid_reg <= {NCTX{1'b0}};
            pend_job_reg   <= {(NCTX * JOB_W) {1'b0}};
            pend_cell_reg  <= {(NCTX * `BRQ_CELL_W) {1'b0}};
            pend_peak_reg  <= {(4 * NCTX) {1'b0}};
            area_valid_reg <= {NCTX{1'b0}};
            area_job_reg   <= {(NCTX * JOB_W) {1'b0}};
            area_id_reg    <= {(NCTX * AREA_W) {1'b0}};
            free_reg       <= {AREAS{1'b1}};
        end else begin
            free_reg <= free_now;

            if (start_keep) begin
                pend_valid_reg[tag_ctx] <= !ev_tag[`BRQ_TAG_DHI];
                pend_job_reg[tag_ctx*JOB_W+:JOB_W] <= tag_job;
                pend_cell_reg[tag_ctx*`BRQ_CELL_W+:`BRQ_CELL_W] <= ev_tag[`BRQ_TAG_CELL];
                for (index = 0; index < 4; index = index + 1) begin
                    pend_peak_reg[tag_ctx*4+index] <= ev_key[index*KEY_W+KEY_W-1];
                end
                if (new_job) begin
                    area_valid_reg[tag_ctx]             <= 1'b1;
                    area_job_reg[tag_ctx*JOB_W+:JOB_W]  <= tag_job;
                    area_id_reg[tag_ctx*AREA_W+:AREA_W] <= alloc;
                    free_reg[alloc]                     <= 1'b0;
                end
            end

            if (state_reg == S_FINISH && jlast_reg && !killed_reg) begin
                area_valid_reg[ctx_reg] <= 1'b0;
            end

            for (index = 0; index < NCTX; index = index + 1) begin
                if (pend_killed[index]) begin
                    pend_valid_reg[index] <= 1'b0;
                end
                if (area_killed[index]) begin
                    area_valid_reg[index] <= 1'b0;
                end
            end
            for (index = 0; index < AREAS; index = index + 1) begin
                if (kill_free[index]) begin
                    free_reg[index] <= 1'b1;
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

    wire [ CELL_W-1:0] pend_ord = pend_reg[R_ORD+:CELL_W];
    wire               pend_dlo = pend_reg[R_DLO];
    wire [  ACC_W-1:0] pend_mean = pend_reg[R_MEAN+:ACC_W];

    // READS OF THE PREVIOUS CELL
    // Four reads in four cycles right after the event, answered four cycles later in order.
    reg                read_reg;
    reg  [        1:0] read_count_reg;
    reg  [4*ACC_W-1:0] low_reg;
    reg  [        2:0] answers_reg;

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

    // CANDIDATE TESTS
    wire [ 4*ACC_W-1:0] pend_value;
    wire [4*CODE_W-1:0] pend_phase;
    wire [         3:0] pend_detected;
    wire [ 4*ACC_W-1:0] pend_low;
    wire [         3:0] cur_cand;
    wire [         3:0] pend_cand;
    wire [         3:0] detected;

    generate
        for (peak = 0; peak < 4; peak = peak + 1) begin : g_record
            wire [PEAK_W-1:0] record = pend_reg[HEAD_W+peak*PEAK_W+:PEAK_W];

            assign pend_value[peak*ACC_W+:ACC_W]   = record[P_VALUE+:ACC_W];
            assign pend_phase[peak*CODE_W+:CODE_W] = record[P_PHASE+:CODE_W];
            assign pend_detected[peak]             = record[P_DET];
            assign pend_low[peak*ACC_W+:ACC_W]     = record[P_LOW+:ACC_W];
        end
    endgenerate

    brq_det_test u_test (
        .clk       (clk),
        .mean      (mean_reg),
        .thr       (thr_copies_reg),
        .compare   (state_reg == S_TEST && step_reg == 4'd0),
        .decide    (state_reg == S_TEST && step_reg == 4'd1),
        .kept_valid(kept_valid_reg),
        .kept_value(kept_value_reg),
        .low       (low_reg),
        .prev      (prev_reg),
        .prev_peak (prev_peak_reg),
        .pend_dlo  (pend_dlo),
        .pend_value(pend_value),
        .pend_low  (pend_low),
        .high      (high_reg),
        .cur_cand  (cur_cand),
        .pend_cand (pend_cand),
        .detected  (detected)
    );

    // REFINEMENT
    // Divisions 0 to 3 give the pending candidates' Doppler offsets, 4 to 7 the code phase
    // offsets of this cell's kept peaks.
    wire div_pend = !step_reg[2];
    wire [1:0] div_peak = step_reg[1:0];
    wire       div_issue = state_reg == S_DIVIDE && (div_pend ?
        (pend_cand[div_peak] && !pend_dlo) : kept_valid_reg[div_peak]);

    // OPERANDS
    // The operands of each division are selected in the cycle before its issue, by a count of
    // their own, to keep the wide selection off the step register. Every input of the
    // selection is stable from the second test cycle on.
    wire div_ahead = (state_reg == S_TEST && step_reg == 4'd1) || state_reg == S_DIVIDE;
    reg [2:0] div_next_reg;
    reg [ACC_W-1:0] div_low_reg;
    reg [ACC_W-1:0] div_mid_reg;
    reg [ACC_W-1:0] div_high_reg;
    wire next_pend = !div_next_reg[2];
    wire [1:0] next_peak = div_next_reg[1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            div_next_reg <= 3'd0;
        end else if (div_ahead) begin
            div_next_reg <= div_next_reg + 3'd1;
        end else begin
            div_next_reg <= 3'd0;
        end
    end

    always @(posedge clk) begin
        div_low_reg  <= next_pend ? pend_low[next_peak*ACC_W+:ACC_W] :
            kept_below_reg[next_peak*ACC_W+:ACC_W];
        div_mid_reg  <= next_pend ? pend_value[next_peak*ACC_W+:ACC_W] :
            kept_value_reg[next_peak*ACC_W+:ACC_W];
        div_high_reg <= next_pend ? high_reg[next_peak*ACC_W+:ACC_W] :
            kept_after_reg[next_peak*ACC_W+:ACC_W];
    end

    wire div_valid;
    wire [2:0] div_tag;
    wire [OFFSET_W-1:0] div_frac;

    brq_det_div #(
        .TAG_W(3)
    ) u_div (
        .clk(clk),
        .rst_n(rst_n),
        .s_valid(div_issue),
        .s_tag(step_reg[2:0]),
        .s_low(div_low_reg),
        .s_mid(div_mid_reg),
        .s_high(div_high_reg),
        .m_valid(div_valid),
        .m_tag(div_tag),
        .m_frac(div_frac)
    );

    reg [3:0] issued_reg;
    reg [3:0] returned_reg;
    reg [4*OFFSET_W-1:0] doppler_reg;
    reg [4*OFFSET_W-1:0] code_reg;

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
                code_reg[div_tag[1:0]*OFFSET_W+:OFFSET_W] <= div_frac;
            end else begin
                doppler_reg[div_tag[1:0]*OFFSET_W+:OFFSET_W] <= div_frac;
            end
        end
    end

    // ENTRIES
    // An entry holds peak word 0, the mean and the grid index. An empty entry is zero.
    function [ENTRY_W-1:0] make_entry;
        input [PHASE_W-1:0] grid_index;
        input [ACC_W-1:0] mean;
        input edge_flag;
        input detect_bit;
        input [OFFSET_W-1:0] doppler;
        input [CELL_W-1:0] ordinal;
        input [CODE_W-1:0] phase;
        input [ACC_W-1:0] value;
        begin
            make_entry                           = {ENTRY_W{1'b0}};
            make_entry[`BRQ_P0_VALUE]            = value;
            make_entry[`BRQ_P0_PHASE]            = phase;
            make_entry[`BRQ_P0_ORD]              = ordinal;
            make_entry[`BRQ_P0_DFRAC]            = doppler;
            make_entry[`BRQ_P0_DET]              = detect_bit;
            make_entry[`BRQ_P0_EDGE]             = edge_flag;
            make_entry[`BRQ_P0_VALID]            = 1'b1;
            make_entry[`BRQ_AREA_MEAN+:ACC_W]    = mean;
            make_entry[`BRQ_AREA_INDEX+:PHASE_W] = grid_index;
        end
    endfunction

    reg [8*ENTRY_W-1:0] fresh;
    reg [ 4*CODE_W-1:0] code_phase;

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            code_phase[index*CODE_W+:CODE_W] = {
                kept_index_reg[index*PHASE_W+:PHASE_W] +
                    {PHASE_W{code_reg[index*OFFSET_W+OFFSET_W-1]}},
                code_reg[index*OFFSET_W+:OFFSET_W-1]
            };
            fresh[index*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            if (pend_cand[index]) begin
                fresh[index*ENTRY_W+:ENTRY_W] = make_entry(
                    prev_index_reg[index*PHASE_W+:PHASE_W],
                    pend_mean,
                    pend_dlo,
                    pend_detected[index],
                    pend_dlo ? {OFFSET_W{1'b0}} : doppler_reg[index*OFFSET_W+:OFFSET_W],
                    pend_ord,
                    pend_phase[index*CODE_W+:CODE_W],
                    pend_value[index*ACC_W+:ACC_W]
                );
            end
            fresh[(4+index)*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
            if (dhi_reg && cur_cand[index]) begin
                fresh[(4+index)*ENTRY_W+:ENTRY_W] = make_entry(
                    kept_index_reg[index*PHASE_W+:PHASE_W],
                    mean_reg,
                    1'b1,
                    detected[index],
                    {OFFSET_W{1'b0}},
                    ord_reg,
                    code_phase[index*CODE_W+:CODE_W],
                    kept_value_reg[index*ACC_W+:ACC_W]
                );
            end
        end
        pend_wdata = {PEND_W{1'b0}};
        pend_wdata[R_ORD+:CELL_W] = ord_reg;
        pend_wdata[R_DLO] = dlo_reg;
        pend_wdata[R_MEAN+:ACC_W] = mean_reg;
        for (index = 0; index < 4; index = index + 1) begin
            pend_wdata[HEAD_W+index*PEAK_W+P_VALUE+:ACC_W] = kept_value_reg[index*ACC_W+:ACC_W];
            pend_wdata[HEAD_W+index*PEAK_W+P_PHASE+:CODE_W] = code_phase[index*CODE_W+:CODE_W];
            pend_wdata[HEAD_W+index*PEAK_W+P_DET] = detected[index];
            pend_wdata[HEAD_W+index*PEAK_W+P_LOW+:ACC_W] = low_reg[index*ACC_W+:ACC_W];
        end
    end

    // SATELLITE LIST
    // The list of the satellite lives in its slot of the job's result area: loaded, ranked
    // against the pending candidates and then this cell's, and stored back.
    wire busy_area = state_reg == S_LOAD || state_reg == S_STORE;

    // The candidates of a ranking pass come from a register, so that the ranking compares start
    // at flops. It loads the pending candidates during the list load and this cell's during the
    // ranking, which puts each set in place by the first step of its pass (0 or 8).
    reg [4*ENTRY_W-1:0] rank_fresh_reg;

    always @(posedge clk) begin
        rank_fresh_reg <= state_reg == S_RANK ? fresh[4*ENTRY_W+:4*ENTRY_W] : fresh[0+:4*ENTRY_W];
    end

    brq_det_rank #(
        .AREAS(AREAS)
    ) u_rank (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (start),
        .load         (state_reg == S_LOAD && step_reg < 4'd4 && !dlo_reg),
        .store        (state_reg == S_STORE && !killed_reg),
        .busy         (busy_area),
        .slot         (step_reg[1:0]),
        .rank_take    (state_reg == S_RANK && (step_reg == 4'd2 || step_reg == 4'd10)),
        .area         (area_reg),
        .sat          (sat_index_reg),
        .fresh        (rank_fresh_reg),
        .area_rd_valid(area_rd_valid),
        .area_rd_addr (area_rd_addr),
        .area_rd_grant(area_rd_grant),
        .area_rd_data (area_rd_data)
    );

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
    assign job_cd    = cd_reg;

endmodule

// Hand-off of finished job results to the scheduler.
`include "brq_defs.vh"

module brq_det_out (
    input wire clk,
    input wire rst_n,

    // FINISHED JOBS
    input wire                   job_valid,
    input wire [            3:0] job_area,
    input wire [ `BRQ_CTX_W-1:0] job_ctx,
    input wire                   job_job,
    input wire                   job_gen,
    input wire [   `BRQ_SAT_W:0] job_nsat,
    input wire                   job_sat,
    input wire [`BRQ_AEXP_W-1:0] job_aexp,

    // LAST CELLS ON THEIR WAY
    input wire                  reserve_valid,  // a job's last final pass has begun
    input wire [`BRQ_CTX_W-1:0] reserve_ctx,
    input wire                  reserve_job,

    // RESULT AREAS
    output wire        area_rd_valid,
    output wire [ 9:0] area_rd_addr,
    input  wire        area_rd_grant,
    input  wire [79:0] area_rd_data,
    output wire [ 1:0] free_valid,     // head and tail may both be released in one cycle
    output wire [ 7:0] free_area,

    // JOB KILL
    input wire                   kill_valid,
    input wire [ `BRQ_CTX_W-1:0] kill_ctx,
    input wire [            1:0] kill_jobs,
    input wire [2*`BRQ_NCTX-1:0] pair_gen,

    // RESULTS
    output wire                   m_res_valid,
    input  wire                   m_res_ready,
    output wire [`BRQ_AXI_DW-1:0] m_res_data,
    output wire                   m_res_last,
    output wire [ `BRQ_CTX_W-1:0] m_res_ctx,
    output wire                   m_res_job,
    output wire [            1:0] res_space
);

    localparam JOB_W = 4 + `BRQ_CTX_W + 2 + `BRQ_SAT_W + 1 + 1 + `BRQ_AEXP_W;

    localparam [2:0] O_IDLE = 3'd0;
    localparam [2:0] O_SUMMARY = 3'd1;
    localparam [2:0] O_READ = 3'd2;
    localparam [2:0] O_DATA = 3'd3;
    localparam [2:0] O_WORD0 = 3'd4;
    localparam [2:0] O_WORD1 = 3'd5;

    function hits;
        input [`BRQ_CTX_W-1:0] ctx;
        input job;
        input [`BRQ_CTX_W+2:0] request;  // {valid, ctx, jobs}
        begin
            hits = request[`BRQ_CTX_W+2] && request[`BRQ_CTX_W+1:2] == ctx &&
                (job ? request[1] : request[0]);
        end
    endfunction

    wire [`BRQ_CTX_W+2:0] kill = {kill_valid, kill_ctx, kill_jobs};

    // QUEUE OF TWO
    // Fields: {area, ctx, job, gen, nsat, sat, aexp}.
    reg [1:0] queue_valid_reg;
    reg [JOB_W-1:0] queue_reg[0:1];
    reg committed_reg;

    wire [JOB_W-1:0] incoming = {job_area, job_ctx, job_job, job_gen, job_nsat, job_sat, job_aexp};
    wire [3:0] head_area = queue_reg[0][JOB_W-1-:4];
    wire [`BRQ_CTX_W-1:0] head_ctx = queue_reg[0][JOB_W-5-:`BRQ_CTX_W];
    wire head_job = queue_reg[0][JOB_W-5-`BRQ_CTX_W];
    wire head_gen = queue_reg[0][JOB_W-6-`BRQ_CTX_W];
    wire [`BRQ_SAT_W:0] head_nsat = queue_reg[0][`BRQ_AEXP_W+1+:`BRQ_SAT_W+1];
    wire head_sat = queue_reg[0][`BRQ_AEXP_W];
    wire [`BRQ_AEXP_W-1:0] head_aexp = queue_reg[0][`BRQ_AEXP_W-1:0];
    wire [3:0] tail_area = queue_reg[1][JOB_W-1-:4];
    wire [`BRQ_CTX_W-1:0] tail_ctx = queue_reg[1][JOB_W-5-:`BRQ_CTX_W];
    wire tail_job = queue_reg[1][JOB_W-5-`BRQ_CTX_W];
    wire tail_gen = queue_reg[1][JOB_W-6-`BRQ_CTX_W];

    reg [2:0] state_reg;
    reg [5:0] entry_reg;
    reg [79:0] words_reg;

    wire accept = m_res_valid && m_res_ready;
    wire [3:0] sat_last = head_nsat[3:0] - 4'd1;
    wire [5:0] entry_last = {sat_last, 2'b11};
    wire done = state_reg == O_WORD1 && accept && entry_reg == entry_last;

    // A kill drops a queued job unless its summary has been taken, which is its commit point. A
    // job that finished in the cycle of its kill joins the queue and is dropped there by its
    // generation, before its summary can be offered.
    wire head_stale = hits(head_ctx, head_job, kill) || head_gen != pair_gen[{head_ctx, head_job}];
    wire tail_stale = hits(tail_ctx, tail_job, kill) || tail_gen != pair_gen[{tail_ctx, tail_job}];
    wire drop_head = queue_valid_reg[0] && !committed_reg && head_stale && !accept;
    wire drop_tail = queue_valid_reg[1] && tail_stale;
    wire pop = done || drop_head;

    // Survivors move up, then a finished job joins at the end.
    wire rest0 = queue_valid_reg[0] && !pop;
    wire rest1 = queue_valid_reg[1] && !drop_tail;
    wire near_valid = rest0 || rest1;
    wire [JOB_W-1:0] near = rest0 ? queue_reg[0] : queue_reg[1];
    wire far_valid = rest0 && rest1;

    always @(posedge clk) begin
        if (!rst_n) begin
            queue_valid_reg <= 2'b00;
        end else begin
            queue_valid_reg <= {far_valid || (near_valid && job_valid), near_valid || job_valid};
        end
    end

    always @(posedge clk) begin
        queue_reg[0] <= near_valid ? near : incoming;
        queue_reg[1] <= far_valid ? queue_reg[1] : incoming;
    end

    // AREA RELEASE
    assign free_valid = {drop_tail, pop};
    assign free_area  = {tail_area, head_area};

    // STREAMING
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= O_IDLE;
            entry_reg     <= 6'd0;
            committed_reg <= 1'b0;
        end else if (pop) begin
            state_reg     <= O_IDLE;
            committed_reg <= 1'b0;
        end else begin
            case (state_reg)
                O_IDLE: begin
                    entry_reg <= 6'd0;
                    if (queue_valid_reg[0]) begin
                        state_reg <= O_SUMMARY;
                    end
                end
                O_SUMMARY: begin
                    if (accept) begin
                        committed_reg <= 1'b1;
                        state_reg     <= O_READ;
                    end
                end
                O_READ: begin
                    if (area_rd_grant) begin
                        state_reg <= O_DATA;
                    end
                end
                O_DATA: begin
                    state_reg <= O_WORD0;
                end
                O_WORD0: begin
                    if (accept) begin
                        state_reg <= O_WORD1;
                    end
                end
                O_WORD1: begin
                    if (accept) begin
                        entry_reg <= entry_reg + 6'd1;
                        state_reg <= O_READ;
                    end
                end
                default: begin
                    state_reg <= O_IDLE;
                end
            endcase
        end
    end

    // An empty rank is written as two zero words.
    always @(posedge clk) begin
        if (state_reg == O_DATA) begin
            words_reg <= area_rd_data[55] ? area_rd_data[79:0] : 80'd0;
        end
    end

    assign area_rd_valid = state_reg == O_READ;
    assign area_rd_addr  = {head_area, entry_reg};

    wire [`BRQ_AXI_DW-1:0] summary = {head_aexp, 3'd0, head_nsat, 7'd0, head_sat, 8'd0, 32'd0};

    assign m_res_valid = state_reg == O_SUMMARY || state_reg == O_WORD0 || state_reg == O_WORD1;
    assign m_res_data = state_reg == O_SUMMARY ? summary :
        state_reg == O_WORD0 ? {8'd0, words_reg[55:0]} : {40'd0, words_reg[79:56]};
    assign m_res_last = state_reg == O_WORD1 && entry_reg == entry_last;
    assign m_res_ctx = head_ctx;
    assign m_res_job = head_job;

    // SPACE
    // Space counts the two buffers less the queued jobs and the jobs whose last final pass has
    // begun but which have not reached the queue.
    localparam PAIR_W = `BRQ_CTX_W + 1;

    reg [1:0] coming_reg;
    reg [PAIR_W-1:0] coming_pair_reg[0:1];

    wire [PAIR_W-1:0] job_pair = {job_ctx, job_job};
    wire [PAIR_W-1:0] new_pair = {reserve_ctx, reserve_job};
    wire stay0 = coming_reg[0] && !(job_valid && coming_pair_reg[0] == job_pair) && !hits(
        coming_pair_reg[0][PAIR_W-1:1], coming_pair_reg[0][0], kill
    );
    wire stay1 = coming_reg[1] && !(job_valid && coming_pair_reg[1] == job_pair) && !hits(
        coming_pair_reg[1][PAIR_W-1:1], coming_pair_reg[1][0], kill
    );
    wire one = stay0 || stay1;
    wire [PAIR_W-1:0] first_pair = stay0 ? coming_pair_reg[0] : coming_pair_reg[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            coming_reg <= 2'b00;
        end else begin
            coming_reg <= {(stay0 && stay1) || (one && reserve_valid), one || reserve_valid};
        end
    end

    always @(posedge clk) begin
        coming_pair_reg[0] <= one ? first_pair : new_pair;
        coming_pair_reg[1] <= (stay0 && stay1) ? coming_pair_reg[1] : new_pair;
    end

    wire [2:0] used = {2'b00, queue_valid_reg[0]} + {2'b00, queue_valid_reg[1]} +
        {2'b00, coming_reg[0]} + {2'b00, coming_reg[1]};

    assign res_space = used >= 3'd2 ? 2'd0 : 2'd2 - used[1:0];

endmodule

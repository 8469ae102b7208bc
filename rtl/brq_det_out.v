// Hand-off of finished job results to the scheduler.
`include "brq_defs.vh"

module brq_det_out #(
    parameter RESULTS = 8
) (
    input wire clk,
    input wire rst_n,

    // FINISHED JOBS
    input wire                   job_valid,
    input wire [`BRQ_AREA_W-1:0] job_area,
    input wire [ `BRQ_CTX_W-1:0] job_ctx,
    input wire [ `BRQ_JOB_W-1:0] job_job,
    input wire                   job_gen,
    input wire [   `BRQ_SAT_W:0] job_nsat,
    input wire                   job_sat,
    input wire [`BRQ_AEXP_W-1:0] job_aexp,
    input wire                   job_cd,

    // LAST CELLS ON THEIR WAY
    input wire                  reserve_valid,  // a job's last final pass has begun
    input wire [`BRQ_CTX_W-1:0] reserve_ctx,
    input wire [`BRQ_JOB_W-1:0] reserve_job,

    // RESULT AREAS
    output wire                        area_rd_valid,
    output wire [    `BRQ_AREA_AW-1:0] area_rd_addr,
    input  wire                        area_rd_grant,
    input  wire [`BRQ_PEAK_DATA_W-1:0] area_rd_data,
    output wire                        free_valid,
    output wire [     `BRQ_AREA_W-1:0] free_area,

    // JOB KILL
    input wire                           kill_valid,
    input wire [         `BRQ_CTX_W-1:0] kill_ctx,
    input wire [          `BRQ_NJOB-1:0] kill_jobs,
    input wire [`BRQ_NCTX*`BRQ_NJOB-1:0] pair_gen,

    // RESULTS
    output wire                     m_res_valid,
    input  wire                     m_res_ready,
    output wire [  `BRQ_AXI_DW-1:0] m_res_data,
    output wire                     m_res_last,
    output wire [   `BRQ_CTX_W-1:0] m_res_ctx,
    output wire [   `BRQ_JOB_W-1:0] m_res_job,
    output wire                     m_res_cd,
    output wire [`BRQ_RESBUF_W-1:0] res_space
);

    localparam PTR_W = $clog2(RESULTS);
    localparam SPACE_W = `BRQ_RESBUF_W;
    localparam PAIR_W = `BRQ_CTX_W + `BRQ_JOB_W;  // {ctx, job}
    localparam KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;

    // QUEUE ENTRY FIELDS
    localparam Q_CD = 0;
    localparam Q_AEXP = Q_CD + 1;
    localparam Q_SAT = Q_AEXP + `BRQ_AEXP_W;
    localparam Q_NSAT = Q_SAT + 1;
    localparam Q_GEN = Q_NSAT + `BRQ_SAT_W + 1;
    localparam Q_JOB = Q_GEN + 1;
    localparam Q_CTX = Q_JOB + `BRQ_JOB_W;
    localparam Q_AREA = Q_CTX + `BRQ_CTX_W;
    localparam QUEUE_W = Q_AREA + `BRQ_AREA_W;
    localparam ENTRY_AW = `BRQ_AREA_AW - `BRQ_AREA_W;  // {satellite, rank} in an area
    localparam WORD0_W = `BRQ_AREA_MEAN;

    localparam [2:0] O_IDLE = 3'd0;
    localparam [2:0] O_SUMMARY = 3'd1;
    localparam [2:0] O_READ = 3'd2;
    localparam [2:0] O_DATA = 3'd3;
    localparam [2:0] O_WORD0 = 3'd4;
    localparam [2:0] O_WORD1 = 3'd5;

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

    // Stale generation once this cycle's kill has flipped it
    function gen_stale_after;
        input [`BRQ_CTX_W-1:0] ctx;
        input [`BRQ_JOB_W-1:0] job;
        input gen;
        input [`BRQ_NCTX*`BRQ_NJOB-1:0] gens;
        input [KILL_W-1:0] request;
        begin
            gen_stale_after = gen != (gens[{ctx, job}] ^ hits(ctx, job, request));
        end
    endfunction

    wire [KILL_W-1:0] kill = {kill_valid, kill_ctx, kill_jobs};

    // RESULT QUEUE
    // Fields: {area, ctx, job, gen, nsat, sat, aexp, cd}. Jobs leave in the order they finished.
    reg [QUEUE_W-1:0] queue_reg[0:RESULTS-1];
    reg [RESULTS-1:0] live_reg;
    reg [PTR_W-1:0] head_reg;
    reg [PTR_W-1:0] tail_reg;
    reg [SPACE_W-1:0] count_reg;
    reg [QUEUE_W-1:0] held_entry_reg;  // head entry when the last cycle did not move it
    reg [QUEUE_W-1:0] next_entry_reg;  // head entry when it did
    reg head_moved_reg;
    (* keep *)
    reg stale_moved_reg;  // copy of head_moved_reg for the stale select alone
    reg next_gen_stale_reg;  // the next entry's generation is stale in the next cycle
    reg held_gen_stale_reg;  // so is the head's
    reg committed_reg;

    wire [QUEUE_W-1:0] incoming = {
        job_area, job_ctx, job_job, job_gen, job_nsat, job_sat, job_aexp, job_cd
    };
    wire [QUEUE_W-1:0] head_entry = head_moved_reg ? next_entry_reg : held_entry_reg;
    wire [`BRQ_AREA_W-1:0] head_area = head_entry[Q_AREA+:`BRQ_AREA_W];
    wire [`BRQ_CTX_W-1:0] head_ctx = head_entry[Q_CTX+:`BRQ_CTX_W];
    wire [`BRQ_JOB_W-1:0] head_job = head_entry[Q_JOB+:`BRQ_JOB_W];
    wire head_gen = head_entry[Q_GEN];
    wire head_valid = count_reg != {SPACE_W{1'b0}};

    // The head only moves on a pop or while the queue is empty, and either leaves the offer
    // in O_IDLE for the next cycle. So in every other state the head is held_entry_reg, and
    // the offer and the reads are taken from it. That keeps head_moved_reg off the result
    // port, whose ctx and job reach the scheduler's ready.
    wire [`BRQ_AREA_W-1:0] offer_area = held_entry_reg[Q_AREA+:`BRQ_AREA_W];
    wire [`BRQ_CTX_W-1:0] offer_ctx = held_entry_reg[Q_CTX+:`BRQ_CTX_W];
    wire [`BRQ_JOB_W-1:0] offer_job = held_entry_reg[Q_JOB+:`BRQ_JOB_W];
    wire [`BRQ_SAT_W:0] offer_nsat = held_entry_reg[Q_NSAT+:`BRQ_SAT_W+1];
    wire offer_sat = held_entry_reg[Q_SAT];
    wire [`BRQ_AEXP_W-1:0] offer_aexp = held_entry_reg[Q_AEXP+:`BRQ_AEXP_W];
    wire offer_cd = held_entry_reg[Q_CD];

    reg [2:0] state_reg;
    reg [ENTRY_AW-1:0] entry_reg;
    reg [`BRQ_PEAK_DATA_W-1:0] words_reg;

    // The last-word compare is registered and read only in O_WORD1. Entry and head are the same
    // in the O_WORD0 cycle before it, so the flag is current, and the NSAT decrement stays off
    // the pop.
    wire [`BRQ_SAT_W-1:0] sat_last = offer_nsat[`BRQ_SAT_W-1:0] - 1'b1;
    wire [ENTRY_AW-1:0] entry_last = {sat_last, 2'b11};
    reg last_entry_reg;

    always @(posedge clk) begin
        last_entry_reg <= entry_reg == entry_last;
    end

    wire word_last = state_reg == O_WORD1 && last_entry_reg;

    // A kill marks every queued job of the pair dead, and a dead job is dropped once it reaches
    // the head unless its summary has been taken, which is its commit point. A job that finished
    // in the cycle of its kill joins the queue and is marked there by its generation, before its
    // summary can be offered. The mark is kept, so a later kill of the same pair cannot revive it.
    reg [RESULTS-1:0] stale;

    always @(*) begin
        for (index = 0; index < RESULTS; index = index + 1) begin
            stale[index] = hits(queue_reg[index][Q_CTX+:`BRQ_CTX_W],
                                queue_reg[index][Q_JOB+:`BRQ_JOB_W], kill) ||
                queue_reg[index][Q_GEN] != pair_gen[queue_reg[index][Q_JOB+:PAIR_W]];
        end
    end

    // The drop is taken from the live bits alone, which keeps the kill inputs and the generation
    // lookup off the queue registers. A kill strikes the live bits in the next cycle, so a killed
    // head job is dropped a cycle after its kill, and a job that finished in the cycle of its
    // kill a cycle later still, once its generation has struck it.
    wire drop_ready = head_valid && !committed_reg && !live_reg[head_reg];

    // POP
    // The ready comes late from the scheduler, so the pop is formed for either value of it
    // and the queue updates are chosen by it last. The peaks of a CD job are not its commit
    // point, so a dead CD job is dropped even between words.
    wire pop_if_ready = (m_res_valid && word_last) || (drop_ready && (!m_res_valid || offer_cd));
    wire pop = m_res_ready ? pop_if_ready : drop_ready;
    wire [SPACE_W-1:0] count_up = count_reg + 1'b1;
    wire [SPACE_W-1:0] count_down = count_reg - 1'b1;

    // Both counts and both head pointers are kept as wires, so that synthesis does not fold
    // the ready back into their adds.
    (* keep *)
    wire [PTR_W-1:0] head_if_ready = pop_if_ready ? head_reg + 1'b1 : head_reg;
    (* keep *)
    wire [PTR_W-1:0] head_if_idle = drop_ready ? head_reg + 1'b1 : head_reg;
    (* keep *)
    wire [SPACE_W-1:0] count_if_ready = pop_if_ready == job_valid ? count_reg :
        pop_if_ready ? count_down : count_up;
    (* keep *)
    wire [SPACE_W-1:0] count_if_idle = drop_ready == job_valid ? count_reg :
        drop_ready ? count_down : count_up;

    always @(posedge clk) begin
        if (!rst_n) begin
            live_reg  <= {RESULTS{1'b0}};
            head_reg  <= {PTR_W{1'b0}};
            tail_reg  <= {PTR_W{1'b0}};
            count_reg <= {SPACE_W{1'b0}};
        end else begin
            live_reg <= live_reg & ~stale;
            if (job_valid) begin
                live_reg[tail_reg] <= 1'b1;
                tail_reg           <= tail_reg + 1'b1;
            end
            head_reg  <= m_res_ready ? head_if_ready : head_if_idle;
            count_reg <= m_res_ready ? count_if_ready : count_if_idle;
        end
    end

    // The head is kept in registers to keep the queue's read mux off the result and kill paths.
    // It takes the next entry on a pop, or the job finishing in that cycle when no other entry
    // waits, and it follows the finishing job while the queue is empty. Both candidates are
    // registered in every cycle and a registered load flag picks one, so the ready, which comes
    // from the scheduler's acceptance of this head, reaches one flag and not every bit.
    wire [PTR_W-1:0] head_after = head_reg + 1'b1;
    wire more_queued = count_reg > {{(SPACE_W - 1) {1'b0}}, 1'b1};
    wire [QUEUE_W-1:0] entry_next = more_queued ? queue_reg[head_after] : incoming;
    wire head_load = pop || !head_valid;

    always @(posedge clk) begin
        if (job_valid) begin
            queue_reg[tail_reg] <= incoming;
        end
        held_entry_reg <= head_entry;
        next_entry_reg <= entry_next;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            head_moved_reg  <= 1'b1;
            stale_moved_reg <= 1'b1;
        end else begin
            head_moved_reg  <= head_load;
            stale_moved_reg <= head_load;
        end
    end

    // STALE HEAD
    // Until the drop its offer is held off. A kill ends the offer in its own cycle, with valid
    // low from the next, unless the summary is taken in that cycle. A pair's generation flips in
    // the cycle after each kill that names it, so the generation check is made a cycle ahead for
    // both head candidates, and a copy of head_moved_reg picks one. That keeps the generation
    // lookup and the head mux off the state registers.
    always @(posedge clk) begin
        next_gen_stale_reg <= gen_stale_after(
            entry_next[Q_CTX+:`BRQ_CTX_W],
            entry_next[Q_JOB+:`BRQ_JOB_W],
            entry_next[Q_GEN],
            pair_gen,
            kill
        );
        held_gen_stale_reg <= gen_stale_after(head_ctx, head_job, head_gen, pair_gen, kill);
    end

    wire next_stale = hits(
        next_entry_reg[Q_CTX+:`BRQ_CTX_W], next_entry_reg[Q_JOB+:`BRQ_JOB_W], kill
    ) || next_gen_stale_reg;
    wire held_stale = hits(offer_ctx, offer_job, kill) || held_gen_stale_reg;
    wire head_stale = stale_moved_reg ? next_stale : held_stale;
    wire offer_cut = head_valid && !committed_reg && head_stale;

    // AREA RELEASE
    assign free_valid = pop;
    assign free_area  = head_area;

    // STREAMING
    // As for the pop, the next state is formed for either value of the ready, and both are kept
    // so that the ready only picks one. Summary and words are offered only in their states, so
    // there an accept is the ready itself.
    reg [2:0] state_step;
    reg [ENTRY_AW-1:0] entry_step;

    always @(*) begin
        state_step = state_reg;
        entry_step = entry_reg;
        case (state_reg)
            O_IDLE: begin
                entry_step = {ENTRY_AW{1'b0}};
                if (head_valid) begin
                    state_step = O_SUMMARY;
                end
            end
            O_SUMMARY, O_WORD0, O_WORD1: ;
            O_READ: begin
                if (area_rd_grant) begin
                    state_step = O_DATA;
                end
            end
            O_DATA: begin
                state_step = O_WORD0;
            end
            default: begin
                state_step = O_IDLE;
            end
        endcase
    end

    (* keep *)
    reg [2:0] state_if_idle;
    (* keep *)
    reg [ENTRY_AW-1:0] entry_if_idle;
    (* keep *)
    reg committed_if_idle;

    always @(*) begin
        state_if_idle     = state_step;
        entry_if_idle     = entry_step;
        committed_if_idle = committed_reg;
        if (drop_ready) begin
            state_if_idle     = O_IDLE;
            entry_if_idle     = entry_reg;
            committed_if_idle = 1'b0;
        end
        if (offer_cut) begin
            state_if_idle = O_IDLE;
        end
    end

    (* keep *)
    reg [2:0] state_if_ready;
    (* keep *)
    reg [ENTRY_AW-1:0] entry_if_ready;
    (* keep *)
    reg committed_if_ready;

    always @(*) begin
        state_if_ready     = state_step;
        entry_if_ready     = entry_step;
        committed_if_ready = committed_reg;
        case (state_reg)
            O_SUMMARY: begin
                committed_if_ready = !offer_cd;
                state_if_ready     = O_READ;
            end
            O_WORD0: begin
                state_if_ready = O_WORD1;
            end
            O_WORD1: begin
                entry_if_ready = entry_reg + 1'b1;
                state_if_ready = O_READ;
            end
            default: ;
        endcase
        if (pop_if_ready) begin
            state_if_ready     = O_IDLE;
            entry_if_ready     = entry_reg;
            committed_if_ready = 1'b0;
        end

        // Offer ended by a kill, unless the summary is taken
        if (offer_cut && !(state_reg == O_SUMMARY && !offer_cd)) begin
            state_if_ready = O_IDLE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg     <= O_IDLE;
            entry_reg     <= {ENTRY_AW{1'b0}};
            committed_reg <= 1'b0;
        end else begin
            state_reg     <= m_res_ready ? state_if_ready : state_if_idle;
            entry_reg     <= m_res_ready ? entry_if_ready : entry_if_idle;
            committed_reg <= m_res_ready ? committed_if_ready : committed_if_idle;
        end
    end

    // An empty rank is written as two zero words.
    always @(posedge clk) begin
        if (state_reg == O_DATA) begin
            words_reg <= area_rd_data[`BRQ_P0_VALID] ? area_rd_data : {`BRQ_PEAK_DATA_W{1'b0}};
        end
    end

    assign area_rd_valid = state_reg == O_READ;
    assign area_rd_addr  = {offer_area, entry_reg};

    // RESULT WORDS
    reg [`BRQ_AXI_DW-1:0] summary;
    reg [`BRQ_AXI_DW-1:0] word0;
    reg [`BRQ_AXI_DW-1:0] word1;

    always @(*) begin
        summary               = {`BRQ_AXI_DW{1'b0}};
        summary[`BRQ_R0_AEXP] = offer_aexp;
        summary[`BRQ_R0_NSAT] = offer_nsat;
        summary[`BRQ_R0_SAT]  = offer_sat;
        word0                 = {`BRQ_AXI_DW{1'b0}};
        word0[WORD0_W-1:0]    = words_reg[WORD0_W-1:0];
        word1                 = {`BRQ_AXI_DW{1'b0}};
        word1[`BRQ_P1_MEAN]   = words_reg[`BRQ_AREA_MEAN+:`BRQ_ACC_W];
    end

    assign m_res_valid = state_reg == O_SUMMARY || state_reg == O_WORD0 || state_reg == O_WORD1;
    assign m_res_data  = state_reg == O_SUMMARY ? summary : state_reg == O_WORD0 ? word0 : word1;
    assign m_res_last  = word_last;
    assign m_res_ctx   = offer_ctx;
    assign m_res_job   = offer_job;
    assign m_res_cd    = offer_cd;

    // SPACE
    // Space counts the buffers less the queued jobs, dead ones included until they are dropped,
    // and the jobs whose last final pass has begun but which have not reached the queue. No
    // more than two can be on their way, because a cell is decided before the next pass ends.
    reg [1:0] coming_reg;
    reg [PAIR_W-1:0] coming_pair_reg[0:1];

    wire [PAIR_W-1:0] job_pair = {job_ctx, job_job};
    wire [PAIR_W-1:0] new_pair = {reserve_ctx, reserve_job};
    wire stay0 = coming_reg[0] && !(job_valid && coming_pair_reg[0] == job_pair) && !hits(
        coming_pair_reg[0][`BRQ_JOB_W+:`BRQ_CTX_W], coming_pair_reg[0][`BRQ_JOB_W-1:0], kill
    );
    wire stay1 = coming_reg[1] && !(job_valid && coming_pair_reg[1] == job_pair) && !hits(
        coming_pair_reg[1][`BRQ_JOB_W+:`BRQ_CTX_W], coming_pair_reg[1][`BRQ_JOB_W-1:0], kill
    );
    wire one = stay0 || stay1;
    wire [PAIR_W-1:0] first_pair = stay0 ? coming_pair_reg[0] : coming_pair_reg[1];

    // The reservation comes late, after the kill's generation lookup, so both next values are
    // formed first and it chooses between them.
    (* keep *)
    wire [1:0] coming_if_reserve = {one, 1'b1};
    (* keep *)
    wire [1:0] coming_if_none = {stay0 && stay1, one};

    always @(posedge clk) begin
        if (!rst_n) begin
            coming_reg <= 2'b00;
        end else begin
            coming_reg <= reserve_valid ? coming_if_reserve : coming_if_none;
        end
    end

    always @(posedge clk) begin
        coming_pair_reg[0] <= one ? first_pair : new_pair;
        coming_pair_reg[1] <= (stay0 && stay1) ? coming_pair_reg[1] : new_pair;
    end

    wire [SPACE_W:0] used = {1'b0, count_reg} + {{SPACE_W{1'b0}}, coming_reg[0]} +
        {{SPACE_W{1'b0}}, coming_reg[1]};
    wire [SPACE_W:0] total = RESULTS;

    assign res_space = used >= total ? {SPACE_W{1'b0}} : total[SPACE_W-1:0] - used[SPACE_W-1:0];

endmodule

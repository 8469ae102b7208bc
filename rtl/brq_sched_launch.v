// Launch queue and the free-running slot clock
`include "brq_defs.vh"

module brq_sched_launch #(
    parameter CD_BUILD = 0,
    parameter SLOT_CYCLES = `BRQ_SLOT_CYCLES,
    parameter DEPTH = 2
) (
    input wire clk,
    input wire rst_n,

    // GRANTS
    input  wire                   push_valid,
    input  wire [ `BRQ_TAG_W-1:0] push_tag,
    input  wire [`BRQ_CODE_W-1:0] push_code,
    input  wire [`BRQ_RATE_W-1:0] push_rate,
    output wire                   queue_space,

    // KILL
    input  wire                  kill_next,
    input  wire [`BRQ_CTX_W-1:0] kill_next_ctx,
    input  wire                  kill_valid,
    input  wire [ `BRQ_NCTX-1:0] kill_req,
    output wire                  kill_block,

    // JOB STATE
    input wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_dead,

    // FOLD
    input  wire fold_blk_ready,
    input  wire fold_blk_err,
    output reg  fold_blk_discard,

    // LAUNCH
    output reg                   launch_valid,
    output reg [ `BRQ_TAG_W-1:0] launch_tag,
    output reg [`BRQ_CODE_W-1:0] launch_code,
    output reg [`BRQ_RATE_W-1:0] launch_rate,

    // EVENTS
    output wire                             launch_blk_valid,
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] launch_blk_jid,
    output wire                             fail_valid,
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] fail_jid,
    output reg  [  `BRQ_NCTX*`BRQ_NJOB-1:0] job_queued,
    output reg  [            `BRQ_NCTX-1:0] ctx_queued,

    // Satellites whose last block leaves the queue without a launch
    output reg [                   DEPTH:0] drop_valid,
    output reg [(DEPTH+1)*`BRQ_ENTRY_W-1:0] drop_entries,
    // Last blocks that leave the queue without a launch
    output reg [                   DEPTH:0] drop_last,

    // Job of each dropped satellite
    output reg [(DEPTH+1)*(`BRQ_CTX_W+`BRQ_JOB_W)-1:0] drop_jids
);

    localparam NJOB = `BRQ_NCTX * `BRQ_NJOB;
    localparam JW = `BRQ_CTX_W + `BRQ_JOB_W;
    localparam TW = `BRQ_TAG_W;
    localparam EW = `BRQ_TAG_W + `BRQ_CODE_W + `BRQ_RATE_W;
    localparam SW = $clog2(SLOT_CYCLES);
    localparam QW = $clog2(DEPTH + 1);

    // SLOT CLOCK
    reg [SW-1:0] slot_count_reg;
    localparam integer SLOT_LAST = SLOT_CYCLES - 1;
    localparam integer SLOT_BEFORE_LAST = SLOT_CYCLES - 2;
    wire decide = (slot_count_reg == SLOT_LAST[SW-1:0]);
    assign kill_block = decide | (slot_count_reg == SLOT_BEFORE_LAST[SW-1:0]);

    // QUEUE
    // An entry stays in its slot from push to pop, and q_head_reg names the slot of the oldest.
    // A pop or a kill moves the valid bits, that pointer and the short key of each entry, which
    // keeps the launch decision off the wide entry registers. This relies on the depth of two
    // that the ports fix, where the entries left after a kill always sit in consecutive slots.
    localparam PW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    reg [DEPTH-1:0] q_valid_reg;  // by age, oldest first
    reg [QW-1:0] q_count_reg;
    reg [PW-1:0] q_head_reg;
    reg [DEPTH*EW-1:0] slot_data_reg;

    // The tag fields that decide drops, discards and occupancy are kept by age in q_key_reg.
    // Only the launch registers read a slot through q_head_reg, so the pointer and its slot
    // select stay off the paths into the release queue, the grant unit and the contexts.
    localparam NW = `BRQ_ENTRY_W;
    localparam KW = 2 + JW + NW + 2;  // kind, job, entry, satellite end, job end
    localparam K_JID = 2;
    localparam K_ENTRY = 2 + JW;
    localparam K_SATEND = 2 + JW + NW;  // the satellite's last block (DHI and CLAST)
    localparam K_JLAST = K_SATEND + 1;
    reg [DEPTH*KW-1:0] q_key_reg;  // by age, oldest first

    function [PW-1:0] slot_of;
        input [PW-1:0] first;
        input [QW-1:0] age;
        reg [QW:0] place;
        begin
            place = {{(QW + 1 - PW) {1'b0}}, first} + {1'b0, age};
            if (place >= DEPTH[QW:0]) begin
                place = place - DEPTH[QW:0];
            end
            slot_of = place[PW-1:0];
        end
    endfunction

    // Fields by age
    wire [DEPTH-1:0] age_block;
    wire [DEPTH*JW-1:0] age_jid;
    wire [DEPTH*`BRQ_CTX_W-1:0] age_ctx;
    wire [DEPTH*NW-1:0] age_entry;
    wire [DEPTH-1:0] age_satend;
    wire [DEPTH-1:0] age_jlast;
    wire [DEPTH-1:0] age_next_kill;  // a block of the context that kill_next names
    reg [DEPTH-1:0] age_kill_reg;  // a block of the context that kill_valid names
    reg [DEPTH-1:0] age_drop_reg;  // a queued satellite end among them

    // A kill pulse always follows kill_next by one cycle and names the context of kill_next_ctx.
    // The match is therefore formed a cycle early and moves with the keys, so that the context
    // compare stays off the drops into the release queue.

    genvar a;
    generate
        for (a = 0; a < DEPTH; a = a + 1) begin : g_age
            wire [KW-1:0] key = q_key_reg[a*KW+:KW];
            assign age_block[a] = (key[1:0] == `BRQ_KIND_BLOCK);
            assign age_jid[a*JW+:JW] = key[K_JID+:JW];
            assign age_ctx[a*`BRQ_CTX_W+:`BRQ_CTX_W] = key[K_JID+`BRQ_JOB_W+:`BRQ_CTX_W];
            assign age_entry[a*NW+:NW] = key[K_ENTRY+:NW];
            assign age_satend[a] = key[K_SATEND];
            assign age_jlast[a] = key[K_JLAST];
            assign age_next_kill[a] = age_block[a]
                & (age_ctx[a*`BRQ_CTX_W+:`BRQ_CTX_W] == kill_next_ctx);
        end
    endgenerate

    // HEAD
    wire [EW-1:0] head = slot_data_reg[q_head_reg*EW+:EW];
    wire [TW-1:0] head_tag = head[0+:TW];
    wire head_block = q_valid_reg[0] & age_block[0];
    wire [1:0] head_kind = q_key_reg[1:0];
    wire head_fill = q_valid_reg[0] & (head_kind == `BRQ_KIND_FILL);
    wire head_scan = (CD_BUILD != 0) & q_valid_reg[0] & (head_kind == `BRQ_KIND_SCAN);
    wire [JW-1:0] head_jid = age_jid[0+:JW];
    wire head_dead = job_dead[head_jid];
    wire head_last = age_jlast[0];

    // Fold still shows its old head in the cycle after a launch or a discard
    wire fold_settled = ~launch_valid & ~fold_blk_discard;
    wire launch_fill = decide & head_fill;
    // A scan slot of a job that has ended leaves at its slot boundary with an idle slot
    wire launch_scan = decide & head_scan & ~head_dead;
    wire skip_scan = decide & head_scan & head_dead;
    wire launch_block = decide & head_block & ~head_dead & fold_settled & fold_blk_ready;
    wire discard_ok = ~decide & fold_settled & ~kill_valid & ~kill_next;
    // Only a failed job's ready block is discarded, because its kill waits for the queue to
    // empty. An aborted job's block is left to its kill, which drops it from fold as well.
    wire head_kill_req = kill_req[age_ctx[0+:`BRQ_CTX_W]];
    wire discard = discard_ok & head_block
        & (fold_blk_err | (head_dead & ~head_kill_req & fold_blk_ready));
    wire pop = launch_fill | launch_scan | skip_scan | launch_block | discard;

    // DROPPED SATELLITE ENDS
    integer d;
    always @(*) begin
        for (d = 0; d < DEPTH; d = d + 1) begin
            drop_valid[d] = age_drop_reg[d];
            drop_entries[d*`BRQ_ENTRY_W+:`BRQ_ENTRY_W] = age_entry[d*NW+:NW];
            drop_jids[d*JW+:JW] = age_jid[d*JW+:JW];
            drop_last[d] = drop_valid[d] & age_jlast[d];
        end
        drop_last[DEPTH] = discard & head_last;
        drop_valid[DEPTH] = discard & age_satend[0];
        drop_entries[DEPTH*`BRQ_ENTRY_W+:`BRQ_ENTRY_W] = age_entry[0+:NW];
        drop_jids[DEPTH*JW+:JW] = head_jid;
    end

    // QUEUE UPDATE
    // A push is never offered to a full queue (queue_space)
    wire push_take = push_valid & (q_count_reg < DEPTH[QW-1:0]);
    wire [PW-1:0] push_slot = slot_of(q_head_reg, q_count_reg);

    // Slot of each age, formed outside the compaction loop below
    wire [DEPTH*PW-1:0] age_slot;

    genvar older;
    generate
        for (older = 0; older < DEPTH; older = older + 1) begin : g_age_slot
            assign age_slot[older*PW+:PW] = slot_of(q_head_reg, older[QW-1:0]);
        end
    endgenerate

    wire [JW-1:0] push_jid = {push_tag[`BRQ_TAG_CTX], push_tag[`BRQ_TAG_JOB]};
    wire push_next_kill = (push_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK)
        & (push_tag[`BRQ_TAG_CTX] == kill_next_ctx);
    wire [KW-1:0] push_key = {
        push_tag[`BRQ_TAG_JLAST],
        push_tag[`BRQ_TAG_DHI] & push_tag[`BRQ_TAG_CLAST],
        push_tag[`BRQ_TAG_ENTRY],
        push_jid,
        push_tag[`BRQ_TAG_KIND]
    };

    reg [DEPTH-1:0] keep;
    reg [DEPTH-1:0] next_valid;
    reg [DEPTH*KW-1:0] next_key;
    reg [DEPTH-1:0] next_kill;
    reg [DEPTH-1:0] next_drop;
    reg [PW-1:0] next_head;
    reg [`BRQ_NCTX-1:0] ctx_queued_next;  // contexts with a block in the next queue state
    reg next_head_found;
    integer fill_at;
    integer i;
    always @(*) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
            keep[i] = q_valid_reg[i] & ~(pop && i == 0) & ~age_kill_reg[i];
        end
        next_valid      = {DEPTH{1'b0}};
        next_kill       = {DEPTH{1'b0}};
        next_drop       = {DEPTH{1'b0}};
        next_key        = q_key_reg;
        next_head       = push_slot;
        next_head_found = 1'b0;
        ctx_queued_next = {`BRQ_NCTX{1'b0}};
        fill_at         = 0;
        for (i = 0; i < DEPTH; i = i + 1) begin
            if (keep[i]) begin
                next_valid[fill_at]      = 1'b1;
                next_kill[fill_at]       = age_next_kill[i];
                next_drop[fill_at]       = age_next_kill[i] & age_satend[i];
                next_key[fill_at*KW+:KW] = q_key_reg[i*KW+:KW];
                fill_at                  = fill_at + 1;
                if (!next_head_found) begin
                    next_head       = age_slot[i*PW+:PW];
                    next_head_found = 1'b1;
                end
                if (age_block[i]) begin
                    ctx_queued_next[age_ctx[i*`BRQ_CTX_W+:`BRQ_CTX_W]] = 1'b1;
                end
            end
        end
        if (push_take) begin
            next_valid[fill_at]      = 1'b1;
            next_kill[fill_at]       = push_next_kill;
            next_drop[fill_at]       = push_next_kill & push_key[K_SATEND];
            next_key[fill_at*KW+:KW] = push_key;
            if (push_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK) begin
                ctx_queued_next[push_tag[`BRQ_TAG_CTX]] = 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_count_reg   <= {SW{1'b0}};
            q_valid_reg      <= {DEPTH{1'b0}};
            q_count_reg      <= {QW{1'b0}};
            q_head_reg       <= {PW{1'b0}};
            slot_data_reg    <= {DEPTH * EW{1'b0}};
            q_key_reg        <= {DEPTH * KW{1'b0}};
            age_kill_reg     <= {DEPTH{1'b0}};
            age_drop_reg     <= {DEPTH{1'b0}};
            ctx_queued       <= {`BRQ_NCTX{1'b0}};
            launch_valid     <= 1'b0;
            launch_tag       <= {TW{1'b0}};
            launch_code      <= {`BRQ_CODE_W{1'b0}};
            launch_rate      <= {`BRQ_RATE_W{1'b0}};
            fold_blk_discard <= 1'b0;
        end else begin
            slot_count_reg <= decide ? {SW{1'b0}} : slot_count_reg + 1'b1;
            q_valid_reg    <= next_valid;
            q_count_reg    <= fill_at[QW-1:0] + {{(QW - 1) {1'b0}}, push_take};
            q_head_reg     <= next_head;
            q_key_reg      <= next_key;
            age_kill_reg   <= kill_next ? next_kill : {DEPTH{1'b0}};
            age_drop_reg   <= kill_next ? next_drop : {DEPTH{1'b0}};
            ctx_queued     <= ctx_queued_next;
            if (push_take) begin
                slot_data_reg[push_slot*EW+:EW] <= {push_rate, push_code, push_tag};
            end
            fold_blk_discard <= discard;

            launch_valid     <= decide;
            if (decide) begin
                launch_tag <= (launch_fill | launch_scan | launch_block) ? head_tag : {TW{1'b0}};
                launch_code <= launch_fill ? head[TW+:`BRQ_CODE_W] : {`BRQ_CODE_W{1'b0}};
                launch_rate <= launch_fill ? head[TW+`BRQ_CODE_W+:`BRQ_RATE_W] : {`BRQ_RATE_W{1'b0}};
            end
        end
    end

    // JOB OCCUPANCY
    integer j;
    always @(*) begin
        job_queued = {NJOB{1'b0}};
        for (j = 0; j < DEPTH; j = j + 1) begin
            if (q_valid_reg[j]) begin
                job_queued[age_jid[j*JW+:JW]] = 1'b1;
            end
        end
    end

    // OUTPUTS
    assign queue_space      = (q_count_reg < DEPTH[QW-1:0]) & ~push_valid;
    // A launched block is reported from the launch registers, a cycle after it leaves the queue
    assign launch_blk_valid = launch_valid & (launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK);
    assign launch_blk_jid   = {launch_tag[`BRQ_TAG_CTX], launch_tag[`BRQ_TAG_JOB]};
    // A refusal is reported for a dead head as well, and the context passes over its killed jobs.
    // That keeps the job table lookup of head_dead off every context's failure marks.
    assign fail_valid       = discard_ok & head_block & fold_blk_err;
    assign fail_jid         = head_jid;

endmodule

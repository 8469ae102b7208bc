// Spectrum cache tags, entry states, reference counts and per-satellite reservation
`include "brq_defs.vh"

module brq_code_cache (
    input wire clk,
    input wire rst_n,

    // RESERVATION
    input  wire                    res_req_valid,
    output wire                    res_req_ready,
    input  wire [  `BRQ_CTX_W-1:0] res_req_ctx,
    input  wire [  `BRQ_JOB_W-1:0] res_req_job,
    input  wire [ `BRQ_CODE_W-1:0] res_req_code,
    input  wire [ `BRQ_RATE_W-1:0] res_req_rate,
    output wire                    res_rsp_valid,
    output wire [`BRQ_ENTRY_W-1:0] res_rsp_entry,

    // ENTRY STATE
    output wire [ `BRQ_NENTRY-1:0] entry_valid,
    output wire [ `BRQ_NENTRY-1:0] entry_fillable,
    input  wire                    fill_grant_valid,
    input  wire [`BRQ_ENTRY_W-1:0] fill_grant_entry,
    input  wire                    fill_done_valid,
    input  wire [`BRQ_ENTRY_W-1:0] fill_done_entry,

    // RELEASE
    input wire                    rel_sched_valid,
    input wire [`BRQ_ENTRY_W-1:0] rel_sched_entry,
    input wire                    rel_mul_valid,
    input wire [`BRQ_ENTRY_W-1:0] rel_mul_entry,

    // CODE RELOAD
    input wire                   inval_valid,
    input wire [`BRQ_CODE_W-1:0] inval_code
);

    localparam NENTRY = `BRQ_NENTRY;
    localparam EW = `BRQ_ENTRY_W;
    localparam CW = `BRQ_CODE_W;
    localparam RW = `BRQ_RATE_W;
    localparam HALF_W = RW / 2;
    localparam COUNT_W = 6;  // references per entry

    // ENTRY STATES
    localparam [2:0] ENTRY_FREE = 3'd0;
    localparam [2:0] ENTRY_PEND = 3'd1;  // tagged, waiting for a fill grant
    localparam [2:0] ENTRY_GRANT = 3'd2;  // fill granted, not yet written
    localparam [2:0] ENTRY_VALID = 3'd3;
    localparam [2:0] ENTRY_DEAD = 3'd4;  // invalidated while its fill runs

    reg     [      3*NENTRY-1:0] state_reg;
    reg     [      3*NENTRY-1:0] state_next;
    reg     [COUNT_W*NENTRY-1:0] count_reg;
    reg     [COUNT_W*NENTRY-1:0] count_next;
    reg     [     CW*NENTRY-1:0] tag_code_reg;
    reg     [     RW*NENTRY-1:0] tag_rate_reg;

    // INPUT REGISTERS
    // Releases, fill grants and fill ends are taken into registers as they arrive and decoded
    // in the next cycle. A release is applied in that cycle, where the count and the release
    // order of an entry change together. Fill grants and fill ends are applied as the fix-up
    // of the state below.
    reg                          rel_mul_valid_reg;
    reg     [            EW-1:0] rel_mul_entry_reg;
    reg                          rel_sched_valid_reg;
    reg     [            EW-1:0] rel_sched_entry_reg;
    reg                          grant_valid_reg;
    reg     [            EW-1:0] grant_entry_reg;
    reg                          done_valid_reg;
    reg     [            EW-1:0] done_entry_reg;
    integer                      e;

    always @(posedge clk) begin
        if (!rst_n) begin
            rel_mul_valid_reg   <= 1'b0;
            rel_sched_valid_reg <= 1'b0;
            grant_valid_reg     <= 1'b0;
            done_valid_reg      <= 1'b0;
        end else begin
            rel_mul_valid_reg   <= rel_mul_valid;
            rel_sched_valid_reg <= rel_sched_valid;
            grant_valid_reg     <= fill_grant_valid;
            done_valid_reg      <= fill_done_valid;
        end
    end

    always @(posedge clk) begin
        rel_mul_entry_reg   <= rel_mul_entry;
        rel_sched_entry_reg <= rel_sched_entry;
        grant_entry_reg     <= fill_grant_entry;
        done_entry_reg      <= fill_done_entry;
    end

    reg [NENTRY-1:0] rel_mul_hit;
    reg [NENTRY-1:0] rel_sched_hit;
    reg [NENTRY-1:0] grant_hit;
    reg [NENTRY-1:0] done_hit;

    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            rel_mul_hit[e]   = rel_mul_valid_reg && rel_mul_entry_reg == e[EW-1:0];
            rel_sched_hit[e] = rel_sched_valid_reg && rel_sched_entry_reg == e[EW-1:0];
            grant_hit[e]     = grant_valid_reg && grant_entry_reg == e[EW-1:0];
            done_hit[e]      = done_valid_reg && done_entry_reg == e[EW-1:0];
        end
    end

    // STATE FIX-UP
    // state_reg holds the state as the last cycle left it without its fill grant and fill
    // end. The state of this cycle applies them here, from the state and kill of that cycle,
    // exactly as the update below would have done in order. A grant meets a pending entry
    // and an end meets a granted or dead one, so at most one of them applies to an entry.
    reg [3*NENTRY-1:0] state_before_reg;  // state of the last cycle
    reg [  NENTRY-1:0] kill_before_reg;  // invalidation of the last cycle
    reg [3*NENTRY-1:0] state_now;
    reg [         2:0] last_state;

    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            last_state = state_before_reg[3*e+:3];
            if (done_hit[e] && last_state == ENTRY_GRANT) begin
                state_now[3*e+:3] = kill_before_reg[e] ? ENTRY_FREE : ENTRY_VALID;
            end else if (done_hit[e] && last_state == ENTRY_DEAD) begin
                state_now[3*e+:3] = ENTRY_FREE;
            end else if (grant_hit[e] && last_state == ENTRY_PEND) begin
                state_now[3*e+:3] = kill_before_reg[e] ? ENTRY_DEAD : ENTRY_GRANT;
            end else begin
                state_now[3*e+:3] = state_reg[3*e+:3];
            end
        end
    end

    // PER-ENTRY DECODE
    reg [NENTRY-1:0] is_free;
    reg [NENTRY-1:0] is_pend;
    reg [NENTRY-1:0] is_valid;
    reg [NENTRY-1:0] is_live;
    reg [NENTRY-1:0] is_held;
    reg [NENTRY-1:0] code_match;

    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            is_free[e]    = state_now[3*e+:3] == ENTRY_FREE;
            is_pend[e]    = state_now[3*e+:3] == ENTRY_PEND;
            is_valid[e]   = state_now[3*e+:3] == ENTRY_VALID;
            is_live[e]    = is_pend[e] | is_valid[e] | (state_now[3*e+:3] == ENTRY_GRANT);
            is_held[e]    = count_reg[COUNT_W*e+:COUNT_W] != {COUNT_W{1'b0}};
            code_match[e] = tag_code_reg[CW*e+:CW] == inval_code;
        end
    end

    // RESERVATION PIPELINE
    // One request at a time: the tag compare, then the hit and victim picks, then the
    // commit. The next request is taken in the commit cycle, so its compare sees the tag
    // just written.
    reg               look_reg;
    reg               pick_reg;
    reg               commit_reg;
    reg               rsp_valid_reg;
    reg  [    CW-1:0] ask_code_reg;  // request in the port, taken in every cycle
    reg  [    RW-1:0] ask_rate_reg;
    reg  [    CW-1:0] req_code_reg;  // request taken, from the compare on
    reg  [    RW-1:0] req_rate_reg;
    reg  [NENTRY-1:0] low_equal_reg;
    reg  [NENTRY-1:0] high_equal_reg;
    reg  [NENTRY-1:0] hit_onehot_reg;
    reg               hit_any_reg;
    reg  [NENTRY-1:0] free_onehot_reg;
    reg               free_any_reg;
    reg  [NENTRY-1:0] old_onehot_reg;
    reg  [    EW-1:0] rsp_entry_reg;
    reg  [NENTRY-1:0] take_hit_reg;

    wire              res_take = res_req_valid && res_req_ready;

    always @(posedge clk) begin
        if (!rst_n) begin
            look_reg      <= 1'b0;
            pick_reg      <= 1'b0;
            commit_reg    <= 1'b0;
            rsp_valid_reg <= 1'b0;
        end else begin
            look_reg      <= res_take;
            pick_reg      <= look_reg;
            commit_reg    <= pick_reg;
            rsp_valid_reg <= commit_reg;
        end
    end

    always @(posedge clk) begin
        ask_code_reg <= res_req_code;
        ask_rate_reg <= res_req_rate;
        if (look_reg) begin
            req_code_reg <= ask_code_reg;
            req_rate_reg <= ask_rate_reg;
        end
    end

    // COMMIT
    wire [NENTRY-1:0] victim_onehot = free_any_reg ? free_onehot_reg : old_onehot_reg;
    wire [NENTRY-1:0] take_hit = take_hit_reg;
    reg  [NENTRY-1:0] take_new;
    wire [NENTRY-1:0] target = hit_any_reg ? hit_onehot_reg : victim_onehot;
    reg  [    EW-1:0] target_entry;

    always @(*) begin
        target_entry = {EW{1'b0}};
        for (e = 0; e < NENTRY; e = e + 1) begin
            target_entry = target_entry | ({EW{target[e]}} & e[EW-1:0]);
        end
    end

    always @(posedge clk) begin
        if (commit_reg) begin
            rsp_entry_reg <= target_entry;
        end
    end

    always @(posedge clk) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            if (take_new[e]) begin
                tag_code_reg[CW*e+:CW] <= req_code_reg;
                tag_rate_reg[RW*e+:RW] <= req_rate_reg;
            end
        end
    end

    // REFERENCE COUNTS
    // Both releases may name one entry, which then drops two references. The last
    // release is found from the count before the update, to keep the subtraction out of
    // the age update.
    reg [NENTRY-1:0] released;
    reg [NENTRY-1:0] held_next;
    reg              one_left;
    reg              two_left;

    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            if (take_new[e]) begin
                count_next[COUNT_W*e+:COUNT_W] = {{COUNT_W - 1{1'b0}}, 1'b1};
            end else begin
                count_next[COUNT_W*e+:COUNT_W] = count_reg[COUNT_W*e+:COUNT_W]
                    - {{COUNT_W - 1{1'b0}}, rel_mul_hit[e]}
                    - {{COUNT_W - 1{1'b0}}, rel_sched_hit[e]}
                    + {{COUNT_W - 1{1'b0}}, take_hit[e]};
            end
            one_left = count_reg[COUNT_W*e+:COUNT_W] == {{COUNT_W - 1{1'b0}}, 1'b1};
            two_left = count_reg[COUNT_W*e+:COUNT_W] == {{COUNT_W - 2{1'b0}}, 2'd2};
            released[e]  = !take_hit[e] && ((one_left && (rel_mul_hit[e] || rel_sched_hit[e]))
                || (two_left && rel_mul_hit[e] && rel_sched_hit[e]));
            held_next[e] = take_new[e] || take_hit[e] || (is_held[e] && !released[e]);
        end
    end

    // STALE ENTRIES
    // A job can leave code_in_use a few cycles before its release arrives. An entry
    // of a reloaded code that is still held then is marked stale, is never shared
    // again and is dropped at its last release.
    reg [NENTRY-1:0] stale_reg;
    // A reload that meets the taking of an entry names the entry's old code, so the new
    // holder never inherits the mark.
    wire [NENTRY-1:0] stale_next = (stale_reg | ({NENTRY{inval_valid}} & code_match & is_live))
        & held_next & ~take_new;

    always @(posedge clk) begin
        if (!rst_n) begin
            stale_reg <= {NENTRY{1'b0}};
        end else begin
            stale_reg <= stale_next;
        end
    end

    // TAG COMPARE
    // The 37-bit compare is split into two halves that are joined in the next stage.
    always @(posedge clk) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            low_equal_reg[e] <= tag_code_reg[CW*e+:CW] == ask_code_reg
                && tag_rate_reg[RW*e+:HALF_W] == ask_rate_reg[HALF_W-1:0];
            high_equal_reg[e] <= tag_rate_reg[RW*e+HALF_W+:HALF_W] == ask_rate_reg[RW-1:HALF_W];
        end
    end

    // HIT AND VICTIM PICKS
    // A free entry is taken before any cached spectrum, the lowest index first. Otherwise
    // the unreferenced valid entry released longest ago is taken.
    wire [NENTRY-1:0] hit_onehot = low_equal_reg & high_equal_reg & is_live & ~stale_reg;
    wire [NENTRY-1:0] candidates = is_valid & ~is_held;
    wire [NENTRY-1:0] oldest_onehot;

    // Whether an entry at or below each index is free, formed in doubling steps rather than
    // along the entries, which keeps the free pick short.
    localparam STEPS = $clog2(NENTRY);

    wire [NENTRY*(STEPS+1)-1:0] free_up;

    assign free_up[NENTRY-1:0] = is_free;

    genvar step;
    genvar index;
    generate
        for (step = 0; step < STEPS; step = step + 1) begin : g_free_step
            for (index = 0; index < NENTRY; index = index + 1) begin : g_free_index
                if (index < (1 << step)) begin : g_keep
                    assign free_up[NENTRY*(step+1)+index] = free_up[NENTRY*step+index];
                end else begin : g_join
                    assign free_up[NENTRY*(step+1)+index] = free_up[NENTRY*step+index]
                        | free_up[NENTRY*step+index-(1<<step)];
                end
            end
        end
    endgenerate

    wire [NENTRY-1:0] free_below = {free_up[NENTRY*(STEPS+1)-2-:NENTRY-1], 1'b0};
    wire              free_any = free_up[NENTRY*(STEPS+1)-1];

    brq_code_lru u_lru (
        .clk          (clk),
        .rst_n        (rst_n),
        .released     (released),
        .candidates   (candidates),
        .oldest_onehot(oldest_onehot)
    );

    wire [NENTRY-1:0] free_onehot = is_free & ~free_below;

    always @(posedge clk) begin
        hit_onehot_reg  <= hit_onehot;
        hit_any_reg     <= |hit_onehot;
        free_onehot_reg <= free_onehot;
        free_any_reg    <= free_any;
        old_onehot_reg  <= oldest_onehot;
    end

    // COMMIT MASKS
    // The hit mask is registered in the pick cycle, because gating every entry with the hit
    // flag in the commit cycle missed the clock in front of the state update. A miss takes
    // the registered free or oldest pick in the commit cycle instead, chosen by two flags
    // that the pick cycle registers once for each quarter of the entries. The late hit and
    // free flags then drive only these registers, and no flag register drives more than
    // eight entries. The copies are marked keep so that synthesis does not merge them.
    localparam QUARTER = NENTRY / 4;

    reg [3:0] new_free_reg;  // miss, into the lowest free entry
    reg [3:0] new_old_reg;  // miss, into the oldest candidate

    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            new_free_reg <= 4'd0;
            new_old_reg  <= 4'd0;
        end else begin
            new_free_reg <= {4{pick_reg & ~|hit_onehot & free_any}};
            new_old_reg  <= {4{pick_reg & ~|hit_onehot & ~free_any}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            take_hit_reg <= {NENTRY{1'b0}};
        end else begin
            take_hit_reg <= {NENTRY{pick_reg}} & hit_onehot;
        end
    end

    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            take_new[e] = (new_free_reg[e/QUARTER] && free_onehot_reg[e])
                || (new_old_reg[e/QUARTER] && old_onehot_reg[e]);
        end
    end

    // ENTRY STATE UPDATE
    reg [       2:0] entry_state;
    reg [NENTRY-1:0] kill;

    always @(*) begin
        state_next = state_now;
        for (e = 0; e < NENTRY; e = e + 1) begin
            entry_state = state_now[3*e+:3];

            // A running fill cannot be stopped, so its entry is dropped when the fill ends
            kill[e] = (inval_valid && code_match[e] && !held_next[e]) || (released[e] && stale_reg[e]);
            if (kill[e]) begin
                if (entry_state == ENTRY_VALID || entry_state == ENTRY_PEND) begin
                    entry_state = ENTRY_FREE;
                end else if (entry_state == ENTRY_GRANT) begin
                    entry_state = ENTRY_DEAD;
                end
            end

            // A pending entry that nobody holds is freed, so that no fill is spent on it
            if (released[e] && entry_state == ENTRY_PEND) begin
                entry_state = ENTRY_FREE;
            end

            // A pending entry whose last holder left between the compare and the commit
            if (take_hit[e] && entry_state == ENTRY_FREE) begin
                entry_state = ENTRY_PEND;
            end

            if (take_new[e]) begin
                entry_state = ENTRY_PEND;
            end

            state_next[3*e+:3] = entry_state;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= {3 * NENTRY{1'b0}};
            state_before_reg <= {3 * NENTRY{1'b0}};
            kill_before_reg  <= {NENTRY{1'b0}};
            count_reg        <= {COUNT_W * NENTRY{1'b0}};
        end else begin
            state_reg        <= state_next;
            state_before_reg <= state_now;
            kill_before_reg  <= kill;
            count_reg        <= count_next;
        end
    end

    // OUTPUTS
    assign res_req_ready  = !look_reg && !pick_reg;
    assign res_rsp_valid  = rsp_valid_reg;
    assign res_rsp_entry  = rsp_entry_reg;
    assign entry_valid    = is_valid;
    assign entry_fillable = is_pend & is_held & ~stale_reg;

    // Context and job name the request for the bound checker only
    wire unused_request = ^{res_req_ctx, res_req_job};

endmodule

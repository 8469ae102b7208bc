// Spectrum cache tags, entry states, references and job reservation
`include "brq_defs.vh"

module brq_code_cache (
    input wire clk,
    input wire rst_n,

    // RESERVATION
    input  wire                              res_req_valid,
    output wire                              res_req_ready,
    input  wire [            `BRQ_CTX_W-1:0] res_req_ctx,
    input  wire                              res_req_job,
    input  wire [              `BRQ_SAT_W:0] res_req_nsat,
    input  wire [ `BRQ_NSAT*`BRQ_CODE_W-1:0] res_req_codes,
    input  wire [ `BRQ_NSAT*`BRQ_RATE_W-1:0] res_req_rates,
    output wire                              res_rsp_valid,
    output wire                              res_rsp_ok,
    output wire [`BRQ_NSAT*`BRQ_ENTRY_W-1:0] res_rsp_entries,

    // ENTRY STATE
    output wire [ `BRQ_NENTRY-1:0] entry_valid,
    output wire [ `BRQ_NENTRY-1:0] entry_fillable,
    input  wire                    fill_grant_valid,
    input  wire [`BRQ_ENTRY_W-1:0] fill_grant_entry,
    input  wire                    fill_done_valid,
    input  wire [`BRQ_ENTRY_W-1:0] fill_done_entry,

    // RELEASE
    input wire                  rel_sched_valid,
    input wire [`BRQ_CTX_W-1:0] rel_sched_ctx,
    input wire                  rel_sched_job,
    input wire                  rel_mul_valid,
    input wire [`BRQ_CTX_W-1:0] rel_mul_ctx,
    input wire                  rel_mul_job,

    // CODE RELOAD
    input wire                   inval_valid,
    input wire [`BRQ_CODE_W-1:0] inval_code
);

    localparam NENTRY = `BRQ_NENTRY;
    localparam NSAT = `BRQ_NSAT;
    localparam NHOLDER = 2 * `BRQ_NCTX;
    localparam HOLDER_W = `BRQ_CTX_W + 1;
    localparam EW = `BRQ_ENTRY_W;
    localparam CW = `BRQ_CODE_W;
    localparam RW = `BRQ_RATE_W;
    localparam HALF_W = RW / 2;
    localparam SW = `BRQ_SAT_W;

    // ENTRY STATES
    localparam [2:0] ENTRY_FREE = 3'd0;
    localparam [2:0] ENTRY_PEND = 3'd1;  // tagged, waiting for a fill grant
    localparam [2:0] ENTRY_GRANT = 3'd2;  // fill granted, not yet written
    localparam [2:0] ENTRY_VALID = 3'd3;
    localparam [2:0] ENTRY_DEAD = 3'd4;  // invalidated while its fill runs

    // RESERVATION STATES
    localparam [2:0] RES_IDLE = 3'd0;
    localparam [2:0] RES_LOOK = 3'd1;
    localparam [2:0] RES_DRAIN = 3'd2;
    localparam [2:0] RES_ALLOC = 3'd3;
    localparam [2:0] RES_WRITE = 3'd4;
    localparam [2:0] RES_DONE = 3'd5;
    localparam [2:0] RES_FLUSH = 3'd6;  // last victim write lands

    reg     [      3*NENTRY-1:0] state_reg;
    reg     [      3*NENTRY-1:0] state_next;
    reg     [     CW*NENTRY-1:0] tag_code_reg;
    reg     [     RW*NENTRY-1:0] tag_rate_reg;
    reg     [NENTRY*NHOLDER-1:0] mask_reg;
    reg     [NENTRY*NHOLDER-1:0] mask_next;

    reg     [               2:0] res_state_reg;
    reg     [               2:0] res_state_next;
    reg     [            SW-1:0] sat_reg;
    reg     [            SW-1:0] sat_next;
    reg                          look0_valid_reg;
    reg     [            SW-1:0] look0_sat_reg;
    reg     [            CW-1:0] look0_code_reg;
    reg     [            RW-1:0] look0_rate_reg;
    reg                          look1_valid_reg;
    reg     [            SW-1:0] look1_sat_reg;
    reg     [        NENTRY-1:0] look1_low_reg;
    reg     [        NENTRY-1:0] look1_high_reg;
    reg     [          NSAT-1:0] hit_reg;
    reg     [          NSAT-1:0] hit_next;
    reg                          sat_hit_reg;  // hit_reg[sat_reg], held beside them
    reg     [       NSAT*EW-1:0] entries_reg;
    reg     [       NSAT*EW-1:0] entries_next;
    reg     [        NENTRY-1:0] claimed_reg;
    reg     [        NENTRY-1:0] claimed_next;
    reg                          fail_reg;
    reg                          fail_next;
    reg                          rsp_valid_reg;
    reg                          rsp_ok_reg;

    // HOLDER DECODE
    wire    [      HOLDER_W-1:0] rel_sched_holder = {rel_sched_ctx, rel_sched_job};
    wire    [      HOLDER_W-1:0] rel_mul_holder = {rel_mul_ctx, rel_mul_job};
    wire    [      HOLDER_W-1:0] res_holder = {res_req_ctx, res_req_job};
    wire                         commit = (res_state_reg == RES_DONE) & ~fail_reg;

    // The holder is decoded when the sequence starts, which keeps the request ports out of
    // the commit. The request holds until it is ready, so the decode is still current then.
    reg     [       NHOLDER-1:0] holder_reg;
    integer                      h;
    always @(posedge clk) begin
        if (!rst_n) begin
            holder_reg <= {NHOLDER{1'b0}};
        end else if (res_state_reg == RES_IDLE && res_req_valid) begin
            for (h = 0; h < NHOLDER; h = h + 1) begin
                holder_reg[h] <= res_holder == h[HOLDER_W-1:0];
            end
        end
    end

    // REFERENCES
    reg [NENTRY-1:0] referenced;
    reg [NENTRY-1:0] referenced_next;
    always @(*) begin
        mask_next       = mask_reg;
        referenced      = {NENTRY{1'b0}};
        referenced_next = {NENTRY{1'b0}};
        for (h = 0; h < NHOLDER; h = h + 1) begin
            if ((rel_sched_valid && rel_sched_holder == h[HOLDER_W-1:0])
                || (rel_mul_valid && rel_mul_holder == h[HOLDER_W-1:0])) begin
                mask_next[h*NENTRY+:NENTRY] = {NENTRY{1'b0}};
            end
            if (commit && holder_reg[h]) begin
                mask_next[h*NENTRY+:NENTRY] = claimed_reg;
            end
            referenced      = referenced | mask_reg[h*NENTRY+:NENTRY];
            referenced_next = referenced_next | mask_next[h*NENTRY+:NENTRY];
        end
    end

    wire [NENTRY-1:0] released = referenced & ~referenced_next;

    // PER-ENTRY DECODE
    reg [NENTRY-1:0] is_free;
    reg [NENTRY-1:0] is_pend;
    reg [NENTRY-1:0] is_valid;
    reg [NENTRY-1:0] is_live;
    reg [NENTRY-1:0] code_match;
    integer e;
    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            is_free[e]    = (state_reg[3*e+:3] == ENTRY_FREE);
            is_pend[e]    = (state_reg[3*e+:3] == ENTRY_PEND);
            is_valid[e]   = (state_reg[3*e+:3] == ENTRY_VALID);
            is_live[e]    = is_pend[e] | is_valid[e] | (state_reg[3*e+:3] == ENTRY_GRANT);
            code_match[e] = (tag_code_reg[CW*e+:CW] == inval_code);
        end
    end

    wire [NENTRY-1:0] eligible = ~referenced & (is_free | is_valid);

    // STALE ENTRIES
    // A job can leave code_in_use a few cycles before its release arrives. An entry
    // of a reloaded code that is still held then is marked stale, is never shared
    // again and is dropped at its release.
    reg [NENTRY-1:0] stale_reg;
    wire [NENTRY-1:0] stale_next = (stale_reg | ({NENTRY{inval_valid}} & code_match & is_live))
        & referenced_next;

    always @(posedge clk) begin
        if (!rst_n) begin
            stale_reg <= {NENTRY{1'b0}};
        end else begin
            stale_reg <= stale_next;
        end
    end

    // VICTIM WRITE
    // A victim is looked up in one cycle and written in the next, so that the state and tag
    // writes start from a decoded entry. Victims are unreferenced and claimed, so no other
    // event acts on them in between.
    wire [    EW-1:0] sat_entry = entries_reg[EW*sat_reg+:EW];
    wire [    CW-1:0] sat_code = res_req_codes[CW*sat_reg+:CW];
    wire [    RW-1:0] sat_rate = res_req_rates[RW*sat_reg+:RW];
    reg               victim_write_reg;
    reg  [NENTRY-1:0] victim_onehot_reg;
    reg  [    CW-1:0] victim_code_reg;
    reg  [    RW-1:0] victim_rate_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            victim_write_reg <= 1'b0;
        end else begin
            victim_write_reg <= (res_state_reg == RES_WRITE) & ~sat_hit_reg;
        end
    end

    always @(posedge clk) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            victim_onehot_reg[e] <= sat_entry == e[EW-1:0];
        end
        victim_code_reg <= sat_code;
        victim_rate_reg <= sat_rate;
    end

    // ENTRY STATE UPDATE
    reg [2:0] entry_state;
    always @(*) begin
        state_next = state_reg;
        for (e = 0; e < NENTRY; e = e + 1) begin
            entry_state = state_reg[3*e+:3];

            if (fill_done_valid && fill_done_entry == e[EW-1:0]) begin
                if (entry_state == ENTRY_GRANT) begin
                    entry_state = ENTRY_VALID;
                end else if (entry_state == ENTRY_DEAD) begin
                    entry_state = ENTRY_FREE;
                end
            end

            if (fill_grant_valid && fill_grant_entry == e[EW-1:0]
                && entry_state == ENTRY_PEND) begin
                entry_state = ENTRY_GRANT;
            end

            // A running fill cannot be stopped, so its entry is dropped when the fill ends
            if ((inval_valid && code_match[e] && !referenced_next[e])
                || (released[e] && stale_reg[e])) begin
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

            // A shared pending entry whose other users left during this reservation
            if (commit && claimed_reg[e] && entry_state == ENTRY_FREE) begin
                entry_state = ENTRY_PEND;
            end

            if (victim_write_reg && victim_onehot_reg[e]) begin
                entry_state = ENTRY_PEND;
            end

            state_next[3*e+:3] = entry_state;
        end
    end

    // TAGS
    always @(posedge clk) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            if (victim_write_reg && victim_onehot_reg[e]) begin
                tag_code_reg[CW*e+:CW] <= victim_code_reg;
                tag_rate_reg[RW*e+:RW] <= victim_rate_reg;
            end
        end
    end

    // AGE ORDER
    // Age moves are applied one cycle late to keep the release decode out of the age update.
    // A move is found by comparing the state and references with those of the cycle before,
    // not by registering the update's decisions, so the release ports reach no age input.
    // A pick in that cycle may take a slightly younger entry.
    reg [NENTRY-1:0] busy_before_reg;  // not free in the cycle before
    reg [NENTRY-1:0] referenced_before_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            busy_before_reg       <= {NENTRY{1'b0}};
            referenced_before_reg <= {NENTRY{1'b0}};
        end else begin
            busy_before_reg       <= ~is_free;
            referenced_before_reg <= referenced;
        end
    end

    wire [NENTRY-1:0] make_oldest = is_free & busy_before_reg;
    wire [NENTRY-1:0] make_youngest = referenced_before_reg & ~referenced & ~is_free;

    wire              oldest_valid;
    wire [NENTRY-1:0] oldest_onehot;
    wire [    EW-1:0] oldest_entry;

    brq_code_lru u_lru (
        .clk          (clk),
        .rst_n        (rst_n),
        .make_oldest  (make_oldest),
        .make_youngest(make_youngest),
        .candidates   (eligible & ~claimed_reg),
        .oldest_valid (oldest_valid),
        .oldest_onehot(oldest_onehot),
        .oldest_entry (oldest_entry)
    );

    // TAG COMPARE
    // The 37-bit compare is split over two registered halves.
    reg [NENTRY-1:0] low_equal;
    reg [NENTRY-1:0] high_equal;
    always @(*) begin
        for (e = 0; e < NENTRY; e = e + 1) begin
            low_equal[e] = (tag_code_reg[CW*e+:CW] == look0_code_reg)
                && (tag_rate_reg[RW*e+:HALF_W] == look0_rate_reg[HALF_W-1:0]);
            high_equal[e] = (tag_rate_reg[RW*e+HALF_W+:HALF_W] == look0_rate_reg[RW-1:HALF_W]);
        end
    end

    wire [NENTRY-1:0] hit_onehot = look1_low_reg & look1_high_reg & is_live & ~stale_reg;
    reg  [    EW-1:0] hit_entry;
    always @(*) begin
        hit_entry = {EW{1'b0}};
        for (e = 0; e < NENTRY; e = e + 1) begin
            hit_entry = hit_entry | ({EW{hit_onehot[e]}} & e[EW-1:0]);
        end
    end

    // RESERVATION SEQUENCE
    wire [SW-1:0] last_sat = res_req_nsat[SW-1:0] - {{(SW - 1) {1'b0}}, 1'b1};
    wire          nsat_bad = (res_req_nsat == {(SW + 1) {1'b0}}) || (res_req_nsat > NSAT[SW:0]);

    always @(*) begin
        res_state_next = res_state_reg;
        sat_next       = sat_reg;
        hit_next       = hit_reg;
        entries_next   = entries_reg;
        claimed_next   = claimed_reg;
        fail_next      = fail_reg;

        if (look1_valid_reg) begin
            hit_next[look1_sat_reg]            = |hit_onehot;
            entries_next[EW*look1_sat_reg+:EW] = hit_entry;
            claimed_next                       = claimed_reg | hit_onehot;
        end

        case (res_state_reg)
            RES_IDLE: begin
                if (res_req_valid) begin
                    sat_next     = {SW{1'b0}};
                    hit_next     = {NSAT{1'b0}};
                    entries_next = {NSAT * EW{1'b0}};
                    claimed_next = {NENTRY{1'b0}};
                    fail_next    = nsat_bad;
                    if (nsat_bad) begin
                        res_state_next = RES_DONE;
                    end else begin
                        res_state_next = RES_LOOK;
                    end
                end
            end

            RES_LOOK: begin
                sat_next = sat_reg + {{(SW - 1) {1'b0}}, 1'b1};
                if (sat_reg == last_sat) begin
                    res_state_next = RES_DRAIN;
                end
            end

            RES_DRAIN: begin
                sat_next = {SW{1'b0}};
                if (!look0_valid_reg && !look1_valid_reg) begin
                    res_state_next = RES_ALLOC;
                end
            end

            // One miss per cycle takes the oldest free or unreferenced entry
            RES_ALLOC: begin
                sat_next = sat_reg + {{(SW - 1) {1'b0}}, 1'b1};
                if (!sat_hit_reg) begin
                    if (oldest_valid) begin
                        entries_next[EW*sat_reg+:EW] = oldest_entry;
                        claimed_next                 = claimed_reg | oldest_onehot;
                    end else begin
                        fail_next = 1'b1;
                    end
                end
                if (!sat_hit_reg && !oldest_valid) begin
                    res_state_next = RES_DONE;
                end else if (sat_reg == last_sat) begin
                    sat_next       = {SW{1'b0}};
                    res_state_next = RES_WRITE;
                end
            end

            RES_WRITE: begin
                sat_next = sat_reg + {{(SW - 1) {1'b0}}, 1'b1};
                if (sat_reg == last_sat) begin
                    res_state_next = RES_FLUSH;
                end
            end

            RES_FLUSH: begin
                res_state_next = RES_DONE;
            end

            RES_DONE: begin
                res_state_next = RES_IDLE;
            end

            default: begin
                res_state_next = RES_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= {3 * NENTRY{1'b0}};
            mask_reg        <= {NENTRY * NHOLDER{1'b0}};
            res_state_reg   <= RES_IDLE;
            sat_reg         <= {SW{1'b0}};
            look0_valid_reg <= 1'b0;
            look0_sat_reg   <= {SW{1'b0}};
            look1_valid_reg <= 1'b0;
            look1_sat_reg   <= {SW{1'b0}};
            hit_reg         <= {NSAT{1'b0}};
            sat_hit_reg     <= 1'b0;
            entries_reg     <= {NSAT * EW{1'b0}};
            claimed_reg     <= {NENTRY{1'b0}};
            fail_reg        <= 1'b0;
            rsp_valid_reg   <= 1'b0;
            rsp_ok_reg      <= 1'b0;
        end else begin
            state_reg       <= state_next;
            mask_reg        <= mask_next;
            res_state_reg   <= res_state_next;
            sat_reg         <= sat_next;
            look0_valid_reg <= (res_state_reg == RES_LOOK);
            look0_sat_reg   <= sat_reg;
            look1_valid_reg <= look0_valid_reg;
            look1_sat_reg   <= look0_sat_reg;
            hit_reg         <= hit_next;
            sat_hit_reg     <= hit_next[sat_next];
            entries_reg     <= entries_next;
            claimed_reg     <= claimed_next;
            fail_reg        <= fail_next;
            rsp_valid_reg   <= (res_state_reg == RES_DONE);
            rsp_ok_reg      <= commit;
        end
    end

    // Compare operands are data and are not reset
    always @(posedge clk) begin
        look0_code_reg <= sat_code;
        look0_rate_reg <= sat_rate;
        look1_low_reg  <= low_equal;
        look1_high_reg <= high_equal;
    end

    // OUTPUTS
    assign res_req_ready   = (res_state_reg == RES_DONE);
    assign res_rsp_valid   = rsp_valid_reg;
    assign res_rsp_ok      = rsp_ok_reg;
    assign res_rsp_entries = entries_reg & {NSAT * EW{rsp_ok_reg}};
    assign entry_valid     = is_valid;
    assign entry_fillable  = is_pend & referenced & ~stale_reg;

endmodule

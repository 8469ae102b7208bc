// Spectrum cache ownership and reservation answers under the requests and releases of sched
`include "brq_defs.vh"

module brq_code_cache_formal (
    input logic                    clk,
    input logic                    res_req_valid,
    input logic [  `BRQ_CTX_W-1:0] res_req_ctx,
    input logic [  `BRQ_JOB_W-1:0] res_req_job,
    input logic [ `BRQ_CODE_W-1:0] res_req_code,
    input logic [ `BRQ_RATE_W-1:0] res_req_rate,
    input logic                    fill_grant_valid,
    input logic [`BRQ_ENTRY_W-1:0] fill_grant_entry,
    input logic                    fill_done_valid,
    input logic [`BRQ_ENTRY_W-1:0] fill_done_entry,
    input logic                    rel_sched_valid,
    input logic [`BRQ_ENTRY_W-1:0] rel_sched_entry,
    input logic                    rel_mul_valid,
    input logic [`BRQ_ENTRY_W-1:0] rel_mul_entry,
    input logic                    inval_valid,
    input logic [ `BRQ_CODE_W-1:0] inval_code,
    input logic [`BRQ_ENTRY_W-1:0] watch_pick
);

    localparam int NENTRY = `BRQ_NENTRY;
    localparam int EW = `BRQ_ENTRY_W;
    localparam int CW = `BRQ_CODE_W;
    localparam int RW = `BRQ_RATE_W;
    localparam int TW = CW + RW;
    localparam int REF_LIMIT = 60;  // below the 6-bit count with two requests in flight

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic                    res_req_ready;
    logic                    res_rsp_valid;
    logic [        EW-1:0]   res_rsp_entry;
    logic [    NENTRY-1:0]   entry_valid;
    logic [    NENTRY-1:0]   entry_fillable;

    brq_code_cache dut (
        .clk             (clk),
        .rst_n           (rst_n),
        .res_req_valid   (res_req_valid),
        .res_req_ready   (res_req_ready),
        .res_req_ctx     (res_req_ctx),
        .res_req_job     (res_req_job),
        .res_req_code    (res_req_code),
        .res_req_rate    (res_req_rate),
        .res_rsp_valid   (res_rsp_valid),
        .res_rsp_entry   (res_rsp_entry),
        .entry_valid     (entry_valid),
        .entry_fillable  (entry_fillable),
        .fill_grant_valid(fill_grant_valid),
        .fill_grant_entry(fill_grant_entry),
        .fill_done_valid (fill_done_valid),
        .fill_done_entry (fill_done_entry),
        .rel_sched_valid (rel_sched_valid),
        .rel_sched_entry (rel_sched_entry),
        .rel_mul_valid   (rel_mul_valid),
        .rel_mul_entry   (rel_mul_entry),
        .inval_valid     (inval_valid),
        .inval_code      (inval_code)
    );

    // REQUESTS IN FLIGHT
    logic          take;
    logic [3:0]    take_pipe;
    logic [TW-1:0] tag_pipe [4];
    logic [TW-1:0] req_tag;
    logic [TW-1:0] rsp_tag;
    logic [2:0]    in_flight;

    assign take = res_req_valid && res_req_ready;
    assign req_tag = {res_req_code, res_req_rate};
    assign rsp_tag = tag_pipe[3];
    assign in_flight = 3'(take_pipe[0]) + 3'(take_pipe[1]) + 3'(take_pipe[2]) + 3'(take_pipe[3]);

    // REFERENCES, FILLS AND THE WATCHED ENTRY
    // The watched entry is any entry, picked in the reset cycle and held for the run.
    logic [5:0]        refs     [NENTRY];
    logic [NENTRY-1:0] filling;
    logic [EW-1:0]     watch;
    logic [TW-1:0]     watch_tag;
    logic              watch_reloaded;
    logic              req_pending;
    logic [TW-1:0]     req_pending_tag;

    logic [NENTRY-1:0] held;
    logic [NENTRY-1:0] busy;
    logic [EW:0]       busy_count;
    always_comb begin
        busy_count = '0;
        for (int e = 0; e < NENTRY; e++) begin
            held[e] = refs[e] != 6'd0;
            busy[e] = held[e] || filling[e];
            busy_count = busy_count + (EW + 1)'(busy[e]);
        end
    end

    logic rsp_watch;
    logic was_valid;
    logic was_fillable;
    assign rsp_watch = res_rsp_valid && res_rsp_entry == watch;

    always_ff @(posedge clk) begin
        if (init) watch <= watch_pick;
        if (!rst_n) begin
            take_pipe      <= '0;
            filling        <= '0;
            watch_reloaded <= 1'b0;
            req_pending    <= 1'b0;
            was_valid      <= 1'b0;
            was_fillable   <= 1'b0;
            for (int e = 0; e < NENTRY; e++) refs[e] <= '0;
        end else begin
            take_pipe <= {take_pipe[2:0], take};
            tag_pipe[0] <= req_tag;
            for (int s = 1; s < 4; s++) tag_pipe[s] <= tag_pipe[s-1];
            req_pending <= res_req_valid && !res_req_ready;
            req_pending_tag <= req_tag;

            for (int e = 0; e < NENTRY; e++) begin
                refs[e] <= refs[e] + 6'(res_rsp_valid && res_rsp_entry == EW'(e))
                    - 6'(rel_sched_valid && rel_sched_entry == EW'(e))
                    - 6'(rel_mul_valid && rel_mul_entry == EW'(e));
            end
            if (fill_grant_valid) filling[fill_grant_entry] <= 1'b1;
            if (fill_done_valid) filling[fill_done_entry] <= 1'b0;

            was_valid <= entry_valid[watch] && held[watch];
            was_fillable <= entry_fillable[watch] && held[watch]
                && !(fill_grant_valid && fill_grant_entry == watch)
                && !(inval_valid && inval_code == watch_tag[TW-1:RW]);
            if (rsp_watch && !held[watch]) watch_tag <= rsp_tag;
            if (!held[watch]) watch_reloaded <= 1'b0;
            else if (inval_valid && inval_code == watch_tag[TW-1:RW]) watch_reloaded <= 1'b1;
        end
    end

    // NEIGHBOUR RULES
    // A request holds until taken, and a release names a referenced entry. A fill is
    // granted by a holder to a fillable entry and ends on a granted one. A reload never
    // names the code of a request in flight, because that code is in use. Sched keeps the
    // busy entries, which are the referenced ones and those with a fill running, below the
    // entries a request could need.
    always_comb begin
        if (!rst_n) begin
            assume (!res_req_valid && !fill_grant_valid && !fill_done_valid);
            assume (!rel_sched_valid && !rel_mul_valid && !inval_valid);
        end else begin
            if (req_pending) assume (res_req_valid && req_tag == req_pending_tag);
            if (rel_sched_valid) assume (held[rel_sched_entry]);
            if (rel_mul_valid) assume (held[rel_mul_entry]);
            if (rel_sched_valid && rel_mul_valid && rel_sched_entry == rel_mul_entry)
                assume (refs[rel_sched_entry] >= 6'd2);
            if (fill_grant_valid)
                assume (entry_fillable[fill_grant_entry] && held[fill_grant_entry]);
            if (fill_done_valid) assume (filling[fill_done_entry]);
            if (fill_grant_valid && fill_done_valid) assume (fill_grant_entry != fill_done_entry);
            if (take) assume (32'(busy_count) + 32'(in_flight) < NENTRY);
            for (int e = 0; e < NENTRY; e++) if (take) assume (refs[e] < 6'(REF_LIMIT));
            if (inval_valid && res_req_valid) assume (inval_code != res_req_code);
            for (int s = 0; s < 4; s++)
                if (inval_valid && take_pipe[s]) assume (inval_code != tag_pipe[s][TW-1:RW]);
        end
    end

    // PROPERTIES
    // A referenced entry is never given to another satellite, never given again after a
    // reload of its code, and never loses its spectrum or its pending fill.
    a_rsp_latency : assert property (@(posedge clk) !rst_n || res_rsp_valid == take_pipe[3]);
    a_owner_kept : assert property (@(posedge clk) !rst_n || !rsp_watch || !held[watch]
        || (rsp_tag == watch_tag && !watch_reloaded));
    a_valid_kept : assert property (@(posedge clk) !rst_n || !held[watch] || !was_valid
        || entry_valid[watch]);
    a_fill_kept : assert property (@(posedge clk) !rst_n || !held[watch] || !was_fillable
        || entry_fillable[watch]);

    // An answer names a live entry, and the referenced entry of its satellite if there is one
    a_shared : assert property (@(posedge clk) !rst_n || !res_rsp_valid || !held[watch]
        || watch_reloaded || rsp_tag != watch_tag || res_rsp_entry == watch);
    a_rsp_live : assert property (@(posedge clk) !rst_n || !res_rsp_valid
        || entry_valid[res_rsp_entry] || entry_fillable[res_rsp_entry] || filling[res_rsp_entry]);

    // INDUCTION INVARIANTS
    // These tie the cache to the harness. Each count is the harness count plus the releases
    // still in the input registers and an answer in its response cycle. A referenced entry
    // is live, a pending or stale entry is referenced, and no count nears its limit. Live
    // entries that are not stale have distinct tags, and the release order is transitive.
    // The watched entry holds the tag of its satellite and is stale after a reload of its
    // code.
    localparam logic [2:0] GRANT = 3'd2;
    localparam logic [2:0] DEAD = 3'd4;

    logic [NENTRY-1:0] count_match;
    logic [NENTRY-1:0] referenced_live;
    logic [NENTRY-1:0] filling_state;
    logic [TW-1:0]     req_held;
    logic              ask_match;
    logic [NENTRY-1:0] compare_match;
    logic              tags_unique;
    logic              order_total;
    logic [NENTRY*NENTRY-1:0] older;
    logic [TW-1:0]     tag_of [NENTRY];
    always_comb begin
        tags_unique = 1'b1;
        order_total = 1'b1;
        older = dut.u_lru.older;
        for (int i = 0; i < NENTRY; i++) begin
            for (int j = 0; j < NENTRY; j++) begin
                for (int k = 0; k < NENTRY; k++) begin
                    if (older[i*NENTRY+j] && older[j*NENTRY+k] && !older[i*NENTRY+k])
                        order_total = 1'b0;
                end
            end
        end
        for (int e = 0; e < NENTRY; e++) begin
            tag_of[e] = {dut.tag_code_reg[CW*e+:CW], dut.tag_rate_reg[RW*e+:RW]};
            compare_match[e] = {dut.low_equal_reg[e], dut.high_equal_reg[e]}
                == {tag_of[e][TW-1:RW] == dut.req_code_reg
                    && tag_of[e][RW/2-1:0] == dut.req_rate_reg[RW/2-1:0],
                    tag_of[e][RW-1:RW/2] == dut.req_rate_reg[RW-1:RW/2]};
        end
        for (int e = 0; e < NENTRY; e++) begin
            for (int f = e + 1; f < NENTRY; f++) begin
                if (dut.is_live[e] && !dut.stale_reg[e] && dut.is_live[f] && !dut.stale_reg[f]
                    && tag_of[e] == tag_of[f]) tags_unique = 1'b0;
            end
        end
        req_held = take_pipe[1] ? tag_pipe[1] : tag_pipe[2];
        ask_match = {dut.ask_code_reg, dut.ask_rate_reg} == tag_pipe[0];
        for (int e = 0; e < NENTRY; e++) begin
            filling_state[e] = dut.state_now[3*e+:3] == GRANT || dut.state_now[3*e+:3] == DEAD;
            count_match[e] = dut.count_reg[6*e+:6] == refs[e]
                + 6'(dut.rel_mul_hit[e]) + 6'(dut.rel_sched_hit[e])
                + 6'(res_rsp_valid && res_rsp_entry == EW'(e));
            referenced_live[e] = (dut.count_reg[6*e+:6] == 6'd0 || dut.is_live[e])
                && (dut.count_reg[6*e+:6] != 6'd0 || !dut.is_pend[e] && !dut.stale_reg[e])
                && dut.state_now[3*e+:3] <= DEAD
                && 7'(refs[e]) + 7'(in_flight) <= 7'(REF_LIMIT + 1);
        end
    end

    a_pipeline : assert property (@(posedge clk) !rst_n || ({dut.rsp_valid_reg, dut.commit_reg,
        dut.pick_reg, dut.look_reg} == take_pipe
        && (!take_pipe[0] || ask_match)
        && (take_pipe[2:1] == '0 || {dut.req_code_reg, dut.req_rate_reg} == req_held)));
    a_compare : assert property (@(posedge clk) !rst_n || !dut.pick_reg || compare_match == '1);
    a_tags_unique : assert property (@(posedge clk) !rst_n || tags_unique);
    a_order_total : assert property (@(posedge clk) !rst_n || order_total);
    a_counts : assert property (@(posedge clk) !rst_n || count_match == '1);
    a_referenced_live : assert property (@(posedge clk) !rst_n || referenced_live == '1);
    a_watch_tag : assert property (@(posedge clk) !rst_n || !held[watch]
        || {dut.tag_code_reg[CW*watch+:CW], dut.tag_rate_reg[RW*watch+:RW]} == watch_tag);
    a_watch_stale : assert property (@(posedge clk) !rst_n || !held[watch] || !watch_reloaded
        || dut.stale_reg[watch]);
    a_filling : assert property (@(posedge clk) !rst_n || filling == filling_state);

endmodule

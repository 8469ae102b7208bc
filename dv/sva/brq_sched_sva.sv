// Protocol and invariant checks on the scheduler
`include "brq_defs.vh"

module brq_sched_sva #(
    parameter SLOT_CYCLES = 512,
    parameter CD_BUILD = 0
) (
    input logic clk,
    input logic rst_n,

    // SLOT LAUNCH
    input logic        launch_valid,
    input logic [`BRQ_TAG_W-1:0] launch_tag,
    input logic        kill_valid,
    input logic [ 2:0] kill_ctx,
    input logic [`BRQ_NJOB-1:0] kill_jobs,
    input logic        fold_blk_discard,
    input logic        blk_done_valid,
    input logic [`BRQ_TAG_W-1:0] blk_done_tag,
    input logic [`BRQ_RESBUF_W-1:0] res_space,

    // HANDSHAKES
    input logic        chk_req_valid,
    input logic        chk_req_ready,
    input logic [ 2:0] chk_req_ctx,
    input logic [15:0] chk_req_epoch,
    input logic [ 7:0] chk_req_len,
    input logic        res_req_valid,
    input logic        res_rsp_valid,
    input logic        rel_sched_valid,
    input logic [ 3:0] rel_held,
    input logic [ 7:0] rel_held_wait,
    input logic        grant_valid,
    input logic [`BRQ_TAG_W-1:0] grant_tag,
    input logic [2:0] drop_last,
    input logic [1:0] queue_valid,
    input logic [1:0] queue_block,
    input logic [5:0] queue_ctx,
    input logic [1:0] queue_kill,
    input logic [1:0] queue_satend,
    input logic [1:0] queue_drop,
    input logic        res_req_ready,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W+`BRQ_CODE_W+`BRQ_RATE_W-1:0] res_req_fields,
    input logic        fold_cmd_valid,
    input logic        fold_cmd_ready,
    input logic [`BRQ_TAG_W-1:0] fold_cmd_tag,
    input logic        desc_rd_req_valid,
    input logic        desc_rd_req_ready,
    input logic [31:0] desc_rd_req_addr,
    input logic [ 3:0] desc_rd_req_len,
    input logic        wr_req_valid,
    input logic        wr_req_ready,
    input logic [31:0] wr_req_addr,
    input logic [ 3:0] wr_req_len,
    input logic        wr_data_valid,
    input logic        wr_data_ready,
    input logic [63:0] wr_data,
    input logic        wr_data_last,

    // QUOTAS
    input logic [71:0] quota,
    input logic [ 7:0] quota_members
);

    localparam int NJOB = `BRQ_NJOB;

    // SLOT CLOCK
    int unsigned since_reset;
    int unsigned since_launch;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            since_reset  <= 0;
            since_launch <= 0;
        end else begin
            if (since_reset < SLOT_CYCLES + 1) since_reset <= since_reset + 1;
            since_launch <= launch_valid ? 1 : since_launch + 1;
        end
    end

    a_first_launch :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (since_reset == SLOT_CYCLES) |-> launch_valid);
    a_launch_period :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_valid |-> (since_reset == SLOT_CYCLES) || (since_launch == SLOT_CYCLES));
    a_no_early_launch :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (since_reset < SLOT_CYCLES) |-> !launch_valid);

    // KILLS STAY CLEAR OF LAUNCHES AND DISCARDS
    a_kill_not_launch :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) kill_valid |-> !launch_valid);
    a_kill_not_discard :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) kill_valid |-> !fold_blk_discard);

    // The launch queue marks its kill targets a cycle ahead of the pulse
    for (genvar a = 0; a < 2; a++) begin : g_queue_kill
        a_queue_kill :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            queue_valid[a] |-> queue_kill[a]
                == (kill_valid && queue_block[a] && queue_ctx[3*a+:3] == kill_ctx));
        a_queue_drop :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            queue_drop[a] == (queue_valid[a] && kill_valid && queue_block[a]
                && queue_ctx[3*a+:3] == kill_ctx && queue_satend[a]));
    end

    // KILL GENERATIONS
    // Own copy of the generations, flipped by the kill pulses at the ports
    logic [`BRQ_NCTX*NJOB-1:0] gen;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            gen <= '0;
        end else if (kill_valid) begin
            gen[kill_ctx*NJOB+:NJOB] <= gen[kill_ctx*NJOB+:NJOB] ^ kill_jobs;
        end
    end

    a_fold_cmd_gen :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        fold_cmd_valid && fold_cmd_ready
        |-> fold_cmd_tag[`BRQ_TAG_GEN]
            == gen[{fold_cmd_tag[`BRQ_TAG_CTX], fold_cmd_tag[`BRQ_TAG_JOB]}]);
    a_launch_gen :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK
        |-> launch_tag[`BRQ_TAG_GEN] == gen[{launch_tag[`BRQ_TAG_CTX], launch_tag[`BRQ_TAG_JOB]}]);

    // SCAN SLOTS
    // A scan slot carries only its job, generation and scan bits, and the base build has none.
    // A job's scan slots run from SFIRST to SLAST unless the job is killed on the way.
    logic [`BRQ_NCTX-1:0] scan_open;
    logic [`BRQ_NCTX*3-1:0] scan_job;
    wire launch_scan = launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_SCAN;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            scan_open <= '0;
            scan_job  <= '0;
        end else begin
            if (launch_scan) begin
                scan_open[launch_tag[`BRQ_TAG_CTX]] <= !launch_tag[`BRQ_TAG_SLAST];
                scan_job[launch_tag[`BRQ_TAG_CTX]*3+:3] <= launch_tag[`BRQ_TAG_JOB];
            end
            if (kill_valid && kill_jobs[scan_job[kill_ctx*3+:3]]) begin
                scan_open[kill_ctx] <= 1'b0;
            end
        end
    end

    a_scan_build :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) launch_scan |-> CD_BUILD != 0);
    a_scan_fields :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_scan |-> launch_tag[63:8] == '0 && launch_tag[71:68] == '0);
    a_scan_gen :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_scan
        |-> launch_tag[`BRQ_TAG_GEN] == gen[{launch_tag[`BRQ_TAG_CTX], launch_tag[`BRQ_TAG_JOB]}]);
    a_scan_order :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_scan |-> launch_tag[`BRQ_TAG_SFIRST] == !scan_open[launch_tag[`BRQ_TAG_CTX]]
            && (!scan_open[launch_tag[`BRQ_TAG_CTX]]
                || scan_job[launch_tag[`BRQ_TAG_CTX]*3+:3] == launch_tag[`BRQ_TAG_JOB]));

    // RESULT SPACE
    // A last block is granted only after a decision, a few cycles earlier, that saw det with
    // more free buffers than last blocks granted and not yet done or dropped from the queue.
    logic [4:0] last_out;
    logic grant_last;
    logic done_last;
    logic [11:0] room_seen;
    assign grant_last = grant_valid && grant_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK
        && grant_tag[`BRQ_TAG_JLAST];
    assign done_last = blk_done_valid && blk_done_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK
        && blk_done_tag[`BRQ_TAG_JLAST];
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            last_out  <= '0;
            room_seen <= '0;
        end else begin
            last_out  <= last_out + 5'(grant_last) - 5'(done_last) - 5'($countones(drop_last));
            room_seen <= {room_seen[10:0], 5'(res_space) > last_out};
        end
    end

    a_last_block_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) grant_last |-> |room_seen);

    // SPECTRUM ENTRIES
    // References the scheduler owns: reserved, less its releases and the satellite ends it has
    // launched, which the multiply releases. They cover one current satellite per context, the
    // satellite ends in the launch queue, and the releases held back for blocks that are still
    // short of the multiply. A launched block holds at most one entry up to the third launch
    // pulse after it, either as a satellite end or through a held release, so the cache never
    // holds more than 13 referenced entries at a reservation.
    localparam int QUEUE_DEPTH = 2;
    localparam int LAUNCHED_MAX = 3;
    int owned;
    logic launch_end;
    logic [LAUNCHED_MAX-1:0] recent_end;
    logic [3:0] held_waiting;
    for (genvar h = 0; h < 4; h++) begin : g_held
        assign held_waiting[h] = rel_held[h] && rel_held_wait[2*h+:2] != 2'd0;
    end
    assign launch_end = launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK
        && launch_tag[`BRQ_TAG_DHI] && launch_tag[`BRQ_TAG_CLAST];
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            owned      <= 0;
            recent_end <= '0;
        end else begin
            owned <= owned + int'(res_rsp_valid) - int'(rel_sched_valid) - int'(launch_end);
            if (launch_valid) recent_end <= {recent_end[LAUNCHED_MAX-2:0], launch_end};
        end
    end

    a_entries_owned :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        owned >= $countones(rel_held) && owned - $countones(rel_held) <= `BRQ_NCTX + QUEUE_DEPTH);
    a_entries_launched :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $countones(held_waiting) + $countones(recent_end) <= LAUNCHED_MAX);
    a_entry_bound :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        res_req_valid |-> owned + $countones(recent_end) <= `BRQ_NCTX + QUEUE_DEPTH + LAUNCHED_MAX);
    a_entry_bound_below_cache :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        `BRQ_NCTX + QUEUE_DEPTH + LAUNCHED_MAX < `BRQ_NENTRY);

    // HANDSHAKE STABILITY
    a_chk_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        chk_req_valid && !chk_req_ready |=> chk_req_valid && $stable({chk_req_ctx, chk_req_epoch, chk_req_len}));
    a_res_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        res_req_valid && !res_req_ready |=> res_req_valid && $stable(res_req_fields));
    a_desc_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_rd_req_valid && !desc_rd_req_ready
        |=> desc_rd_req_valid && $stable({desc_rd_req_addr, desc_rd_req_len}));
    a_wr_req_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable({wr_req_addr, wr_req_len}));
    a_wr_data_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        wr_data_valid && !wr_data_ready |=> wr_data_valid && $stable({wr_data, wr_data_last}));

    // A fold command may only be withdrawn by the kill of its own context
    a_fold_cmd_stable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        fold_cmd_valid && !fold_cmd_ready
        |=> (fold_cmd_valid && $stable(fold_cmd_tag))
            || (kill_valid && kill_ctx == $past(fold_cmd_tag[`BRQ_TAG_CTX])));

    // BURSTS
    a_wr_page :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        wr_req_valid |-> ({1'b0, wr_req_addr[11:3]} + {6'd0, wr_req_len}) < 10'd512);
    a_desc_page :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        desc_rd_req_valid |-> ({1'b0, desc_rd_req_addr[11:3]} + {6'd0, desc_rd_req_len}) < 10'd512);

    // QUOTAS SUM TO THE FRAME
    logic [11:0] quota_sum;
    always_comb begin
        quota_sum = 0;
        for (int c = 0; c < 8; c++) quota_sum += quota_members[c] ? quota[9*c+:9] : 12'd0;
    end
    a_quota_sum :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (quota_members != 8'd0) |-> (quota_sum == 12'd256));
    for (genvar c = 0; c < 8; c++) begin : g_quota
        a_quota_positive :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            quota_members[c] |-> (quota[9*c+:9] != 9'd0));
    end

endmodule

// Record accounting of one context
module brq_sched_ctx_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 7:0] occ,
    input logic [ 7:0] fin,
    input logic [ 2:0] rec_ptr,
    input logic [ 2:0] alloc_num,
    input logic [ 7:0] hold,
    input logic        rec_done,
    input logic        fetch_err,
    input logic [ 2:0] fetch_num,
    input logic        alloc,
    input logic        enable,
    input logic        drain,
    input logic        error,
    input logic [ 3:0] rring_log2,
    input logic [15:0] rring_head,
    input logic [15:0] rring_tail
);

    // A record is written only for the oldest job, once its fields are final
    a_record_ready :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        rec_done |-> occ[rec_ptr] && fin[rec_ptr]);

    // RING ORDER
    // The jobs held are exactly the numbers from the record pointer up to the next number to
    // be given, so no job is lost or held twice and records leave in fetch order.
    logic [7:0] window;
    always_comb begin
        window = '0;
        for (int j = 0; j < 8; j++) begin
            if (3'(j - rec_ptr) < 3'(alloc_num - rec_ptr)) window[j] = 1'b1;
        end
        if (alloc_num == rec_ptr && occ[rec_ptr]) window = '1;
    end
    a_jobs_contiguous :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) occ == window);
    a_no_alloc_when_full :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) alloc |-> !occ[alloc_num]);
    a_pointer_moves_on_leave :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        $past(occ[rec_ptr]) && !occ[$past(rec_ptr)] && !$past(fetch_err)
        |-> rec_ptr == 3'($past(rec_ptr) + 1));

    // Every job is freed by its one record write, failed or not, or by a fetch error
    for (genvar j = 0; j < 8; j++) begin : g_job
        a_freed_once :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            occ[j] && !$past(occ[j]) |-> !fin[j]);
        a_freed_by_record :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            $past(occ[j]) && !occ[j]
            |-> $past(rec_done && rec_ptr == j) || $past(fetch_err && fetch_num == j));

        // A satellite entry is held only for an occupied job, so its codes stay in use
        a_hold_occupied :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1) hold[j] |-> occ[j]);

        // A job is taken only by a fetch that starts while fetching is allowed
        a_fetch_allowed :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            occ[j] && !$past(occ[j]) |-> $past(enable && !drain && !error));
    end

    // RECORD RING ROOM
    // The check holds while the host moves its tail only forward and never past the head. A
    // tail that breaks this turns it off until the ring is empty again.
    logic [15:0] tail_last;
    logic        tail_ok;
    logic        host_sane;
    logic [16:0] pending;
    logic [ 8:0] ring_size;
    assign host_sane = (rring_tail == rring_head)
        || (tail_ok && 16'(rring_tail - tail_last) <= 16'(rring_head - tail_last));
    assign pending = {1'b0, 16'(rring_head - rring_tail)};
    assign ring_size = 9'd1 << ((rring_log2 > 4'd8) ? 4'd8 : rring_log2);
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            tail_last <= rring_tail;
            tail_ok   <= 1'b1;
        end else begin
            tail_last <= rring_tail;
            tail_ok   <= host_sane;
        end
    end

    // Records written and not taken, plus the slots reserved by fetched jobs, fit in the ring
    a_record_ring_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        host_sane && (occ != 8'd0) |-> pending + 17'($countones(occ)) <= 17'(ring_size));

endmodule

module brq_sched_arb_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [`BRQ_NCTX-1:0]    backlog,
    input logic [`BRQ_NCTX-1:0]    live,
    input logic [`BRQ_NCTX*9-1:0]  quota,
    input logic [`BRQ_NCTX*12-1:0] deficit,
    input logic                    done,
    input logic [`BRQ_CTX_W-1:0]   winner
);

    localparam int NCTX = `BRQ_NCTX;

    // DECISION TIMING
    logic [4:0] pending;
    logic [NCTX-1:0] grantable;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            pending   <= '0;
            grantable <= '0;
        end else begin
            pending <= {pending[3:0], start};
            if (start) grantable <= backlog & live;
        end
    end

    a_arb_done :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) done == pending[4]);
    a_arb_one_at_a_time :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) start |-> pending == '0);
    a_arb_winner_grantable :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        done && grantable != '0 |-> grantable[winner]);

    // TWO-CONTEXT LEDGER
    // A run starts at a decision where exactly two contexts are backlogged, both with a slot
    // to grant and both with deficit zero, and lasts while every decision sees the same two
    // with the same quotas. Over a run the first context gains its quota at every decision
    // and pays the sum S of both quotas at each grant. The ledger L stays in -S <= 2 L < S,
    // so any S decisions grant exactly the quota. The formal proof of the arbiter covers two
    // members, where S is 256.
    logic            run;
    logic [NCTX-1:0] run_pair;
    logic [NCTX*9-1:0] run_quota;
    int              ledger;
    logic            pair_start;
    logic            pair_zero;

    always_comb begin
        pair_zero = 1'b1;
        for (int c = 0; c < NCTX; c++)
            if (backlog[c] && deficit[12*c+:12] != 12'd0) pair_zero = 1'b0;
    end
    assign pair_start = start && backlog == live && $countones(backlog) == 2;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            run    <= 1'b0;
            ledger <= 0;
        end else begin
            if (start) begin
                if (run && pair_start && backlog == run_pair && quota == run_quota) begin
                    run <= 1'b1;
                end else if (pair_start && pair_zero) begin
                    run       <= 1'b1;
                    run_pair  <= backlog;
                    run_quota <= quota;
                    ledger    <= 0;
                end else begin
                    run <= 1'b0;
                end
            end
            if (run && done) begin
                ledger <= ledger + int'(run_quota[9*first_of(run_pair)+:9])
                    - (int'(winner) == first_of(run_pair) ? pair_sum(run_pair, run_quota) : 0);
            end
        end
    end

    function automatic int first_of(input logic [NCTX-1:0] pair);
        first_of = 0;
        for (int c = NCTX - 1; c >= 0; c--) if (pair[c]) first_of = c;
    endfunction

    function automatic int pair_sum(input logic [NCTX-1:0] pair, input logic [NCTX*9-1:0] quotas);
        pair_sum = 0;
        for (int c = 0; c < NCTX; c++) if (pair[c]) pair_sum += int'(quotas[9*c+:9]);
    endfunction

    a_arb_ledger :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        run |-> 2 * ledger >= -pair_sum(run_pair, run_quota)
            && 2 * ledger < pair_sum(run_pair, run_quota));

endmodule

bind brq_sched brq_sched_sva #(
    .SLOT_CYCLES(SLOT_CYCLES),
    .CD_BUILD(CD_BUILD)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .launch_valid(launch_valid),
    .launch_tag(launch_tag),
    .kill_valid(kill_valid),
    .kill_ctx(kill_ctx),
    .kill_jobs(kill_jobs),
    .fold_blk_discard(fold_blk_discard),
    .blk_done_valid(blk_done_valid),
    .blk_done_tag(blk_done_tag),
    .res_space(res_space),
    .chk_req_valid(chk_req_valid),
    .chk_req_ready(chk_req_ready),
    .chk_req_ctx(chk_req_ctx),
    .chk_req_epoch(chk_req_epoch),
    .chk_req_len(chk_req_len),
    .res_req_valid(res_req_valid),
    .res_rsp_valid(res_rsp_valid),
    .rel_sched_valid(rel_sched_valid),
    .rel_held(u_release.held_valid_reg),
    .rel_held_wait(u_release.held_wait_reg),
    .grant_valid(u_grant.push_valid),
    .grant_tag(u_grant.push_tag),
    .drop_last(drop_last),
    .queue_valid(u_launch.q_valid_reg),
    .queue_block(u_launch.age_block),
    .queue_ctx(u_launch.age_ctx),
    .queue_kill(u_launch.age_kill_reg),
    .queue_satend(u_launch.age_satend),
    .queue_drop(u_launch.age_drop_reg),
    .res_req_ready(res_req_ready),
    .res_req_fields({res_req_ctx, res_req_job, res_req_code, res_req_rate}),
    .fold_cmd_valid(fold_cmd_valid),
    .fold_cmd_ready(fold_cmd_ready),
    .fold_cmd_tag(fold_cmd_tag),
    .desc_rd_req_valid(desc_rd_req_valid),
    .desc_rd_req_ready(desc_rd_req_ready),
    .desc_rd_req_addr(desc_rd_req_addr),
    .desc_rd_req_len(desc_rd_req_len),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_req_addr(wr_req_addr),
    .wr_req_len(wr_req_len),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data(wr_data),
    .wr_data_last(wr_data_last),
    .quota(quota),
    .quota_members(quota_members)
);

bind brq_sched_ctx brq_sched_ctx_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .occ(occ_reg),
    .fin(fin_reg),
    .rec_ptr(rec_ptr_reg),
    .alloc_num(alloc_num_reg),
    .hold(hold_job),
    .rec_done(here_rec),
    .fetch_err(here_ferr),
    .fetch_num(fetch_num_reg),
    .alloc(here_alloc),
    .enable(enable),
    .drain(drain),
    .error(error),
    .rring_log2(rring_log2),
    .rring_head(rring_head),
    .rring_tail(rring_tail)
);

bind brq_sched_arb brq_sched_arb_sva u_arb_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .start  (start),
    .backlog(backlog),
    .live   (live),
    .quota  (quota),
    .deficit(deficit_reg),
    .done   (done),
    .winner (winner)
);

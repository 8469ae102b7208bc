// Partition isolation and single completion checks on the scheduler
`include "brq_defs.vh"

module brq_sched_check_part_sva (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [    `BRQ_NCTX*`BRQ_CELL_W-1:0] region_first,
    input logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count,
    input logic                                 alloc_valid,
    input logic [               `BRQ_CTX_W-1:0] fetch_ctx,
    input logic                                 fetch_job,
    input logic                                 word_valid,
    input logic [                          5:0] word_index,
    input logic [              `BRQ_AXI_DW-1:0] word_data,
    input logic                                 fetch_done_valid,
    input logic                                 fetch_err_valid,
    input logic                                 chk_req_valid,
    input logic                                 chk_req_ready,
    input logic [               `BRQ_CTX_W-1:0] chk_req_ctx,
    input logic [             `BRQ_EPOCH_W-1:0] chk_req_epoch,
    input logic [           `BRQ_WIN_LEN_W-1:0] chk_req_len,
    input logic                                 chk_rsp_valid,
    input logic                                 chk_rsp_window_ok,
    input logic                                 chk_rsp_capture_ok,
    input logic                                 val_valid,
    input logic [               `BRQ_CTX_W-1:0] val_ctx,
    input logic                                 val_job,
    input logic                                 val_ok
);

    localparam int CW = `BRQ_CTX_W;
    localparam int LW = `BRQ_CELL_W;

    // DESCRIPTOR UNDER CHECK
    logic open;
    logic fetching;
    logic head_seen;
    logic [CW-1:0] desc_ctx;
    logic desc_job;
    logic [15:0] desc_epoch;
    logic [12:0] desc_ns;
    logic [5:0] desc_nsat;
    logic [5:0] desc_ncell;
    logic [31:0] cells;

    // SPAN CHECK
    logic req_fresh;
    logic [CW-1:0] req_ctx;
    logic [`BRQ_EPOCH_W-1:0] req_epoch;
    logic [`BRQ_WIN_LEN_W-1:0] req_len;
    logic certified;

    wire cell_word = word_valid && head_seen && word_index >= 6'd2 + desc_nsat
        && 7'(word_index) < 7'd2 + 7'(desc_nsat) + 7'(desc_ncell);
    wire req_match = req_fresh && head_seen && req_ctx == desc_ctx && req_epoch == desc_epoch
        && 13'(req_len) == desc_ns;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            open      <= 1'b0;
            fetching  <= 1'b0;
            head_seen <= 1'b0;
            req_fresh <= 1'b0;
            certified <= 1'b0;
        end else begin
            if (alloc_valid) begin
                open      <= 1'b1;
                fetching  <= 1'b1;
                head_seen <= 1'b0;
                desc_ctx  <= fetch_ctx;
                desc_job  <= fetch_job;
                cells     <= '0;
                certified <= 1'b0;
            end
            if (fetch_done_valid || fetch_err_valid) fetching <= 1'b0;
            if (fetch_err_valid || val_valid) open <= 1'b0;

            if (word_valid && word_index == 6'd0) begin
                head_seen  <= 1'b1;
                desc_epoch <= word_data[`BRQ_D0_EPOCH];
                desc_ns    <= 13'(word_data[`BRQ_D0_NC]) * 13'(word_data[`BRQ_D0_SPAN]);
                desc_nsat  <= {1'b0, word_data[`BRQ_D0_NSAT]};
                desc_ncell <= word_data[`BRQ_D0_NCELL];
            end
            if (cell_word) cells[word_data[`BRQ_DC_CELL]] <= 1'b1;

            if (chk_req_valid && chk_req_ready) begin
                req_fresh <= open && !alloc_valid;
                req_ctx   <= chk_req_ctx;
                req_epoch <= chk_req_epoch;
                req_len   <= chk_req_len;
            end else if (alloc_valid) begin
                req_fresh <= 1'b0;
            end
            if (chk_rsp_valid && req_match && !alloc_valid) begin
                certified <= chk_rsp_window_ok && chk_rsp_capture_ok;
            end
        end
    end

    logic [31:0] region;
    always_comb begin
        for (int k = 0; k < 32; k++) begin
            region[k] = 7'(k) >= 7'(region_first[desc_ctx*LW+:LW])
                && 7'(k) < 7'(region_first[desc_ctx*LW+:LW])
                    + 7'(region_count[desc_ctx*(LW+1)+:LW+1]);
        end
    end

    // DECISIONS
    a_part_decision :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        val_valid |-> open && !fetching && val_ctx == desc_ctx && val_job == desc_job);
    a_part_region :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        val_valid && val_ok |-> (cells & ~region) == '0);
    a_part_window :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) val_valid && val_ok |-> certified);

endmodule

module brq_sched_launch_part_sva (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [    `BRQ_NCTX*`BRQ_CELL_W-1:0] region_first,
    input logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count,
    input logic                                 launch_valid,
    input logic [               `BRQ_TAG_W-1:0] launch_tag,
    input logic                                 fold_cmd_valid,
    input logic [               `BRQ_TAG_W-1:0] fold_cmd_tag
);

    localparam int LW = `BRQ_CELL_W;

    function automatic logic in_region(input logic [`BRQ_TAG_W-1:0] tag,
                                       input logic [`BRQ_NCTX*`BRQ_CELL_W-1:0] first,
                                       input logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] count);
        logic [`BRQ_CTX_W-1:0] c;
        c = tag[`BRQ_TAG_CTX];
        in_region = 7'(tag[`BRQ_TAG_CELL]) >= 7'(first[c*LW+:LW])
            && 7'(tag[`BRQ_TAG_CELL]) < 7'(first[c*LW+:LW]) + 7'(count[c*(LW+1)+:LW+1]);
    endfunction

    logic launch_in_region;
    logic fold_cmd_in_region;
    always_comb begin
        launch_in_region   = in_region(launch_tag, region_first, region_count);
        fold_cmd_in_region = in_region(fold_cmd_tag, region_first, region_count);
    end

    // BLOCK TAGS
    a_part_launch :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK |-> launch_in_region);
    a_part_fold_cmd :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        fold_cmd_valid |-> fold_cmd_in_region);

endmodule

module brq_sched_record_sva #(
    parameter int CTX = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             alloc_valid,
    input logic [           `BRQ_CTX_W-1:0] alloc_ctx,
    input logic                             word_valid,
    input logic                             word_index,
    input logic [          `BRQ_AXI_DW-1:0] word_data,
    input logic                             fetch_done_valid,
    input logic                             fetch_err_valid,
    input logic [           `BRQ_CTX_W-1:0] fetch_ctx,
    input logic                             val_valid,
    input logic [           `BRQ_CTX_W-1:0] val_ctx,
    input logic                             val_ok,
    input logic                             result_valid,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] result_jid,
    input logic                             record_valid,
    input logic [           `BRQ_CTX_W-1:0] record_ctx,
    input logic                             record_err,
    input logic                             rec_req,
    input logic [          `BRQ_AXI_DW-1:0] rec_word0,
    input logic [                     15:0] rec_index
);

    localparam int DEPTH = `BRQ_NJOB + 1;
    localparam int JBW = `BRQ_JOB_W;

    // FETCHED JOBS IN RING ORDER
    // Entry 0 is the oldest job without a record. The descriptor index of a job is the
    // number of descriptors of the context fetched before it.
    logic [31:0] job_id[DEPTH];
    logic [15:0] job_index[DEPTH];
    logic [DEPTH-1:0] fetched;
    logic [DEPTH-1:0] finished;  // rejected, or its result block written
    logic [JBW-1:0] job_num[DEPTH];
    logic [JBW-1:0] next_num;
    int unsigned held;
    int unsigned silent_left;  // jobs that may still end without a record
    logic recorded;  // a record response in the cycle before
    logic [15:0] fetch_count;
    logic [15:0] index_last;

    wire here_alloc = alloc_valid && alloc_ctx == CTX;
    wire here_fetch = fetch_ctx == CTX;
    wire here_record = record_valid && record_ctx == CTX;
    wire here_reject = val_valid && val_ctx == CTX && !val_ok;
    wire here_result = result_valid && result_jid[`BRQ_CTX_W+JBW-1:JBW] == CTX;
    wire index_step = rec_index != index_last;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            held        <= 0;
            silent_left <= 0;
            fetch_count <= '0;
            fetched     <= '0;
            finished    <= '0;
            next_num    <= '0;
            index_last  <= '0;
        end else begin
            automatic logic [DEPTH-1:0] done = finished;
            automatic int unsigned n = held;
            index_last <= rec_index;

            // Finished jobs, counted before this cycle's pop
            if (here_reject && n != 0) done[n-1] = 1'b1;
            if (here_result) begin
                for (int i = 0; i < DEPTH; i++) begin
                    if (i < n && job_num[i] == result_jid[JBW-1:0]) done[i] = 1'b1;
                end
            end

            // The record response comes a cycle before the pointer moves
            if (index_step && n != 0) begin
                for (int i = 0; i < DEPTH - 1; i++) begin
                    job_id[i]    <= job_id[i+1];
                    job_index[i] <= job_index[i+1];
                end
                for (int i = 0; i < DEPTH - 1; i++) job_num[i] <= job_num[i+1];
                fetched <= fetched >> 1;
                done = done >> 1;
                n = n - 1;
                if (!recorded && silent_left != 0) silent_left <= silent_left - 1;
            end
            if (here_record && record_err) silent_left <= held - 1;

            if (here_alloc && n < DEPTH) begin
                fetched[n] <= 1'b0;
                done[n] = 1'b0;
                job_num[n] <= next_num;
                next_num   <= next_num + 1'b1;
                n = n + 1;
            end
            if (here_fetch && word_valid && word_index && n != 0) begin
                job_id[n-1] <= word_data[`BRQ_D1_JOBID];
            end
            if (here_fetch && fetch_done_valid && n != 0) begin
                fetched[n-1]   <= 1'b1;
                job_index[n-1] <= fetch_count;
                fetch_count    <= fetch_count + 16'd1;
            end
            if (here_fetch && fetch_err_valid && n != 0) begin
                n = n - 1;
                next_num <= next_num - 1'b1;
            end
            held <= n;
            finished <= done;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) recorded <= 1'b0;
        else recorded <= here_record;
    end

    // RECORDS
    a_rec_job :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        here_record
        |-> held != 0 && fetched[0] && rec_word0[`BRQ_R0_JOBID] == job_id[0]
            && rec_index == job_index[0]);
    a_rec_step :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        recorded |-> rec_index == index_last + 16'd1);
    a_rec_single_step :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        index_step |-> rec_index == index_last + 16'd1);
    a_rec_silent :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        index_step && !recorded |-> silent_left != 0);

    // A finished job at the head asks for its record at once, unless a record write error
    // of the context lets it end without one
    a_rec_asked :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        held != 0 && fetched[0] && finished[0] && !recorded && silent_left == 0 |-> rec_req);

endmodule

module brq_sched_write_turn_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [ `BRQ_NCTX-1:0] rec_req,
    input logic                  commit_valid,
    input logic                  record_valid,
    input logic [`BRQ_CTX_W-1:0] record_ctx
);

    localparam int NCTX = `BRQ_NCTX;

    // WAIT OF EACH REQUEST
    // Result blocks taken and records of other contexts while a record request waits
    int unsigned summaries[NCTX];
    int unsigned passed[NCTX];
    always_ff @(posedge clk) begin
        for (int c = 0; c < NCTX; c++) begin
            if (!rst_n || !rec_req[c] || record_valid && record_ctx == c) begin
                summaries[c] <= 0;
                passed[c]    <= 0;
            end else begin
                summaries[c] <= summaries[c] + int'(commit_valid);
                passed[c]    <= passed[c] + int'(record_valid);
            end
        end
    end

    for (genvar c = 0; c < NCTX; c++) begin : g_ctx
        a_rec_turn :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            summaries[c] <= NCTX && passed[c] <= NCTX - 1);
    end

endmodule

bind brq_sched_check brq_sched_check_part_sva u_part_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .region_first      (region_first),
    .region_count      (region_count),
    .alloc_valid       (alloc_valid),
    .fetch_ctx         (fetch_ctx),
    .fetch_job         (fetch_job),
    .word_valid        (word_valid),
    .word_index        (word_index),
    .word_data         (word_data),
    .fetch_done_valid  (fetch_done_valid),
    .fetch_err_valid   (fetch_err_valid),
    .chk_req_valid     (chk_req_valid),
    .chk_req_ready     (chk_req_ready),
    .chk_req_ctx       (chk_req_ctx),
    .chk_req_epoch     (chk_req_epoch),
    .chk_req_len       (chk_req_len),
    .chk_rsp_valid     (chk_rsp_valid),
    .chk_rsp_window_ok (chk_rsp_window_ok),
    .chk_rsp_capture_ok(chk_rsp_capture_ok),
    .val_valid         (val_valid),
    .val_ctx           (val_ctx),
    .val_job           (val_job),
    .val_ok            (val_ok)
);

bind brq_sched brq_sched_launch_part_sva u_part_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .region_first  (ctx_region_first),
    .region_count  (ctx_region_count),
    .launch_valid  (launch_valid),
    .launch_tag    (launch_tag),
    .fold_cmd_valid(fold_cmd_valid),
    .fold_cmd_tag  (fold_cmd_tag)
);

bind brq_sched_ctx brq_sched_record_sva #(
    .CTX(CTX)
) u_record_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_valid     (alloc_valid),
    .alloc_ctx       (alloc_ctx),
    .word_valid      (word_valid),
    .word_index      (word_index),
    .word_data       (word_data),
    .fetch_done_valid(fetch_done_valid),
    .fetch_err_valid (fetch_err_valid),
    .fetch_ctx       (fetch_ctx),
    .val_valid       (val_valid),
    .val_ctx         (val_ctx),
    .val_ok          (val_ok),
    .result_valid    (result_valid),
    .result_jid      (result_jid),
    .record_valid    (record_valid),
    .record_ctx      (record_ctx),
    .record_err      (record_err),
    .rec_req         (rec_req),
    .rec_word0       (rec_word0),
    .rec_index       (rec_index)
);

bind brq_sched_write brq_sched_write_turn_sva u_turn_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rec_req     (rec_req),
    .commit_valid(commit_valid),
    .record_valid(record_valid),
    .record_ctx  (record_ctx)
);

// Every fetched job of two contexts leaves with exactly one record, in ring order
module brq_sched_record_formal #(
    parameter bit WRITE_ERRORS = 1'b1
) (
    input logic clk,

    // CONFIGURATION
    input logic [   `BRQ_NCTX-1:0] enable,
    input logic [   `BRQ_NCTX-1:0] drain,
    input logic [   `BRQ_NCTX-1:0] abort,
    input logic [`BRQ_NCTX*16-1:0] dring_head,
    input logic [ `BRQ_NCTX*4-1:0] rring_log2,
    input logic [`BRQ_NCTX*16-1:0] rring_tail,
    input logic [`BRQ_NCTX*32-1:0] rring_base,

    // FETCH AND VALIDATION
    input logic                   alloc_valid,
    input logic [ `BRQ_CTX_W-1:0] alloc_ctx,
    input logic                   head_valid,
    input logic                   head_index,
    input logic [`BRQ_AXI_DW-1:0] head_data,
    input logic                   fetch_done_valid,
    input logic                   fetch_err_valid,
    input logic                   val_valid,
    input logic                   val_ok,
    input logic [            3:0] val_cause,
    input logic [ `BRQ_NCODE-1:0] val_codes,

    // GRANT, LAUNCH AND CHAIN
    input logic [          2*`BRQ_NCTX-1:0] hold_slots,
    input logic                             release_empty,
    input logic                             gnt_last_valid,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] gnt_last_jid,
    input logic                             kill_next,
    input logic [           `BRQ_CTX_W-1:0] kill_next_ctx,
    input logic                             kill_valid,
    input logic [           `BRQ_CTX_W-1:0] kill_ctx,
    input logic [            `BRQ_NJOB-1:0] kill_jobs,
    input logic                             launch_blk_valid,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] launch_blk_jid,
    input logic                             fail_valid,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] fail_jid,
    input logic [  `BRQ_NCTX*`BRQ_NJOB-1:0] job_queued,
    input logic [            `BRQ_NCTX-1:0] ctx_queued,
    input logic                             done_valid,
    input logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] done_jid,

    // DETECTION RESULTS
    input logic                   res_valid,
    input logic [`BRQ_AXI_DW-1:0] res_data,
    input logic                   res_last,
    input logic [ `BRQ_CTX_W-1:0] res_ctx,
    input logic [ `BRQ_JOB_W-1:0] res_job,

    // WRITE CLIENT
    input logic wr_req_ready,
    input logic wr_data_ready,
    input logic wr_done_valid,
    input logic wr_done_err
);

    localparam int NCTX = `BRQ_NCTX;
    localparam int CW = `BRQ_CTX_W;
    localparam int JBW = `BRQ_JOB_W;
    localparam int JW = CW + JBW;
    localparam int NJOB = `BRQ_NJOB;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    // SCHEDULER SLICE
    logic [            NCTX-1:0] fetch_want;
    logic [            NCTX-1:0] alloc_job;
    logic [            NCTX-1:0] rec_req;
    logic [NCTX*`BRQ_AXI_DW-1:0] rec_word0;
    logic [         NCTX*16-1:0] rec_index;
    logic [         NCTX*16-1:0] rring_head;
    logic [    NCTX*NJOB*32-1:0] job_resaddr;
    logic [     NCTX*NJOB*5-1:0] job_sats;
    logic [       NCTX*NJOB-1:0] job_dead;
    logic [       NCTX*NJOB-1:0] kill_mask;
    logic [            NCTX-1:0] kill_hold;
    logic [            NCTX-1:0] ctx_error;

    logic                        commit_valid;
    logic [              JW-1:0] commit_jid;
    logic                        result_valid;
    logic [              JW-1:0] result_jid;
    logic                        result_err;
    logic                        record_valid;
    logic [              CW-1:0] record_ctx;
    logic                        record_err;
    logic                        res_ready;
    logic                        wr_req_valid;
    logic [                31:0] wr_req_addr;
    logic [                 3:0] wr_req_len;
    logic                        wr_data_valid;
    logic [     `BRQ_AXI_DW-1:0] wr_data;
    logic                        wr_data_last;

    // Validation answers for the descriptor that was fetched last
    logic [              CW-1:0] val_ctx;
    logic                        val_job;

    for (genvar c = 0; c < NCTX; c++) begin : g_ctx
        brq_sched_ctx #(
            .CTX(c)
        ) dut (
            .clk(clk),
            .rst_n(rst_n),
            .enable(enable[c]),
            .drain(drain[c]),
            .abort(abort[c]),
            .dring_head(dring_head[c*16+:16]),
            .rring_log2(rring_log2[c*4+:4]),
            .rring_tail(rring_tail[c*16+:16]),
            .fetch_want(fetch_want[c]),
            .alloc_job(alloc_job[c]),
            .alloc_valid(alloc_valid),
            .alloc_ctx(alloc_ctx),
            .word_valid(head_valid),
            .word_index(head_index),
            .word_data(head_data),
            .fetch_done_valid(fetch_done_valid),
            .fetch_err_valid(fetch_err_valid),
            .fetch_ctx(val_ctx),
            .val_valid(val_valid),
            .val_ctx(val_ctx),
            .val_job(val_job),
            .val_ok(val_ok),
            .val_cause(val_cause),
            .val_codes(val_codes),
            .val_nclog(4'd0),
            .hold_slots(hold_slots[2*c+:2]),
            .release_empty(release_empty),
            .gnt_last_valid(gnt_last_valid),
            .gnt_last_jid(gnt_last_jid),
            .kill_valid(kill_valid),
            .kill_ctx(kill_ctx),
            .kill_jobs(kill_jobs),
            .launch_blk_valid(launch_blk_valid),
            .launch_blk_jid(launch_blk_jid),
            .fail_valid(fail_valid),
            .fail_jid(fail_jid),
            .job_queued(job_queued[c*NJOB+:NJOB]),
            .ctx_queued(ctx_queued[c]),
            .done_valid(done_valid),
            .done_jid(done_jid),
            .cd_hold('0),
            .cd_fail_valid(1'b0),
            .cd_fail_jid('0),
            .cd_fail_cause(4'd0),
            .cd_commit_valid(1'b0),
            .cd_commit_jid('0),
            .commit_valid(commit_valid),
            .commit_jid(commit_jid),
            .commit_fields({res_data[`BRQ_R0_NSAT], res_data[`BRQ_R0_AEXP], res_data[`BRQ_R0_SAT]}),
            .commit_cd(1'b0),
            .result_valid(result_valid),
            .result_jid(result_jid),
            .result_err(result_err),
            .record_valid(record_valid),
            .record_ctx(record_ctx),
            .record_err(record_err),
            .job_epoch(),
            .job_span(),
            .job_nc(),
            .job_ncell(),
            .job_nsat(),
            .job_sign(),
            .job_thr(),
            .job_nclog(),
            .job_num(),
            .job_resaddr(job_resaddr[c*NJOB*32+:NJOB*32]),
            .job_sats(job_sats[c*NJOB*5+:NJOB*5]),
            .job_dead(job_dead[c*NJOB+:NJOB]),
            .gnt_job(),
            .gnt_active(),
            .kill_req(),
            .kill_mask(kill_mask[c*NJOB+:NJOB]),
            .kill_hold(kill_hold[c]),
            .rec_req(rec_req[c]),
            .rec_word0(rec_word0[c*`BRQ_AXI_DW+:`BRQ_AXI_DW]),
            .rec_index(rec_index[c*16+:16]),
            .codes_used(),
            .busy(),
            .backlog(),
            .error(ctx_error[c]),
            .aborting(),
            .jobs(),
            .dring_tail(),
            .rring_head(rring_head[c*16+:16]),
            .err_info(),
            .ev_record(),
            .ev_error()
        );
    end

    brq_sched_write #(
        .CD_BUILD(0)
    ) writer (
        .clk            (clk),
        .rst_n          (rst_n),
        .rec_req        (rec_req),
        .rec_word0      (rec_word0),
        .rec_index      (rec_index),
        .rring_base     (rring_base),
        .rring_log2     (rring_log2),
        .rring_head     (rring_head),
        .res_valid      (res_valid),
        .res_ready      (res_ready),
        .res_data       (res_data),
        .res_last       (res_last),
        .res_ctx        (res_ctx),
        .res_job        (res_job),
        .res_cd         (1'b0),
        .job_resaddr    (job_resaddr),
        .job_sats       (job_sats),
        .cres_valid     (1'b0),
        .cres_ready     (),
        .cres_data      ('0),
        .cres_last      (1'b0),
        .cres_ctx       ('0),
        .cres_job       ('0),
        .job_dead       (job_dead),
        .job_peaks      ('0),
        .kill_next      (kill_next),
        .kill_next_ctx  (kill_next_ctx),
        .kill_valid     (kill_valid),
        .kill_ctx       (kill_ctx),
        .kill_jobs      (kill_jobs),
        .ctx_abort      (abort),
        .kill_mask      (kill_mask),
        .kill_hold      (kill_hold),
        .wr_req_valid   (wr_req_valid),
        .wr_req_ready   (wr_req_ready),
        .wr_req_addr    (wr_req_addr),
        .wr_req_len     (wr_req_len),
        .wr_data_valid  (wr_data_valid),
        .wr_data_ready  (wr_data_ready),
        .wr_data        (wr_data),
        .wr_data_last   (wr_data_last),
        .wr_done_valid  (wr_done_valid),
        .wr_done_err    (wr_done_err),
        .commit_valid   (commit_valid),
        .commit_jid     (commit_jid),
        .commit_cd      (),
        .cd_commit_valid(),
        .cd_commit_jid  (),
        .peaks_valid    (),
        .peaks_jid      (),
        .peaks_err      (),
        .result_valid   (result_valid),
        .result_jid     (result_jid),
        .result_err     (result_err),
        .record_valid   (record_valid),
        .record_ctx     (record_ctx),
        .record_err     (record_err)
    );

    // FETCH SEQUENCE
    // One descriptor at a time is fetched and then validated, as the fetch waits for
    // validation to be idle. A fetch that ends without error has delivered words 0 and 1,
    // which the first burst of four words holds. Each context numbers its jobs in fetch
    // order, and the harness gives every fetched job the id of its place in that order
    // (word 1), so a record names the job it belongs to.
    typedef enum logic [1:0] {
        FETCH_IDLE,
        FETCH_WORDS,
        FETCH_CHECK
    } fetch_state_t;
    fetch_state_t                 fetch_state;
    logic         [NCTX-1:0][7:0] seq_alloc;  // jobs allocated, less fetch errors
    logic         [NCTX-1:0][7:0] seq_record;  // jobs recorded or ended without a record
    logic         [NCTX-1:0][7:0] seq_silent;  // jobs below may end without a record
    logic         [NCTX-1:0][7:0] seq_fetched;  // jobs whose fetch has ended
    logic         [ JBW-1:0]      val_num;
    logic         [     1:0]      head_seen;  // words 0 and 1 of the descriptor being fetched

    wire          [  CW-1:0]      fc = val_ctx;
    wire          [     7:0]      desc_seq = seq_alloc[fc] - 8'd1;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            fetch_state <= FETCH_IDLE;
            val_ctx     <= '0;
            val_job     <= 1'b0;
            val_num     <= '0;
            head_seen   <= '0;
            for (int c = 0; c < NCTX; c++) begin
                seq_alloc[c]   <= '0;
                seq_fetched[c] <= '0;
            end
        end else begin
            case (fetch_state)
                FETCH_IDLE: begin
                    if (alloc_valid) begin
                        fetch_state          <= FETCH_WORDS;
                        head_seen            <= '0;
                        val_ctx              <= alloc_ctx;
                        val_job              <= alloc_job[alloc_ctx];
                        val_num              <= seq_alloc[alloc_ctx][JBW-1:0];
                        seq_alloc[alloc_ctx] <= seq_alloc[alloc_ctx] + 8'd1;
                    end
                end
                FETCH_WORDS: begin
                    if (head_valid) head_seen[head_index] <= 1'b1;
                    if (fetch_done_valid) begin
                        fetch_state     <= FETCH_CHECK;
                        seq_fetched[fc] <= seq_alloc[fc];
                    end
                    if (fetch_err_valid) begin
                        fetch_state   <= FETCH_IDLE;
                        seq_alloc[fc] <= seq_alloc[fc] - 8'd1;
                    end
                end
                default: begin
                    if (val_valid) fetch_state <= FETCH_IDLE;
                end
            endcase
        end
    end

    // JOB VIEW OF THE NEIGHBOURS
    // Per context and job number: accepted, last block granted, result taken by the writer,
    // and finished by a rejection or the last response of its result block.
    logic [NCTX*NJOB-1:0] accepted;
    logic [NCTX*NJOB-1:0] granted;
    logic [NCTX*NJOB-1:0] summarized;
    logic [NCTX*NJOB-1:0] finished;
    wire [JW-1:0] val_jid = {val_ctx, val_num};
    wire [JW-1:0] res_jid = {res_ctx, res_job};
    wire [JW-1:0] alloc_jid = {alloc_ctx, seq_alloc[alloc_ctx][JBW-1:0]};

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            accepted   <= '0;
            granted    <= '0;
            summarized <= '0;
            finished   <= '0;
        end else begin
            if (alloc_valid) begin
                accepted[alloc_jid]   <= 1'b0;
                granted[alloc_jid]    <= 1'b0;
                summarized[alloc_jid] <= 1'b0;
                finished[alloc_jid]   <= 1'b0;
            end
            if (val_valid && val_ok) accepted[val_jid] <= 1'b1;
            if (val_valid && !val_ok) finished[val_jid] <= 1'b1;
            if (result_valid) finished[result_jid] <= 1'b1;
            if (gnt_last_valid) granted[gnt_last_jid] <= 1'b1;
            if (commit_valid) summarized[commit_jid] <= 1'b1;
        end
    end

    // WRITE CLIENT
    // Bursts are answered in order, each after its last beat. Record bursts are told from
    // result bursts by address, because the harness places every record ring in the upper
    // half of memory and every result area below a quarter of it.
    logic [2:0] owed;
    logic in_record;
    logic [1:0] beat;
    logic [`BRQ_AXI_DW-1:0] record_word0;
    logic [`BRQ_AXI_DW-1:0] record_word1;
    wire data_take = wr_data_valid && wr_data_ready;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            owed         <= '0;
            in_record    <= 1'b0;
            beat         <= '0;
            record_word0 <= '0;
            record_word1 <= '0;
        end else begin
            owed <= owed + 3'(data_take && wr_data_last) - 3'(wr_done_valid);
            if (wr_req_valid && wr_req_ready) begin
                in_record <= wr_req_addr[31];
                beat      <= '0;
            end
            if (data_take) begin
                beat <= beat + 2'd1;
                if (in_record && beat == 2'd0) record_word0 <= wr_data;
                if (in_record && beat == 2'd1) record_word1 <= wr_data;
            end
        end
    end

    // NEIGHBOURS
    always_comb begin
        if (!rst_n) begin
            assume (!alloc_valid && !head_valid && !fetch_done_valid && !fetch_err_valid);
            assume (!val_valid && !res_valid && !wr_done_valid);
        end else begin
            // Fetch and validation
            if (alloc_valid) assume (fetch_state == FETCH_IDLE && fetch_want[alloc_ctx]);
            if (head_valid || fetch_done_valid || fetch_err_valid)
                assume (fetch_state == FETCH_WORDS);
            assume (!(fetch_done_valid && fetch_err_valid));
            if (fetch_done_valid) assume (head_seen == 2'b11);
            if (head_valid && head_index)
                assume (head_data[`BRQ_D1_JOBID] == 32'(desc_seq) && head_data[63:62] == 2'b00);
            if (val_valid) assume (fetch_state == FETCH_CHECK);

            // Detection offers a summary only for an accepted job with its last block granted
            if (res_valid && !summarized[res_jid]) assume (accepted[res_jid] && granted[res_jid]);

            // Memory answers only bursts it has taken
            if (wr_done_valid) assume (owed != 3'd0);
            if (!WRITE_ERRORS) assume (!wr_done_err);
        end
        for (int c = 0; c < NCTX; c++) assume (rring_base[32*c+30+:2] == 2'b10);
    end

    // RECORDS
    // A record of a context names the oldest of its fetched jobs that has none yet, by job
    // id and descriptor index, and moves its record pointer on by one. The pointer moves
    // without a record only past jobs that were held when a record write of the context
    // failed.
    wire [CW-1:0] rc = record_ctx;
    logic [NCTX-1:0] recorded;  // a record response in the cycle before
    logic [NCTX-1:0] silent_ok;  // the pointer stood below the failed record's followers
    logic [NCTX-1:0][15:0] index_last;
    logic [NCTX-1:0] index_step;
    logic [NCTX-1:0] index_jump;

    always_comb begin
        for (int c = 0; c < NCTX; c++) begin
            index_step[c] = rec_index[c*16+:16] != index_last[c];
            index_jump[c] = index_step[c] && rec_index[c*16+:16] != index_last[c] + 16'd1;
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            recorded  <= '0;
            silent_ok <= '0;
            for (int c = 0; c < NCTX; c++) begin
                seq_record[c] <= '0;
                seq_silent[c] <= '0;
                index_last[c] <= '0;
            end
        end else begin
            for (int c = 0; c < NCTX; c++) begin
                recorded[c]   <= record_valid && rc == CW'(c);
                silent_ok[c]  <= 8'(seq_record[c] - seq_silent[c]) >= 8'h80;
                index_last[c] <= rec_index[c*16+:16];
                if (index_step[c]) seq_record[c] <= seq_record[c] + 8'd1;
            end
            if (record_valid && record_err) seq_silent[rc] <= seq_alloc[rc];
        end
    end

    a_record_job :
    assert property (@(posedge clk) !rst_n || !record_valid
        || seq_record[rc] != seq_fetched[rc] && record_word0[`BRQ_R0_JOBID] == 32'(seq_record[rc])
        && record_word1[`BRQ_R1_INDEX] == 16'(seq_record[rc]));
    a_record_step :
    assert property (@(posedge clk) !rst_n || (recorded & ~index_step) == '0);
    a_single_step :
    assert property (@(posedge clk) !rst_n || index_jump == '0);
    a_silent_end :
    assert property (@(posedge clk) !rst_n || (index_step & ~recorded & ~silent_ok) == '0);

    // A finished job at the head of its context asks for its record at once, which with
    // write_bound bounds its record from its last event. Write errors change which jobs
    // get records, so this is asserted only without them.
    logic [NCTX-1:0] unasked;
    always_comb begin
        for (int c = 0; c < NCTX; c++) begin
            unasked[c] = seq_record[c] != seq_fetched[c] && !recorded[c] && !rec_req[c]
                && finished[{CW'(c), seq_record[c][JBW-1:0]}];
        end
    end

    a_record_asked :
    assert property (@(posedge clk) !rst_n || WRITE_ERRORS || unasked == '0);

endmodule

// A record that a context asks for is written within a bound, with results of other jobs beside it
module brq_sched_write_formal #(
    parameter int RECORD_LIMIT = 59
) (
    input logic clk,

    // RECORDS
    input logic [            `BRQ_NCTX-1:0] rec_req,
    input logic [`BRQ_NCTX*`BRQ_AXI_DW-1:0] rec_word0,
    input logic [         `BRQ_NCTX*16-1:0] rec_index,
    input logic [`BRQ_NCTX*`BRQ_AXI_AW-1:0] rring_base,
    input logic [          `BRQ_NCTX*4-1:0] rring_log2,
    input logic [         `BRQ_NCTX*16-1:0] rring_head,

    // RESULTS
    input logic                              res_valid,
    input logic [           `BRQ_AXI_DW-1:0] res_data,
    input logic                              res_last,
    input logic [            `BRQ_CTX_W-1:0] res_ctx,
    input logic [            `BRQ_JOB_W-1:0] res_job,
    input logic [`BRQ_NCTX*`BRQ_NJOB*32-1:0] job_resaddr,
    input logic [ `BRQ_NCTX*`BRQ_NJOB*5-1:0] job_sats,
    input logic [   `BRQ_NCTX*`BRQ_NJOB-1:0] job_dead,

    // KILL AND ABORT
    input logic                           kill_next,
    input logic [         `BRQ_CTX_W-1:0] kill_next_ctx,
    input logic                           kill_valid,
    input logic [         `BRQ_CTX_W-1:0] kill_ctx,
    input logic [          `BRQ_NJOB-1:0] kill_jobs,
    input logic [          `BRQ_NCTX-1:0] ctx_abort,
    input logic [`BRQ_NCTX*`BRQ_NJOB-1:0] kill_mask,
    input logic [            `BRQ_NCTX-1:0] kill_hold,

    // WRITE CLIENT
    input logic wr_done_valid
);

    localparam int NCTX = `BRQ_NCTX;
    localparam int CW = `BRQ_CTX_W;
    localparam int JW = CW + `BRQ_JOB_W;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic          res_ready;
    logic          wr_req_valid;
    logic          wr_data_valid;
    logic          wr_data_last;
    logic          commit_valid;
    logic [JW-1:0] commit_jid;
    logic          record_valid;
    logic [CW-1:0] record_ctx;

    brq_sched_write #(
        .CD_BUILD(0)
    ) dut (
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
        .ctx_abort      (ctx_abort),
        .kill_mask      (kill_mask),
        .kill_hold      (kill_hold),
        .wr_req_valid   (wr_req_valid),
        .wr_req_ready   (1'b1),
        .wr_req_addr    (),
        .wr_req_len     (),
        .wr_data_valid  (wr_data_valid),
        .wr_data_ready  (1'b1),
        .wr_data        (),
        .wr_data_last   (wr_data_last),
        .wr_done_valid  (wr_done_valid),
        .wr_done_err    (1'b0),
        .commit_valid   (commit_valid),
        .commit_jid     (commit_jid),
        .commit_cd      (),
        .cd_commit_valid(),
        .cd_commit_jid  (),
        .peaks_valid    (),
        .peaks_jid      (),
        .peaks_err      (),
        .result_valid   (),
        .result_jid     (),
        .result_err     (),
        .record_valid   (record_valid),
        .record_ctx     (record_ctx),
        .record_err     ()
    );

    // MEMORY
    // Memory takes every request and beat at once and answers each burst, in order, within
    // two cycles of its last beat.
    logic [2:0] owed;
    logic [1:0] oldest_age;
    wire        burst_end = wr_data_valid && wr_data_last;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            owed       <= '0;
            oldest_age <= '0;
        end else begin
            owed <= owed + 3'(burst_end) - 3'(wr_done_valid);
            if (wr_done_valid || owed == '0) oldest_age <= '0;
            else if (oldest_age != 2'd3) oldest_age <= oldest_age + 2'd1;
        end
    end

    // DETECTION
    // Once the writer takes a summary, detection offers the job's words in every cycle and
    // marks the last of the 8 NSAT words that follow the summary. Every job has one
    // satellite here, which keeps a result block to one or two bursts and the bound short.
    logic       streaming;
    logic [3:0] words_left;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            streaming  <= 1'b0;
            words_left <= '0;
        end else begin
            if (commit_valid) begin
                streaming  <= !res_last;
                words_left <= 4'd8;
            end else if (streaming && res_valid && res_ready) begin
                words_left <= words_left - 4'd1;
                if (res_last) streaming <= 1'b0;
            end
        end
    end

    // CONTEXTS
    // A context holds its request until the response to its record, and its next job may
    // ask again at once. No record write fails here, so no request is withdrawn.
    logic [NCTX-1:0] rec_req_last;
    logic [NCTX-1:0] recorded_last;
    always_ff @(posedge clk) begin
        rec_req_last  <= rec_req;
        recorded_last <= record_valid ? NCTX'(1) << record_ctx : '0;
    end

    always_comb begin
        if (!rst_n) begin
            assume (rec_req == '0 && !res_valid && !wr_done_valid);
        end else begin
            assume ((rec_req_last & ~rec_req & ~recorded_last) == '0);
            if (wr_done_valid) assume (owed != '0);
            if (owed != '0) assume (wr_done_valid || oldest_age != 2'd2);
            if (commit_valid) assume (!res_last);
            if (streaming) assume (res_valid && res_last == (words_left == 4'd1));
        end
        for (int j = 0; j < NCTX * `BRQ_NJOB; j++) assume (job_sats[j*5+:5] == 5'd1);
    end

    // WAIT OF EACH REQUEST
    // Cycles, result blocks taken and records of other contexts while a request waits
    logic [NCTX-1:0][6:0] waited;
    logic [NCTX-1:0][2:0] summaries;
    logic [NCTX-1:0][2:0] passed;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            waited    <= '0;
            summaries <= '0;
            passed    <= '0;
        end else begin
            for (int c = 0; c < NCTX; c++) begin
                if (!rec_req[c] || record_valid && record_ctx == CW'(c)) begin
                    waited[c]    <= '0;
                    summaries[c] <= '0;
                    passed[c]    <= '0;
                end else begin
                    if (waited[c] != '1) waited[c] <= waited[c] + 7'd1;
                    if (commit_valid && summaries[c] != '1) summaries[c] <= summaries[c] + 3'd1;
                    if (record_valid && passed[c] != '1) passed[c] <= passed[c] + 3'd1;
                end
            end
        end
    end

    logic [NCTX-1:0] late;
    logic [NCTX-1:0] crowded;
    always_comb begin
        for (int c = 0; c < NCTX; c++) begin
            late[c]    = waited[c] > 7'(RECORD_LIMIT);
            crowded[c] = summaries[c] > 3'(NCTX) || passed[c] > 3'(NCTX - 1);
        end
    end

    a_record_wait :
    assert property (@(posedge clk) !rst_n || late == '0);
    a_record_turn :
    assert property (@(posedge clk) !rst_n || crowded == '0);

endmodule

// Stream, read and result checks on the detection unit
`include "brq_defs.vh"

module brq_det_sva (
    input logic clk,
    input logic rst_n,

    // FINAL PASS
    input logic                  s_valid,
    input logic                  s_first,
    input logic                  s_last,
    input logic [`BRQ_TAG_W-1:0] s_tag,

    // READS
    input logic rd_valid,
    input logic rd_rsp_valid,

    // JOB KILL
    input logic                  kill_valid,
    input logic [`BRQ_CTX_W-1:0] kill_ctx,
    input logic [ `BRQ_NJOB-1:0] kill_jobs,

    // RESULTS
    input logic                     m_res_valid,
    input logic                     m_res_ready,
    input logic [  `BRQ_AXI_DW-1:0] m_res_data,
    input logic                     m_res_last,
    input logic [   `BRQ_CTX_W-1:0] m_res_ctx,
    input logic [   `BRQ_JOB_W-1:0] m_res_job,
    input logic                     m_res_cd,
    input logic [`BRQ_RESBUF_W-1:0] res_space,

    // CELL MEANS
    input logic                  mean_valid,
    input logic [`BRQ_CTX_W-1:0] mean_ctx,
    input logic [`BRQ_JOB_W-1:0] mean_job,
    input logic [`BRQ_SAT_W-1:0] mean_ord,

    // INTERNALS
    input logic                     event_valid,
    input logic                     back_idle,
    input logic                     event_start,
    input logic [   `BRQ_TAG_W-1:0] event_tag,
    input logic                     new_job,
    input logic                     area_free,
    input logic                     job_valid,
    input logic [   `BRQ_CTX_W-1:0] job_ctx,
    input logic [   `BRQ_JOB_W-1:0] job_job,
    input logic [`BRQ_RESBUF_W-1:0] queue_count,
    input logic                     dropped,
    input logic [              1:0] coming_stay,
    input logic                     head_copied,
    input logic                     out_busy,
    input logic                     offer_copied,
    input logic                     reserve_valid,
    input logic [   `BRQ_TAG_W-1:0] reserve_tag,
    input logic                     head_gen,
    input logic [   `BRQ_CTX_W-1:0] head_ctx,
    input logic [   `BRQ_JOB_W-1:0] head_job,
    input logic                     head_stale,
    input logic                     committed
);

    localparam int SLOT = 512;
    // Reads must reach the banks before the next slot can write the cell back, which the
    // accumulator allows until 27 cycles after the last word of the pass.
    localparam int READ_WINDOW = 27;
    localparam int READS = 4;
    localparam int RESULTS = `BRQ_NRESBUF;
    localparam int TAG_W = `BRQ_TAG_W;
    localparam int KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;
    localparam int PAIRS = `BRQ_NCTX * `BRQ_NJOB;
    // A CD cell's mean leaves this many cycles after the last word of its pass. The pass ends in
    // cycle 15 of the slot after the block at the accumulator, so the mean is out by cycle 23,
    // ahead of cd's deadline at cycle 40.
    localparam int MEAN_LATENCY = 8;
    localparam int MEAN_SPACING = 64;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    // Functions read only their arguments, so that every value in a property is a sampled one.
    logic [KILL_W-1:0] kill;
    assign kill = {kill_valid, kill_ctx, kill_jobs};

    function automatic logic hits(input logic [KILL_W-1:0] request,
                                  input logic [`BRQ_CTX_W-1:0] ctx,
                                  input logic [`BRQ_JOB_W-1:0] job);
        logic [`BRQ_NJOB-1:0] jobs = request[`BRQ_NJOB-1:0];
        return request[KILL_W-1] && request[`BRQ_NJOB+:`BRQ_CTX_W] == ctx && jobs[job];
    endfunction

    // GENERATIONS
    logic [PAIRS-1:0] gen;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            gen <= '0;
        end else if (kill_valid) begin
            for (int job = 0; job < `BRQ_NJOB; job++) begin
                if (kill_jobs[job]) begin
                    gen[{kill_ctx, job[`BRQ_JOB_W-1:0]}] <= ~gen[{kill_ctx, job[`BRQ_JOB_W-1:0]}];
                end
            end
        end
    end

    // A tag of the current generation whose job is not being killed in this cycle.
    function automatic logic live(input logic [PAIRS-1:0] pair_gen,
                                  input logic [KILL_W-1:0] request,
                                  input logic [TAG_W-1:0] tag);
        return tag[`BRQ_TAG_GEN] == pair_gen[{tag[`BRQ_TAG_CTX], tag[`BRQ_TAG_JOB]}]
            && !hits(request, tag[`BRQ_TAG_CTX], tag[`BRQ_TAG_JOB]);
    endfunction

    // STREAM
    int words;
    int since_last;
    int reads;
    int outstanding;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            words       <= 0;
            since_last  <= 1 << 20;
            reads       <= 0;
            outstanding <= 0;
        end else begin
            if (s_valid) begin
                words <= s_first ? 1 : words + 1;
            end
            if (s_valid && s_last) begin
                since_last <= 0;
                reads      <= 0;
            end else begin
                if (since_last < (1 << 20)) begin
                    since_last <= since_last + 1;
                end
                if (rd_valid) begin
                    reads <= reads + 1;
                end
            end
            outstanding <= outstanding + int'(rd_valid) - int'(rd_rsp_valid);
        end
    end

    a_pass_last :
    assert property (s_valid && s_last |-> words == SLOT - 1 && !s_first)
    else $error("final pass ended after %0d words", words + 1);

    // READS
    a_read_window :
    assert property (rd_valid |-> since_last < READ_WINDOW)
    else $error("read of the previous cell %0d cycles after the pass, too late", since_last);

    a_read_count :
    assert property (rd_valid |-> reads < READS)
    else $error("more than four reads after one pass");

    a_read_answered :
    assert property (rd_rsp_valid |-> outstanding > 0)
    else $error("read answer without a read");

    // RESULTS
    a_res_hold :
    assert property (m_res_valid && !m_res_ready && !hits(
        kill, m_res_ctx, m_res_job
    ) |=> m_res_valid && $stable(
        {m_res_data, m_res_last, m_res_ctx, m_res_job}
    ))
    else $error("result word changed or withdrawn before it was taken");

    a_res_space :
    assert property (res_space + queue_count <= RESULTS)
    else $error("%0d free result buffers with %0d jobs queued", res_space, queue_count);

    // A buffer comes free through the acceptance of a last result word, the drop of a killed job
    // at the head of the queue, or a kill of a job whose last pass has begun.
    logic [`BRQ_RESBUF_W-1:0] last_space;
    logic       handed_off;
    logic       dropped_before;
    logic       killed_before;

    always_ff @(posedge clk) begin
        last_space     <= res_space;
        handed_off     <= m_res_valid && m_res_ready && m_res_last;
        dropped_before <= dropped;
        killed_before  <= kill_valid;
    end

    a_space_free :
    assert property (res_space > last_space |-> handed_off || dropped_before || killed_before)
    else $error("result buffer freed without a hand-off or a kill");

    a_drop_uncommitted :
    assert property (dropped |-> !committed && !(m_res_valid && m_res_ready))
    else $error("a job was dropped past its commit point");

    a_res_known :
    assert property (m_res_valid |-> !$isunknown({m_res_data, m_res_last}));

    a_res_current :
    assert property (m_res_valid && !committed |-> head_gen == gen[{m_res_ctx, m_res_job}])
    else $error("result offered for a job of an older generation");

    a_cd_no_commit :
    assert property (committed |-> !m_res_cd)
    else $error("the peaks of a CD job were taken as its commit point");

    // MEANS
    a_mean_pass :
    assert property (mean_valid |-> $past(s_valid && s_last && s_tag[`BRQ_TAG_CD], MEAN_LATENCY))
    else $error("cell mean without the end of a CD pass %0d cycles before", MEAN_LATENCY);

    a_mean_fields :
    assert property (mean_valid |-> {mean_ctx, mean_job} == $past(
        {s_tag[`BRQ_TAG_CTX], s_tag[`BRQ_TAG_JOB]}, MEAN_LATENCY
    ) && {1'b0, mean_ord} == $past(
        s_tag[`BRQ_TAG_ORD], MEAN_LATENCY
    ))
    else $error("cell mean names another cell than its pass");

    a_mean_current :
    assert property (mean_valid |-> $past(s_tag[`BRQ_TAG_GEN], MEAN_LATENCY) == gen[{mean_ctx, mean_job}])
    else $error("cell mean of a killed job");

    a_mean_spacing :
    assert property (mean_valid |=> !mean_valid [* MEAN_SPACING - 1])
    else $error("two cell means within %0d cycles", MEAN_SPACING);

    // KILLED JOBS
    a_reserve_live :
    assert property (reserve_valid |-> live(gen, kill, reserve_tag))
    else $error("result buffer taken for a killed job");

    a_event_live :
    assert property (event_start |-> live(gen, kill, event_tag))
    else $error("cell event started for a killed job");

    // INTERNALS
    a_event_idle :
    assert property (event_valid |-> back_idle)
    else $error("a cell event arrived while the previous one was still being decided");

    a_area_free :
    assert property (event_start && new_job |-> area_free)
    else $error("no free result area for a new job");

    a_coming_room :
    assert property (reserve_valid |-> !(&coming_stay))
    else $error("a third job began its last pass before the second reached the queue");

    a_head_copy :
    assert property (queue_count != 0 |-> head_copied)
    else $error("the head register differs from the queue entry it copies");

    a_offer_copy :
    assert property (out_busy |-> offer_copied)
    else $error("the offered entry differs from the head outside the idle state");

    a_head_stale :
    assert property (queue_count != 0 |-> head_stale
        == (hits(kill, head_ctx, head_job) || head_gen != gen[{head_ctx, head_job}]))
    else $error("the head's stale flag disagrees with the kill and the generations");

    a_queue_room :
    assert property (job_valid |-> queue_count < RESULTS)
    else $error("a finished job found every result buffer taken");

    // COVERAGE
    c_backpressure :
    cover property (m_res_valid && !m_res_ready);
    c_three_queued :
    cover property (queue_count > 2);
    c_drop :
    cover property (dropped);
    c_kill_in_pass :
    cover property (s_valid && kill_valid);
    c_stale_pass :
    cover property (s_valid && s_first
        && s_tag[`BRQ_TAG_GEN] != gen[{s_tag[`BRQ_TAG_CTX], s_tag[`BRQ_TAG_JOB]}]);
    c_mean :
    cover property (mean_valid);
    c_cd_peaks :
    cover property (m_res_valid && m_res_ready && m_res_cd);
    c_kill_at_finish :
    cover property (job_valid && hits(kill, job_ctx, job_job));

endmodule

bind brq_det brq_det_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_first      (s_first),
    .s_last       (s_last),
    .s_tag        (s_tag),
    .rd_valid     (rd_valid),
    .rd_rsp_valid (rd_rsp_valid),
    .kill_valid   (kill_valid),
    .kill_ctx     (kill_ctx),
    .kill_jobs    (kill_jobs),
    .m_res_valid  (m_res_valid),
    .m_res_ready  (m_res_ready),
    .m_res_data   (m_res_data),
    .m_res_last   (m_res_last),
    .m_res_ctx    (m_res_ctx),
    .m_res_job    (m_res_job),
    .m_res_cd     (m_res_cd),
    .res_space    (res_space),
    .mean_valid   (mean_valid),
    .mean_ctx     (mean_ctx),
    .mean_job     (mean_job),
    .mean_ord     (mean_ord),
    .event_valid  (u_back.ev_valid),
    .back_idle    (u_back.idle),
    .event_start  (u_back.start),
    .event_tag    (u_back.ev_tag),
    .new_job      (u_back.new_job),
    .area_free    (u_back.alloc_ok),
    .job_valid    (u_out.job_valid),
    .job_ctx      (u_out.job_ctx),
    .job_job      (u_out.job_job),
    .queue_count  (u_out.count_reg),
    .dropped      (u_out.drop_ready && !(u_out.m_res_valid && u_out.m_res_ready)),
    .coming_stay  ({u_out.stay1, u_out.stay0}),
    .head_copied  (u_out.head_entry == u_out.queue_reg[u_out.head_reg]),
    .out_busy     (u_out.state_reg != 3'd0),
    .offer_copied (u_out.held_entry_reg == u_out.head_entry),
    .reserve_valid(u_out.reserve_valid),
    .reserve_tag  (in_tag_reg),
    .head_gen     (u_out.head_gen),
    .head_ctx     (u_out.head_ctx),
    .head_job     (u_out.head_job),
    .head_stale   (u_out.head_stale),
    .committed    (u_out.committed_reg)
);

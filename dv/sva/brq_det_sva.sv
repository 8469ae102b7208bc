// Stream, read and result checks on the detection unit
module brq_det_sva (
    input logic clk,
    input logic rst_n,

    // FINAL PASS
    input logic        s_valid,
    input logic        s_first,
    input logic        s_last,
    input logic [63:0] s_tag,

    // READS
    input logic rd_valid,
    input logic rd_rsp_valid,

    // JOB KILL
    input logic       kill_valid,
    input logic [2:0] kill_ctx,
    input logic [1:0] kill_jobs,

    // RESULTS
    input logic        m_res_valid,
    input logic        m_res_ready,
    input logic [63:0] m_res_data,
    input logic        m_res_last,
    input logic [ 2:0] m_res_ctx,
    input logic        m_res_job,
    input logic [ 3:0] res_space,

    // INTERNALS
    input logic        event_valid,
    input logic        back_idle,
    input logic        event_start,
    input logic [63:0] event_tag,
    input logic        new_job,
    input logic        area_free,
    input logic        job_valid,
    input logic [ 2:0] job_ctx,
    input logic        job_job,
    input logic [ 3:0] queue_count,
    input logic        dropped,
    input logic [ 1:0] coming_stay,
    input logic [22:0] head_copy,
    input logic [22:0] head_stored,
    input logic        reserve_valid,
    input logic [63:0] reserve_tag,
    input logic        head_gen,
    input logic        committed
);

    localparam int SLOT = 512;
    // Reads must reach the banks before the next slot can write the cell back, which the
    // accumulator allows until 27 cycles after the last word of the pass.
    localparam int READ_WINDOW = 27;
    localparam int READS = 4;
    localparam int TAG_GEN = 62;
    localparam int RESULTS = 8;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    // Functions read only their arguments, so that every value in a property is a sampled one.
    logic [5:0] kill;
    assign kill = {kill_valid, kill_ctx, kill_jobs};

    function automatic logic hits(input logic [5:0] request, input logic [2:0] ctx,
                                  input logic job);
        return request[5] && request[4:2] == ctx && request[job];
    endfunction

    // GENERATIONS
    logic [15:0] gen;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            gen <= '0;
        end else if (kill_valid) begin
            for (int job = 0; job < 2; job++) begin
                if (kill_jobs[job]) begin
                    gen[{kill_ctx, job[0]}] <= ~gen[{kill_ctx, job[0]}];
                end
            end
        end
    end

    // A tag of the current generation whose job is not being killed in this cycle.
    function automatic logic live(input logic [15:0] pair_gen, input logic [5:0] request,
                                  input logic [63:0] tag);
        return tag[TAG_GEN] == pair_gen[{tag[4:2], tag[5]}] && !hits(request, tag[4:2], tag[5]);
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
    logic [3:0] last_space;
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
    assert property (queue_count != 0 |-> head_copy == head_stored)
    else $error("the head register differs from the queue entry it copies");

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
    cover property (s_valid && s_first && s_tag[TAG_GEN] != gen[{s_tag[4:2], s_tag[5]}]);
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
    .res_space    (res_space),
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
    .dropped      (u_out.drop_head),
    .coming_stay  ({u_out.stay1, u_out.stay0}),
    .head_copy    (u_out.head_entry_reg),
    .head_stored  (u_out.queue_reg[u_out.head_reg]),
    .reserve_valid(u_out.reserve_valid),
    .reserve_tag  (in_tag_reg),
    .head_gen     (u_out.head_gen),
    .committed    (u_out.committed_reg)
);

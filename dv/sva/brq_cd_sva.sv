// Handshake, budget, state and kill checks on the collective detection unit
module brq_cd_sva (
    input logic clk,
    input logic rst_n,

    // JOBS
    input logic       job_valid,
    input logic [2:0] job_ctx,
    input logic [2:0] job_job,
    input logic       job_state,

    // GEOMETRY
    input logic        geo_done_valid,
    input logic [ 2:0] geo_done_ctx,
    input logic        geo_done_state,
    input logic        geo_done_err,
    input logic [15:0] state_busy,
    input logic        geo_rd_req_valid,
    input logic        geo_rd_req_ready,
    input logic [31:0] geo_rd_req_addr,
    input logic [ 3:0] geo_rd_req_len,
    input logic        geo_rd_valid,
    input logic        geo_rd_ready,
    input logic        geo_rd_last,

    // SCAN SLOTS AND BANK READS
    input logic          scan_first,
    input logic [  71:0] scan_tag,
    input logic [   3:0] bank_rd_valid,
    input logic [  19:0] bank_rd_cell,

    // KILL
    input logic       kill_valid,
    input logic [2:0] kill_ctx,
    input logic [7:0] kill_jobs,

    // RESULTS
    input logic        m_res_valid,
    input logic        m_res_ready,
    input logic [63:0] m_res_data,
    input logic        m_res_last,
    input logic [ 2:0] m_res_ctx,
    input logic [ 2:0] m_res_job,

    // INTERNALS
    input logic tail_mem_en,
    input logic out_mem_en,
    input logic geo_mem_we,
    input logic geo_mem_read,
    input logic weight_mem_we,
    input logic weight_mem_read,
    input logic list_load,
    input logic metric_valid,
    input logic read_idle  // no geometry read running or queued
);

    localparam int SLOT = 512;
    localparam int BUDGET_START = 96;
    localparam int KIND_SCAN = 3;
    // Reads issued before a kill still leave the lane registers for two cycles.
    localparam int KILL_DRAIN = 3;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    function automatic logic hits(input logic valid, input logic [2:0] ctx,
                                  input logic [7:0] jobs, input logic [2:0] pair_ctx,
                                  input logic [2:0] pair_job);
        return valid && ctx == pair_ctx && jobs[pair_job];
    endfunction

    // SLOT TRACKING
    logic [9:0] cycle;
    logic       scan_slot;
    logic [2:0] slot_ctx;
    logic [2:0] slot_job;
    logic       slot_dead;
    logic [1:0] dead_age;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            cycle     <= SLOT;
            scan_slot <= 1'b0;
            slot_dead <= 1'b0;
            dead_age  <= '0;
        end else if (scan_first) begin
            cycle     <= 1;
            scan_slot <= scan_tag[1:0] == KIND_SCAN;
            slot_ctx  <= scan_tag[4:2];
            slot_job  <= scan_tag[7:5];
            slot_dead <= 1'b0;
            dead_age  <= '0;
        end else begin
            cycle <= cycle + 1;
            if (hits(kill_valid, kill_ctx, kill_jobs, slot_ctx, slot_job)) begin
                slot_dead <= 1'b1;
            end else if (slot_dead && dead_age != 2'd3) begin
                dead_age <= dead_age + 1;
            end
        end
    end

    wire [9:0] now = scan_first ? 10'd0 : cycle;

    // BANK READS
    a_read_in_budget :
    assert property (|bank_rd_valid |-> scan_slot && !scan_first && now >= BUDGET_START && now < SLOT)
    else $error("bank read outside the budget of a scan slot");

    a_read_bank :
    assert property (bank_rd_valid[0] |-> bank_rd_cell[1:0] == 2'd0 && (!bank_rd_valid[1] ||
        bank_rd_cell[6:5] == 2'd1))
    else $error("a lane reads a cell of another bank");

    a_read_bank_high :
    assert property ((!bank_rd_valid[2] || bank_rd_cell[11:10] == 2'd2) &&
        (!bank_rd_valid[3] || bank_rd_cell[16:15] == 2'd3))
    else $error("a lane reads a cell of another bank");

    a_read_after_kill :
    assert property (|bank_rd_valid |-> !slot_dead || dead_age < KILL_DRAIN - 1)
    else $error("bank read for a killed job");

    // GEOMETRY READS
    logic read_open;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            read_open <= 1'b0;
        end else if (geo_rd_req_valid && geo_rd_req_ready) begin
            read_open <= 1'b1;
        end else if (geo_rd_valid && geo_rd_ready && geo_rd_last) begin
            read_open <= 1'b0;
        end
    end

    a_request_hold :
    assert property (geo_rd_req_valid && !geo_rd_req_ready |=> geo_rd_req_valid &&
        $stable(geo_rd_req_addr) && $stable(geo_rd_req_len))
    else $error("geometry request dropped or changed before it was taken");

    a_one_read :
    assert property (geo_rd_req_valid |-> !read_open)
    else $error("second geometry read while one is outstanding");

    a_request_aligned :
    assert property (geo_rd_req_valid |-> geo_rd_req_addr[6:0] == 7'd0)
    else $error("geometry address not aligned");

    // ONE GEOMETRY EVENT PER JOB
    logic [1:0] owed[16];

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            for (int state = 0; state < 16; state++) begin
                owed[state] <= '0;
            end
        end else begin
            for (int state = 0; state < 16; state++) begin
                owed[state] <= owed[state] +
                    (job_valid && {job_ctx, job_state} == state) -
                    (geo_done_valid && {geo_done_ctx, geo_done_state} == state);
            end
        end
    end

    a_done_owed :
    assert property (geo_done_valid |-> owed[{geo_done_ctx, geo_done_state}] != 0)
    else $error("geometry event without a job that owes one");

    a_jobs_per_state :
    assert property (job_valid |-> owed[{job_ctx, job_state}] < 2)
    else $error("third job for one scan state");

    a_request_after_job :
    assert property (job_valid && !state_busy[{job_ctx, job_state}] && read_idle ##1
        !kill_valid |=> geo_rd_req_valid)
    else $error("geometry request not two cycles after the job of a free state");

    // STATES
    a_busy_after_job :
    assert property (job_valid |=> state_busy[$past({job_ctx, job_state})])
    else $error("state not busy after its job arrived");

    for (genvar state = 0; state < 16; state++) begin : g_state
        a_busy_falls :
        assert property ($fell(state_busy[state]) |-> $past(
            m_res_valid && m_res_ready && m_res_last && m_res_ctx == state[3:1] ||
            kill_valid && kill_ctx == state[3:1] ||
            geo_rd_valid && geo_rd_ready && geo_rd_last))
        else $error("scan state freed without a hand-off, kill or read end");
    end

    // HAND-OFF
    logic       handing;
    logic [2:0] hand_ctx;
    logic [2:0] hand_job;
    logic [63:0] killed;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            handing <= 1'b0;
            killed  <= '0;
        end else begin
            // A word taken in the cycle of its job's kill is the last one.
            if (m_res_valid && m_res_ready) begin
                handing  <= !m_res_last &&
                    !hits(kill_valid, kill_ctx, kill_jobs, m_res_ctx, m_res_job);
                hand_ctx <= m_res_ctx;
                hand_job <= m_res_job;
            end else if (handing && hits(kill_valid, kill_ctx, kill_jobs, hand_ctx, hand_job)) begin
                handing <= 1'b0;
            end
            if (kill_valid) begin
                for (int job = 0; job < 8; job++) begin
                    if (kill_jobs[job]) begin
                        killed[{kill_ctx, job[2:0]}] <= 1'b1;
                    end
                end
            end
            if (job_valid) begin
                killed[{job_ctx, job_job}] <= 1'b0;
            end
        end
    end

    a_result_hold :
    assert property (m_res_valid && !m_res_ready &&
        !hits(kill_valid, kill_ctx, kill_jobs, m_res_ctx, m_res_job) |=> m_res_valid &&
        $stable(m_res_data) && $stable(m_res_last) && $stable(m_res_ctx) && $stable(m_res_job))
    else $error("result word dropped or changed before it was taken");

    a_result_known :
    assert property (m_res_valid |-> !$isunknown({m_res_data, m_res_last, m_res_ctx, m_res_job}))
    else $error("result word with unknown bits");

    a_result_one_job :
    assert property (m_res_valid && handing |-> m_res_ctx == hand_ctx && m_res_job == hand_job)
    else $error("hand-offs of two jobs interleave");

    a_result_killed :
    assert property (m_res_valid |-> !killed[{m_res_ctx, m_res_job}])
    else $error("result word of a killed job");

    // PORTS OF THE MEMORIES
    a_result_port :
    assert property (!(tail_mem_en && out_mem_en))
    else $error("list store or load meets a hand-off read");

    a_geometry_port :
    assert property (!(geo_mem_we && geo_mem_read))
    else $error("geometry write meets a state load");

    a_weight_port :
    assert property (!(weight_mem_we && weight_mem_read))
    else $error("weight write meets a state load");

    a_list_load :
    assert property (list_load |-> !metric_valid)
    else $error("candidate pair meets a list load");

    // COVERAGE
    c_backpressure :
    cover property (m_res_valid && !m_res_ready);
    c_waiting_job :
    cover property (job_valid && state_busy[{job_ctx, job_state}]);
    c_kill_in_handoff :
    cover property (handing && kill_valid);
    c_kill_in_read :
    cover property (read_open && kill_valid);
    c_beat_held :
    cover property (geo_rd_valid && !geo_rd_ready);
    c_geometry_error :
    cover property (geo_done_valid && geo_done_err);

endmodule

bind brq_cd brq_cd_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ctx         (job_ctx),
    .job_job         (job_job),
    .job_state       (job_state),
    .geo_done_valid  (geo_done_valid),
    .geo_done_ctx    (geo_done_ctx),
    .geo_done_state  (geo_done_state),
    .geo_done_err    (geo_done_err),
    .state_busy      (u_jobs.occ_valid_reg | u_jobs.pend_valid_reg),
    .geo_rd_req_valid(geo_rd_req_valid),
    .geo_rd_req_ready(geo_rd_req_ready),
    .geo_rd_req_addr (geo_rd_req_addr),
    .geo_rd_req_len  (geo_rd_req_len),
    .geo_rd_valid    (geo_rd_valid),
    .geo_rd_ready    (geo_rd_ready),
    .geo_rd_last     (geo_rd_last),
    .scan_first      (scan_first),
    .scan_tag        (scan_tag),
    .bank_rd_valid   (bank_rd_valid),
    .bank_rd_cell    (bank_rd_cell),
    .kill_valid      (kill_valid),
    .kill_ctx        (kill_ctx),
    .kill_jobs       (kill_jobs),
    .m_res_valid     (m_res_valid),
    .m_res_ready     (m_res_ready),
    .m_res_data      (m_res_data),
    .m_res_last      (m_res_last),
    .m_res_ctx       (m_res_ctx),
    .m_res_job       (m_res_job),
    .tail_mem_en     (tail_mem_en),
    .out_mem_en      (out_mem_en),
    .geo_mem_we      (geo_mem_we),
    .geo_mem_read    (geo_rd_en),
    .weight_mem_we   (weight_write),
    .weight_mem_read (weight_rd_en),
    .list_load       (u_tail.list_load_reg),
    .metric_valid    (u_tail.metric_valid),
    .read_idle       (u_jobs.rd_phase_reg == 2'd0 && u_jobs.queue_empty)
);

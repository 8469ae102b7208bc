// Stream, read and bank checks on the accumulator unit
`include "brq_defs.vh"

module brq_ncacc_sva (
    input logic clk,
    input logic rst_n,

    // CORRELATION STREAM
    input logic                  s_first,
    input logic                  s_valid,
    input logic [`BRQ_TAG_W-1:0] s_tag,

    // JOB KILL
    input logic                  kill_valid,
    input logic [`BRQ_CTX_W-1:0] kill_ctx,
    input logic [ `BRQ_NJOB-1:0] kill_jobs,

    // FINAL PASS
    input logic                  m_valid,
    input logic                  m_first,
    input logic                  m_last,
    input logic [`BRQ_TAG_W-1:0] m_tag,

    // DETECTION READS
    input logic rd_valid,
    input logic rd_rsp_valid,

    // BLOCK DONE
    input logic                  blk_done_valid,
    input logic [`BRQ_TAG_W-1:0] blk_done_tag,

    // SCAN SLOTS
    input logic                  scan_first,
    input logic [`BRQ_TAG_W-1:0] scan_tag,

    // SCAN READS
    input logic [                `BRQ_LANES-1:0] bank_rd_valid,
    input logic [    `BRQ_LANES*`BRQ_CELL_W-1:0] bank_rd_cell,
    input logic [                           1:0] op_valid,

    // BANK ARBITRATION
    input logic [1:0] access_valid,
    input logic [3:0] access_bank,
    input logic       det_valid,
    input logic [1:0] det_bank,
    input logic       det_parity,

    // ROW CACHES, ONE PER ROW PARITY
    input logic [ 5:0] pend,
    input logic [23:0] age,
    input logic [ 1:0] miss,
    input logic [ 3:0] victim,
    input logic [11:0] uses,
    input logic [ 1:0] accumulate,

    // LOCAL RESET
    input logic local_rst_n
);

    localparam int SLOT = 512;
    localparam int LATENCY = 17;
    localparam int READ_LATENCY = 4;
    localparam int READ_MAX = 8;
    // A stream sample reaches the accumulate stage of the row caches this many cycles later.
    localparam int ACC_DELAY = 14;
    localparam int TAG_W = `BRQ_TAG_W;
    localparam int KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;
    localparam int PAIRS = `BRQ_NCTX * `BRQ_NJOB;
    // A row load issued later than this many cycles after its allocation is too late for the
    // first sample of the row.
    localparam int LOAD_AGE_MAX = 8;
    localparam int BUDGET_START = `BRQ_CD_BUDGET_START;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    // Functions read only their arguments, so that every value in a property is a sampled one.
    logic [KILL_W-1:0] kill;
    assign kill = {kill_valid, kill_ctx, kill_jobs};

    function automatic logic hits(input logic [KILL_W-1:0] request, input logic [TAG_W-1:0] tag);
        logic [`BRQ_NJOB-1:0] jobs = request[`BRQ_NJOB-1:0];
        return request[KILL_W-1] && request[`BRQ_NJOB+:`BRQ_CTX_W] == tag[`BRQ_TAG_CTX]
            && jobs[tag[`BRQ_TAG_JOB]];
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

    function automatic logic current(input logic [PAIRS-1:0] pair_gen,
                                     input logic [TAG_W-1:0] tag);
        return tag[`BRQ_TAG_GEN] == pair_gen[{tag[`BRQ_TAG_CTX], tag[`BRQ_TAG_JOB]}];
    endfunction

    // STREAM TIMING
    // A slot lasts 512 cycles with valid high and no second first inside it.
    int in_count;
    int out_count;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            in_count  <= SLOT;
            out_count <= SLOT;
        end else begin
            if (s_valid && s_first) begin
                in_count <= 1;
            end else if (in_count < SLOT) begin
                in_count <= in_count + 1;
            end
            if (m_valid && m_first) begin
                out_count <= 1;
            end else if (out_count < SLOT) begin
                out_count <= out_count + 1;
            end
        end
    end

    a_slot_valid :
    assert property (in_count < SLOT |-> s_valid)
    else $error("stream valid dropped inside a slot");

    a_slot_first :
    assert property (in_count < SLOT |-> !s_first)
    else $error("slot started inside a slot");

    // FINAL PASS
    a_pass_first :
    assert property (m_first |-> m_valid);

    a_pass_last :
    assert property (m_last |-> m_valid && out_count == SLOT - 1)
    else $error("final pass ended after %0d words", out_count + 1);

    a_pass_length :
    assert property (m_valid && !m_first |-> out_count < SLOT)
    else $error("final pass word outside a pass");

    // A pass runs without a gap unless a kill of its job ends it.
    a_pass_gap :
    assert property (m_valid && !m_last |=> m_valid || $past(hits(kill, m_tag)))
    else $error("final pass broken without a kill");

    a_pass_tag :
    assert property (m_valid && !m_first |-> $stable(m_tag));

    a_pass_after_kill :
    assert property (m_valid && hits(kill, m_tag) |=> !m_valid || m_first)
    else $error("final pass continued after its job was killed");

    a_pass_current :
    assert property (m_valid |-> current(gen, m_tag))
    else $error("final pass of an older generation of its context and job");

    // WRITES OF STALE BLOCKS
    // The tag of every sample follows it to the accumulate stage, where only the current
    // generation of its pair may add to a row. The unit takes a kill a cycle after the ports, as
    // it takes the stream, so the generations are those of the cycle before.
    logic [TAG_W-1:0] slot_tag;
    logic [TAG_W-1:0] acc_tag  [ACC_DELAY];
    logic [PAIRS-1:0] gen_before;

    always_ff @(posedge clk) begin
        if (s_valid && s_first) begin
            slot_tag <= s_tag;
        end
        acc_tag[0] <= s_valid && s_first ? s_tag : slot_tag;
        for (int stage = 1; stage < ACC_DELAY; stage++) begin
            acc_tag[stage] <= acc_tag[stage-1];
        end
        gen_before <= gen;
    end

    a_write_current :
    assert property (|accumulate |-> current(gen_before, acc_tag[ACC_DELAY-1]))
    else $error("a block of an older generation added to a row");

    // DETECTION READS
    a_read_latency :
    assert property (rd_valid |-> ##READ_LATENCY rd_rsp_valid)
    else $error("detection read not answered in %0d cycles", READ_LATENCY);

    a_read_response :
    assert property (rd_rsp_valid |-> $past(rd_valid, READ_LATENCY))
    else $error("detection response without a read");

    initial assert (READ_LATENCY <= READ_MAX);

    // BANKS
    // A macro serves one access a cycle, so a detection read and a stream access never meet.
    a_bank_single :
    assert property (
        !(det_valid && access_valid[det_parity] && access_bank[det_parity*2+:2] == det_bank))
    else $error("a bank macro was asked for a detection read and a stream access at once");

    a_bank_known :
    assert property (!$isunknown({access_valid, det_valid}));

    // ROW CACHES
    function automatic logic late(input int parity);
        logic result = 1'b0;
        for (int way = 0; way < 3; way++) begin
            result |= pend[parity*3+way] && age[(parity*3+way)*4+:4] > LOAD_AGE_MAX;
        end
        return result;
    endfunction

    function automatic logic busy(input int parity);
        int way = victim[parity*2+:2];
        return miss[parity] && uses[(parity*3+way)*2+:2] != 2'd0;
    endfunction

    a_load_deadline :
    assert property (!late(0) && !late(1))
    else $error("a row load missed its deadline, so the stream broke");

    a_victim_idle :
    assert property (!busy(0) && !busy(1))
    else $error("a row was replaced while samples for it were in flight");

    // SCAN BUDGET
    // In cycles 96 to 511 of a scan slot, counted from its scan_first, the banks belong to cd.
    // The stream of the slot before has finished by then, the slot after has not begun, and
    // detection has read its previous cells, so no stream access or detection read may be asked
    // for. A detection read reaches its macro a cycle later than a scan read, so it must also keep
    // out of the cycle before the budget.
    int scan_count;
    logic [TAG_W-1:0] scan_slot_tag;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            scan_count <= SLOT;
        end else if (scan_first) begin
            scan_count <= 1;
        end else if (scan_count < SLOT) begin
            scan_count <= scan_count + 1;
        end
        if (scan_first) begin
            scan_slot_tag <= scan_tag;
        end
    end

    logic scan_slot;
    logic budget;
    logic det_budget;
    assign scan_slot = !scan_first && scan_slot_tag[`BRQ_TAG_KIND] == `BRQ_KIND_SCAN;
    assign budget = scan_slot && scan_count >= BUDGET_START && scan_count < SLOT;
    assign det_budget = scan_slot && scan_count >= BUDGET_START - 1 && scan_count < SLOT;

    a_budget_reads :
    assert property (|bank_rd_valid |-> budget)
    else $error("scan read outside the budget of a scan slot");

    a_budget_stream :
    assert property (budget |-> !(|op_valid))
    else $error("stream bank access in the scan budget, cycle %0d", scan_count);

    a_budget_det :
    assert property (det_budget |-> !rd_valid)
    else $error("detection read in the scan budget, cycle %0d", scan_count);

    for (genvar lane = 0; lane < `BRQ_LANES; lane++) begin : g_scan_lane
        a_scan_bank :
        assert property (bank_rd_valid[lane] |->
            bank_rd_cell[lane*`BRQ_CELL_W+:2] == 2'(lane))
        else $error("scan read of lane %0d names a cell of another bank", lane);
    end

    // LOCAL RESET
    // The unit leaves reset a cycle after rst_n, and nothing may arrive in that cycle.
    a_reset_quiet :
    assert property (!local_rst_n |-> !s_valid && !kill_valid && !rd_valid && !(|bank_rd_valid))
    else $error("input active in the last cycle of the unit's own reset");

    // BLOCK DONE
    a_done_once :
    assert property (
        s_valid && s_first && s_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK |->
            ##(SLOT + LATENCY - 1) blk_done_valid && blk_done_tag == $past(
        s_tag, SLOT + LATENCY - 1
    ))
    else $error("block slot without its block-done pulse");

    a_done_block :
    assert property (blk_done_valid |-> $past(
        s_valid && s_first && s_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK, SLOT + LATENCY - 1
    ))
    else $error("block-done pulse without a block slot");

    // COVERAGE
    logic block_start;
    assign block_start = s_valid && s_first && s_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK;

    c_read_in_pass :
    cover property (rd_valid && m_valid);
    c_kill_in_pass :
    cover property (m_valid && hits(kill, m_tag));
    c_stale_job_first :
    cover property (block_start && s_tag[`BRQ_TAG_JFIRST] && !current(gen, s_tag));
    c_gen_flipped :
    cover property (block_start && s_tag[`BRQ_TAG_GEN] && current(gen, s_tag));
    c_scan_read :
    cover property (&bank_rd_valid);
    c_budget_end :
    cover property (|bank_rd_valid && scan_count == SLOT - 1);
    c_wrap :
    cover property (s_valid && s_first && s_tag[`BRQ_TAG_SLIDE] == '1);

endmodule

bind brq_ncacc brq_ncacc_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_first       (s_first),
    .s_valid       (s_valid),
    .s_tag         (s_tag),
    .kill_valid    (kill_valid),
    .kill_ctx      (kill_ctx),
    .kill_jobs     (kill_jobs),
    .m_valid       (m_valid),
    .m_first       (m_first),
    .m_last        (m_last),
    .m_tag         (m_tag),
    .rd_valid      (rd_valid),
    .rd_rsp_valid  (rd_rsp_valid),
    .blk_done_valid(blk_done_valid),
    .blk_done_tag  (blk_done_tag),
    .scan_first    (scan_first),
    .scan_tag      (scan_tag),
    .bank_rd_valid (bank_rd_valid),
    .bank_rd_cell  (bank_rd_cell),
    .op_valid      (op_valid),
    .access_valid  (u_banks.access_valid_reg),
    .access_bank   (u_banks.access_bank_reg),
    .det_valid     (u_banks.det_valid_reg),
    .det_bank      (u_banks.det_bank_reg),
    .det_parity    (u_banks.det_parity_reg),
    .pend          ({g_rows[1].u_rows.pend, g_rows[0].u_rows.pend}),
    .age           ({g_rows[1].u_rows.age, g_rows[0].u_rows.age}),
    .miss          ({g_rows[1].u_rows.miss, g_rows[0].u_rows.miss}),
    .victim        ({g_rows[1].u_rows.victim, g_rows[0].u_rows.victim}),
    .uses          ({g_rows[1].u_rows.uses, g_rows[0].u_rows.uses}),
    .accumulate    ({g_rows[1].u_rows.x1_op, g_rows[0].u_rows.x1_op}),
    .local_rst_n   (reset_n_reg)
);

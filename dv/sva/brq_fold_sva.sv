// Handshake, slot timing and buffer checks on the fold unit
`include "brq_defs.vh"

module brq_fold_sva #(
    parameter int NENT = 4
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic [  `BRQ_TAG_W-1:0] cmd_tag,
    input logic [`BRQ_EPOCH_W-1:0] cmd_epoch,
    input logic [ `BRQ_SPAN_W-1:0] cmd_span,
    input logic [  `BRQ_FCW_W-1:0] cmd_fcw,
    input logic                    blk_ready,
    input logic                    blk_err,
    input logic [  `BRQ_TAG_W-1:0] blk_tag,
    input logic                    blk_discard,
    input logic                    kill_valid,
    input logic [  `BRQ_CTX_W-1:0] kill_ctx,
    input logic [   `BRQ_NJOB-1:0] kill_jobs,
    input logic                    rd_req_valid,
    input logic         rd_req_ready,
    input logic         rd_cancel,
    input logic         rd_data_valid,
    input logic         rd_data_ready,
    input logic         rd_data_last,
    input logic         rd_data_err,
    input logic         sign_req_valid,
    input logic         sign_rsp_valid,
    input logic                        launch_valid,
    input logic [      `BRQ_TAG_W-1:0] launch_tag,
    input logic                        m_first,
    input logic                        m_valid,
    input logic [`BRQ_LANE_DATA_W-1:0] m_data,

    // INSIDE
    input logic       block_fed,
    input logic       word_done,
    input logic       fold_start,
    input logic [1:0] buf_used,
    input logic       acc_read,
    input logic       acc_write,
    input logic [1:0] port_users_0,
    input logic [1:0] port_users_1,

    // COMMAND SLOTS
    input logic [           NENT-1:0] ent_valid,
    input logic [NENT*`BRQ_TAG_W-1:0] ent_tag,
    input logic [           NENT-1:0] ent_popped,
    input logic [$clog2(NENT)-1:0]    ent_tail,
    input logic                       head_found,
    input logic [$clog2(NENT)-1:0]    head
);

    localparam int SRC_LAT = `BRQ_SRC_LAT;
    localparam int SLOT = `BRQ_SLOT_CYCLES;
    localparam int TAG_W = `BRQ_TAG_W;
    localparam int KILL_W = 1 + `BRQ_CTX_W + `BRQ_NJOB;

    // Functions read only their arguments, so that every value in a property is a sampled one.
    logic [KILL_W-1:0] kill;
    assign kill = {kill_valid, kill_ctx, kill_jobs};

    function automatic logic killed(input logic [KILL_W-1:0] request,
                                    input logic [TAG_W-1:0] tag);
        logic [`BRQ_NJOB-1:0] jobs = request[`BRQ_NJOB-1:0];
        return request[KILL_W-1] && request[`BRQ_NJOB+:`BRQ_CTX_W] == tag[`BRQ_TAG_CTX]
            && jobs[tag[`BRQ_TAG_JOB]];
    endfunction

    // The scheduler may change the exponent of a block at launch.
    function automatic logic same_block(input logic [TAG_W-1:0] first,
                                        input logic [TAG_W-1:0] second);
        logic [TAG_W-1:0] first_kept = first;
        logic [TAG_W-1:0] second_kept = second;
        first_kept[`BRQ_TAG_EXP]  = '0;
        second_kept[`BRQ_TAG_EXP] = '0;
        return first_kept == second_kept;
    endfunction

    // COMMANDS
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid && !cmd_ready |=> cmd_valid && $stable(
        {cmd_tag, cmd_epoch, cmd_span, cmd_fcw}
    ));
    a_cmd_span :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid |-> cmd_span >= 1 && cmd_span <= `BRQ_SPAN_MAX);

    // HEAD BLOCK
    // The registered head is the oldest valid slot, counted from the tail
    logic                    oldest_found;
    logic [$clog2(NENT)-1:0] oldest;
    always_comb begin
        oldest_found = 1'b0;
        oldest       = '0;
        for (int step = NENT - 1; step >= 0; step--) begin
            if (ent_valid[(int'(ent_tail) + step) % NENT]) begin
                oldest_found = 1'b1;
                oldest       = $clog2(NENT)'((int'(ent_tail) + step) % NENT);
            end
        end
    end

    a_head_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_found == oldest_found && (!oldest_found || head == oldest))
    else $error("the head registers do not name the oldest command slot");

    a_head_state :
    assert property (@(posedge clk) disable iff (!rst_n) !(blk_ready && blk_err));
    a_discard_err :
    assert property (@(posedge clk) disable iff (!rst_n) blk_discard |-> blk_err)
    else $error("a block was discarded without a fold error");
    a_ready_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        blk_ready && !launch_valid && !kill_valid |=> blk_ready && $stable(
        blk_tag
    ));
    a_launch_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK |->
        blk_ready && same_block(launch_tag, blk_tag));

    // KILLS
    // A command, fold or folded block leaves the queue by its launch, by the discard of an
    // erroneous head or by a kill that names its job. Every entry of a killed job goes.
    for (genvar entry = 0; entry < NENT; entry++) begin : g_entry
        a_kill_drops :
        assert property (@(posedge clk) disable iff (!rst_n)
            ent_valid[entry] && !ent_popped[entry] && killed(kill, ent_tag[entry*TAG_W+:TAG_W])
            |=> !ent_valid[entry])
        else $error("command slot %0d kept after a kill of its job", entry);

        a_kill_spares :
        assert property (@(posedge clk) disable iff (!rst_n)
            ent_valid[entry] && !ent_popped[entry] && !killed(kill, ent_tag[entry*TAG_W+:TAG_W])
            |=> ent_valid[entry])
        else $error("command slot %0d dropped without a launch, a discard or a kill", entry);
    end

    // SLOTS
    a_launch_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch_valid |=> !launch_valid [* SLOT - 1]);
    a_source_latency :
    assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> ##SRC_LAT m_first);
    a_first_launched :
    assert property (@(posedge clk) disable iff (!rst_n) m_first |-> $past(launch_valid, SRC_LAT));
    a_slot_length :
    assert property (@(posedge clk) disable iff (!rst_n) m_first |-> m_valid [* SLOT]);
    a_idle_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !m_valid |-> m_data == '0);

    // RING READS AND SIGNS
    a_rd_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid && !rd_req_ready && !rd_cancel |=> rd_req_valid);
    a_rd_last :
    assert property (@(posedge clk) disable iff (!rst_n) word_done && block_fed |-> rd_data_last);
    a_rd_not_last :
    assert property (@(posedge clk) disable iff (!rst_n) word_done && !block_fed |-> !rd_data_last);
    a_rd_err_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid && rd_data_ready && rd_data_err |-> rd_data_last);
    a_sign_latency :
    assert property (@(posedge clk) disable iff (!rst_n) sign_req_valid |-> ##2 sign_rsp_valid);
    a_sign_unasked :
    assert property (@(posedge clk) disable iff (!rst_n) sign_rsp_valid |-> $past(
        sign_req_valid, 2
    ));

    // FOLD BUFFERS
    a_start_free_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) fold_start |-> buf_used != 2'b11);
    a_acc_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(acc_read && acc_write));
    a_one_user_0 :
    assert property (@(posedge clk) disable iff (!rst_n) port_users_0 <= 2'd1);
    a_one_user_1 :
    assert property (@(posedge clk) disable iff (!rst_n) port_users_1 <= 2'd1);

endmodule

bind brq_fold brq_fold_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd_tag       (cmd_tag),
    .cmd_epoch     (cmd_epoch),
    .cmd_span      (cmd_span),
    .cmd_fcw       (cmd_fcw),
    .blk_ready     (blk_ready),
    .blk_err       (blk_err),
    .blk_tag       (blk_tag),
    .blk_discard   (blk_discard),
    .kill_valid    (kill_valid),
    .kill_ctx      (kill_ctx),
    .kill_jobs     (kill_jobs),
    .rd_req_valid  (rd_req_valid),
    .rd_req_ready  (rd_req_ready),
    .rd_cancel     (rd_cancel),
    .rd_data_valid (rd_data_valid),
    .rd_data_ready (rd_data_ready),
    .rd_data_last  (rd_data_last),
    .rd_data_err   (rd_data_err),
    .sign_req_valid(sign_req_valid),
    .sign_rsp_valid(sign_rsp_valid),
    .launch_valid  (launch_valid),
    .launch_tag    (launch_tag),
    .m_first       (m_first),
    .m_valid       (m_valid),
    .m_data        (m_data),
    .block_fed     (block_fed),
    .word_done     (word_done),
    .fold_start    (fold_start),
    .buf_used      (buf_used),
    .acc_read      (u_acc.read_next),
    .acc_write     (u_acc.write_next),
    .port_users_0  (2'(g_buf[0].acc_hit) + 2'(g_buf[0].pre_hit) + 2'(g_buf[0].out_hit)),
    .port_users_1  (2'(g_buf[1].acc_hit) + 2'(g_buf[1].pre_hit) + 2'(g_buf[1].out_hit)),
    .ent_valid     (ent_valid_reg),
    .ent_tag       ({ent_tag_reg[3], ent_tag_reg[2], ent_tag_reg[1], ent_tag_reg[0]}),
    .ent_popped    (pop_head ? ONE_HOT << head : {NENT{1'b0}}),
    .ent_tail      (tail_reg),
    .head_found    (head_found_reg),
    .head          (head_reg)
);

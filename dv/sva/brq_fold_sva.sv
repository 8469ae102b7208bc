// Handshake, slot timing and buffer checks on the fold unit
module brq_fold_sva (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic         cmd_valid,
    input logic         cmd_ready,
    input logic [ 63:0] cmd_tag,
    input logic [ 15:0] cmd_epoch,
    input logic [  4:0] cmd_span,
    input logic [ 31:0] cmd_fcw,
    input logic         blk_ready,
    input logic         blk_err,
    input logic [ 63:0] blk_tag,
    input logic         blk_discard,
    input logic         kill_valid,
    input logic         rd_req_valid,
    input logic         rd_req_ready,
    input logic         rd_cancel,
    input logic         rd_data_valid,
    input logic         rd_data_ready,
    input logic         rd_data_last,
    input logic         rd_data_err,
    input logic         sign_req_valid,
    input logic         sign_rsp_valid,
    input logic         launch_valid,
    input logic [ 63:0] launch_tag,
    input logic         m_first,
    input logic         m_valid,
    input logic [127:0] m_data,

    // INSIDE
    input logic       block_fed,
    input logic       word_done,
    input logic       fold_start,
    input logic [1:0] buf_used,
    input logic       acc_read,
    input logic       acc_write,
    input logic [1:0] port_users_0,
    input logic [1:0] port_users_1
);

    localparam int SRC_LAT = 4;
    localparam int SLOT = 512;
    localparam logic [63:0] EXP_MASK = 64'h0001_fc00_0000_0000;  // EXP field, bits 48 to 42

    // COMMANDS
    a_cmd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid && !cmd_ready |=> cmd_valid && $stable(
        {cmd_tag, cmd_epoch, cmd_span, cmd_fcw}
    ));
    a_cmd_span :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid |-> cmd_span >= 1 && cmd_span <= 20);

    // HEAD BLOCK
    a_head_state :
    assert property (@(posedge clk) disable iff (!rst_n) !(blk_ready && blk_err));
    a_discard_err :
    assert property (@(posedge clk) disable iff (!rst_n) blk_discard |-> blk_err);
    a_ready_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        blk_ready && !launch_valid && !kill_valid |=> blk_ready && $stable(
        blk_tag
    ));
    a_launch_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        launch_valid && launch_tag[1:0] == 2'd1 |->
        blk_ready && (launch_tag & ~EXP_MASK) == (blk_tag & ~EXP_MASK));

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
    .acc_read      (u_acc.read_row),
    .acc_write     (u_acc.write_row),
    .port_users_0  (2'(g_buf[0].acc_hit) + 2'(g_buf[0].pre_hit) + 2'(g_buf[0].out_hit)),
    .port_users_1  (2'(g_buf[1].acc_hit) + 2'(g_buf[1].pre_hit) + 2'(g_buf[1].out_hit))
);

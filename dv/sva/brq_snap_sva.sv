// Handshake, FIFO and capture checks on the snapshot unit
module brq_snap_sva #(
    parameter int FIFO_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // PORTS
    input logic         s_axis_tready,
    input logic         chk_req_valid,
    input logic         chk_req_ready,
    input logic [  2:0] chk_req_ctx,
    input logic [ 15:0] chk_req_epoch,
    input logic [  7:0] chk_req_len,
    input logic         chk_rsp_valid,
    input logic         rd_req_valid,
    input logic         rd_req_ready,
    input logic [  2:0] rd_req_ctx,
    input logic [ 15:0] rd_req_epoch,
    input logic [  4:0] rd_req_span,
    input logic         rd_cancel,
    input logic         rd_data_valid,
    input logic         rd_data_ready,
    input logic [255:0] rd_data,
    input logic         rd_data_last,
    input logic         rd_data_err,
    input logic         cap_start,
    input logic         cap_running,
    input logic         cap_overflow,
    input logic [ 31:0] cap_dropped,
    input logic [ 31:0] cap_slips,
    input logic         cap_dropped_clr,
    input logic         cap_slips_clr,

    // INSIDE
    input logic         word_we,
    input logic         ram_rd,
    input logic         run_start,
    input logic         first_mark,
    input logic         cmd_start,
    input logic [  2:0] start_queue,
    input logic [ 15:0] start_epoch,
    input logic [ 15:0] arm_epoch,
    input logic         pin_fresh,
    input logic [127:0] stamp_valid,
    input logic [127:0] stamp_written,
    input logic [  2:0] fifo_count,
    input logic         fifo_push,
    input logic         fifo_pending
);

    // STREAM
    a_tready :
    assert property (@(posedge clk) s_axis_tready == rst_n);

    // SPAN CHECK HANDSHAKE
    a_chk_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_req_valid && !chk_req_ready |=> chk_req_valid && $stable(
        {chk_req_ctx, chk_req_epoch, chk_req_len}
    ));

    // Exactly one response per request, within len + 8 cycles.
    int chk_open;
    int chk_age;
    int chk_limit;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            chk_open  <= 0;
            chk_age   <= 0;
            chk_limit <= 0;
        end else begin
            if (chk_req_valid && chk_req_ready) begin
                chk_open  <= chk_open + 1 - int'(chk_rsp_valid);
                chk_age   <= 0;
                chk_limit <= int'(chk_req_len) + 8;
            end else begin
                chk_open <= chk_open - int'(chk_rsp_valid);
                chk_age  <= chk_age + 1;
            end
        end
    end

    a_chk_one_open :
    assert property (@(posedge clk) disable iff (!rst_n) chk_open <= 1);
    a_chk_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n) chk_rsp_valid |-> chk_open == 1);
    a_chk_rsp_time :
    assert property (@(posedge clk) disable iff (!rst_n) chk_open == 1 |-> chk_age <= chk_limit);

    // RING READ HANDSHAKES
    a_rd_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid && !rd_req_ready && !rd_cancel |=> rd_req_valid && $stable(
        {rd_req_ctx, rd_req_epoch, rd_req_span}
    ));
    a_rd_data_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid && !rd_data_ready && !rd_cancel |=> rd_data_valid && $stable(
        {rd_data, rd_data_last, rd_data_err}
    ));
    a_rd_cancel_empties :
    assert property (@(posedge clk) disable iff (!rst_n) rd_cancel |=> !rd_data_valid);

    // Each read answers with 32 S words, or with one error beat, and in request order.
    int span_q[$];
    int words_seen;

    always_ff @(posedge clk) begin
        if (!rst_n || rd_cancel) begin
            span_q.delete();
            words_seen <= 0;
        end else begin
            if (rd_req_valid && rd_req_ready) begin
                span_q.push_back(int'(rd_req_span));
            end
            if (rd_data_valid && rd_data_ready) begin
                if (rd_data_last) begin
                    words_seen <= 0;
                    if (span_q.size() != 0) begin
                        void'(span_q.pop_front());
                    end
                end else begin
                    words_seen <= words_seen + 1;
                end
            end
        end
    end

    a_rd_data_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid && rd_data_ready && !rd_cancel |-> span_q.size() != 0);
    a_rd_err_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid && rd_data_err |-> rd_data_last && words_seen == 0);
    a_rd_last_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_data_valid && !rd_data_err && span_q.size() != 0 |->
        rd_data_last == (words_seen == 32 * span_q[0] - 1));

    // PREFETCH FIFO
    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(fifo_count) + int'(fifo_pending) <= FIFO_DEPTH);
    a_fifo_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n)
        fifo_push && !(rd_data_valid && rd_data_ready) |-> int'(fifo_count) < FIFO_DEPTH);
    a_ring_port :
    assert property (@(posedge clk) disable iff (!rst_n) !(word_we && ram_rd));

    // CAPTURE
    a_pin_ready :
    assert property (@(posedge clk) disable iff (!rst_n) run_start |-> pin_fresh);

    // A start finds the look-ahead ready unless another start followed it within three cycles.
    a_start_pin_ready :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_start && start_queue == '0 |-> pin_fresh);
    a_first_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) first_mark |-> start_epoch == arm_epoch);
    a_start_status :
    assert property (@(posedge clk) disable iff (!rst_n) cap_start |=> cap_running && !cap_overflow);
    a_valid_written :
    assert property (@(posedge clk) disable iff (!rst_n) (stamp_valid & ~stamp_written) == '0);
    a_state_status :
    assert property (@(posedge clk) disable iff (!rst_n) !(cap_running && cap_overflow));
    a_dropped_steps :
    assert property (@(posedge clk) disable iff (!rst_n) !cap_dropped_clr |=> cap_dropped == $past(
        cap_dropped
    ) || cap_dropped == $past(
        cap_dropped
    ) + 1);
    a_slips_steps :
    assert property (@(posedge clk) disable iff (!rst_n) !cap_slips_clr |=> cap_slips == $past(
        cap_slips
    ) || cap_slips == $past(
        cap_slips
    ) + 1);

endmodule

bind brq_snap brq_snap_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tready  (s_axis_tready),
    .chk_req_valid  (chk_req_valid),
    .chk_req_ready  (chk_req_ready),
    .chk_req_ctx    (chk_req_ctx),
    .chk_req_epoch  (chk_req_epoch),
    .chk_req_len    (chk_req_len),
    .chk_rsp_valid  (chk_rsp_valid),
    .rd_req_valid   (rd_req_valid),
    .rd_req_ready   (rd_req_ready),
    .rd_req_ctx     (rd_req_ctx),
    .rd_req_epoch   (rd_req_epoch),
    .rd_req_span    (rd_req_span),
    .rd_cancel      (rd_cancel),
    .rd_data_valid  (rd_data_valid),
    .rd_data_ready  (rd_data_ready),
    .rd_data        (rd_data),
    .rd_data_last   (rd_data_last),
    .rd_data_err    (rd_data_err),
    .cap_start      (cap_start),
    .cap_running    (cap_running),
    .cap_overflow   (cap_overflow),
    .cap_dropped    (cap_dropped),
    .cap_slips      (cap_slips),
    .cap_dropped_clr(cap_dropped_clr),
    .cap_slips_clr  (cap_slips_clr),
    .word_we        (word_we),
    .ram_rd         (ram_rd),
    .run_start      (run_start),
    .first_mark     (first_mark),
    .cmd_start      (cmd_start),
    .start_queue    (pipe_start_reg[2:0]),
    .start_epoch    (start_epoch),
    .arm_epoch      (cmd_start ? pend_epoch_reg : cur_epoch_reg),
    .pin_fresh      (pin_fresh),
    .stamp_valid    (stamp_valid_reg),
    .stamp_written  (stamp_written_reg),
    .fifo_count     (3'(u_read.count_reg)),
    .fifo_push      (u_read.push),
    .fifo_pending   (u_read.pending_reg)
);

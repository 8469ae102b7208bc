// Occupancy checks on the launch queue, the descriptor-store write buffer and held releases
module brq_sched_launch_fifo_sva #(
    parameter int DEPTH = 2
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push,
    input logic                         pop,
    input logic [            DEPTH-1:0] valid,
    input logic [$clog2(DEPTH + 1)-1:0] count
);

    // OCCUPANCY
    a_count_range :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) int'(count) <= DEPTH);
    a_count_valid :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) int'(count) == $countones(valid));

    // Entries stay packed from the head, so the valid bits read as a run of ones
    a_packed :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (({1'b0, valid} + 1'b1) & {1'b0, valid}) == '0);

    // PUSH AND POP
    a_push_not_full :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push |-> int'(count) < DEPTH);
    a_pop_not_empty :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pop |-> valid[0]);

    // A kill can remove several entries at once, so only growth is bounded
    a_count_growth :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        1'b1 |=> int'(count) <= int'($past(count)) + int'($past(push)));

endmodule

module brq_sched_store_fifo_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       pop,
    input logic [1:0] count
);

    // OCCUPANCY
    a_count_range :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) count <= 2'd2);

    // PUSH AND POP
    a_push_not_full :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) push |-> count != 2'd2);
    a_pop_not_empty :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) pop |-> count != 2'd0);
    a_count_step :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        1'b1 |=> int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));

endmodule

// Releases held back for blocks that are still short of the multiply
module brq_sched_release_sva #(
    parameter int NHELD = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             head_hold,
    input logic             free_any,
    input logic [NHELD-1:0] held_valid,
    input logic [NHELD*2-1:0] held_wait
);

    // Held releases belong to distinct blocks of the last three launches, so a place is free
    a_held_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) head_hold |-> free_any);

    // A held release is sent within a few cycles of its third launch pulse
    for (genvar h = 0; h < NHELD; h++) begin : g_held
        a_held_sent :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            held_valid[h] && held_wait[2*h+:2] == 2'd0 |-> ##[0:24] !held_valid[h]);
    end

endmodule

bind brq_sched_launch brq_sched_launch_fifo_sva #(
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push_valid),
    .pop  (pop),
    .valid(q_valid_reg),
    .count(q_count_reg)
);

bind brq_sched_store brq_sched_store_fifo_sva u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (drain),
    .count(count_reg)
);

bind brq_sched_release brq_sched_release_sva #(
    .NHELD(NHELD)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_hold   (head_hold),
    .free_any    (free_any),
    .held_valid  (held_valid_reg),
    .held_wait   (held_wait_reg)
);

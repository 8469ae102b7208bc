// Occupancy checks on the launch queue, the descriptor-store write buffer and the release queue
`include "brq_defs.vh"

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

module brq_sched_release_sva #(
    parameter int PORTS = 5,
    parameter int DEPTH = 16,
    parameter int EW = 5
) (
    input logic                clk,
    input logic                rst_n,
    input logic [   PORTS-1:0] push_valid,
    input logic [PORTS*EW-1:0] push_entries,
    input logic                room,
    input logic                empty,
    input logic                rel_sched_valid,
    input logic [      EW-1:0] rel_sched_entry
);

    localparam int ROOM_LIMIT = DEPTH - 2 * PORTS;

    logic [EW-1:0] held[$];
    int            fresh;
    int            spent;
    int            push_count;

    always_comb begin
        push_count = 0;
        for (int p = 0; p < PORTS; p++) push_count += int'(push_valid[p]);
    end

    // REFERENCE QUEUE
    // Releases of one cycle queue in port order, port 0 first.
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            held.delete();
            fresh <= 0;
            spent <= 0;
        end else begin
            if (rel_sched_valid) begin
                a_release_order: assert (held.size() > 0 && rel_sched_entry == held[0]);
                void'(held.pop_front());
            end
            for (int p = 0; p < PORTS; p++) begin
                if (push_valid[p]) held.push_back(push_entries[p*EW+:EW]);
            end
            fresh <= push_count;
            spent <= room ? push_count : spent + push_count;
        end
    end

    // A release waits at most one cycle behind those ahead of it
    a_release_no_loss :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        held.size() > fresh |-> rel_sched_valid);
    a_release_bound :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) held.size() <= DEPTH + 1);
    a_release_empty :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) empty == (held.size() == 0));
    a_release_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        room == (held.size() - int'(rel_sched_valid) <= ROOM_LIMIT));

    // Once room is seen, the neighbours push at most two cycles of every port before they
    // look at room again. The formal proof of the queue assumes this.
    a_release_budget :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (room ? push_count : spent + push_count) <= 2 * PORTS);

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
    .PORTS(PORTS),
    .DEPTH(DEPTH),
    .EW   (`BRQ_ENTRY_W)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_entries   (push_entries),
    .room           (room),
    .empty          (empty),
    .rel_sched_valid(rel_sched_valid),
    .rel_sched_entry(rel_sched_entry)
);

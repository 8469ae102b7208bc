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
    parameter int PORTS = 5,
    parameter int DEPTH = 16,
    parameter int NHELD = 4,
    parameter int EW = 5,
    parameter int JW = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [    PORTS-1:0] push_valid,
    input logic [ PORTS*EW-1:0] push_entries,
    input logic [ PORTS*JW-1:0] push_jids,
    input logic                 launch_valid,
    input logic                 launch_block,
    input logic [       JW-1:0] launch_jid,
    input logic [       EW-1:0] launch_entry,
    input logic                 room,
    input logic                 empty,
    input logic                 idle,
    input logic                 rel_sched_valid,
    input logic [       EW-1:0] rel_sched_entry,
    input logic                 head_hold,
    input logic                 free_any,
    input logic [    NHELD-1:0] held_valid,
    input logic [  NHELD*2-1:0] held_wait
);

    localparam int ROOM_LIMIT = DEPTH - 2 * PORTS;
    localparam int HELD_LIMIT = 24;  // cycles from the third launch pulse to the send
    localparam int LAUNCH_GAP = 64;  // the short-slot build of the sched tests

    // Held releases belong to distinct blocks of the last three launches, so a place is free
    a_held_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) head_hold |-> free_any);

    // A held release is sent within a few cycles of its third launch pulse
    for (genvar h = 0; h < NHELD; h++) begin : g_held
        a_held_sent :
        assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
            held_valid[h] && held_wait[2*h+:2] == 2'd0 |-> ##[0:24] !held_valid[h]);
    end

    // REFERENCE QUEUE
    // Releases of one cycle queue in port order, port 0 first. The head leaves the queue in
    // every cycle: it is sent in the next cycle unless it matches one of the last three block
    // launches, and then it waits until the third launch pulse after the newest such block
    // lies before the cycle in which it is sent.
    logic [JW+EW-1:0] queued[$];
    logic [JW+EW-1:0] held_release[$];
    int               held_due[$];  // launch pulses to see before the send
    int               held_age[$];  // cycles since it became due
    logic [JW+EW-1:0] launches[$];  // block launches, with their numbers below
    int               launch_number[$];
    int               pulses;
    int               pulses_before;
    int               since_launch;
    int               fresh;
    int               spent;
    int               push_count;
    logic             expect_valid;
    logic [   EW-1:0] expect_entry;
    int               due_count;

    always_comb begin
        push_count = 0;
        for (int p = 0; p < PORTS; p++) push_count += int'(push_valid[p]);
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            queued.delete();
            held_release.delete();
            held_due.delete();
            held_age.delete();
            launches.delete();
            launch_number.delete();
            pulses       <= 0;
            pulses_before <= 0;
            due_count    <= 0;
            since_launch <= LAUNCH_GAP;
            fresh        <= 0;
            spent        <= 0;
            expect_valid <= 1'b0;
            expect_entry <= '0;
        end else begin
            int match;
            int window;
            int sent;
            int due;

            // Output of the last decision
            if (expect_valid) begin
                a_release_order: assert (rel_sched_valid && rel_sched_entry == expect_entry);
            end else if (rel_sched_valid) begin
                sent = -1;
                foreach (held_release[i]) begin
                    if (sent < 0 && held_release[i][EW-1:0] == rel_sched_entry
                        && pulses_before >= held_due[i]) sent = i;
                end
                a_held_early: assert (sent >= 0);
                if (sent >= 0) begin
                    held_release.delete(sent);
                    held_due.delete(sent);
                    held_age.delete(sent);
                end
            end
            foreach (held_age[i]) begin
                if (pulses >= held_due[i]) held_age[i]++;
                a_held_late: assert (held_age[i] <= HELD_LIMIT);
            end

            // Head decision against the last three launches, this one included
            window = pulses + int'(launch_valid) - 3;
            if (launch_valid && launch_block) begin
                launches.push_back({launch_jid, launch_entry});
                launch_number.push_back(pulses);
            end
            while (launch_number.size() > 0 && launch_number[0] < window) begin
                void'(launches.pop_front());
                void'(launch_number.pop_front());
            end
            expect_valid <= 1'b0;
            if (queued.size() > 0) begin
                match = -1;
                foreach (launches[i]) if (launches[i] == queued[0]) match = i;
                if (match >= 0) begin
                    held_release.push_back(queued[0]);
                    held_due.push_back(launch_number[match] + 4);
                    held_age.push_back(0);
                    a_held_places: assert (held_release.size() <= NHELD);
                end else begin
                    expect_valid <= 1'b1;
                    expect_entry <= queued[0][EW-1:0];
                end
                void'(queued.pop_front());
            end

            for (int p = 0; p < PORTS; p++) begin
                if (push_valid[p]) begin
                    foreach (held_release[i]) begin
                        a_push_unique: assert (held_release[i] != {push_jids[p*JW+:JW],
                            push_entries[p*EW+:EW]});
                    end
                    queued.push_back({push_jids[p*JW+:JW], push_entries[p*EW+:EW]});
                end
            end
            due = 0;
            foreach (held_due[i]) due += int'(pulses + int'(launch_valid) >= held_due[i]);
            due_count    <= due;
            pulses       <= pulses + int'(launch_valid);
            pulses_before <= pulses;
            since_launch <= launch_valid ? 1 : since_launch + 1;
            fresh        <= push_count;
            spent        <= room ? push_count : spent + push_count;
        end
    end

    // EXACT OUTPUTS
    a_release_no_loss :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        expect_valid |-> rel_sched_valid);
    a_release_bound :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1) queued.size() <= DEPTH);
    a_release_empty :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        empty == (queued.size() == 0 && !expect_valid && due_count == 0));
    a_release_idle :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        idle == (queued.size() == 0 && !expect_valid && held_release.size() == 0));
    a_release_room :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        room == (queued.size() <= ROOM_LIMIT));

    // NEIGHBOURS
    // Once room is seen, the neighbours push at most two cycles of every port before they
    // look at room again. The formal proof of the queue assumes this and the launch gap.
    a_release_budget :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        (room ? push_count : spent + push_count) <= 2 * PORTS);
    a_launch_gap :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
        launch_valid |-> since_launch >= LAUNCH_GAP);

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
    .NHELD(NHELD),
    .EW   (`BRQ_ENTRY_W),
    .JW   (`BRQ_CTX_W + `BRQ_JOB_W)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_valid     (push_valid),
    .push_entries   (push_entries),
    .push_jids      (push_jids),
    .launch_valid   (launch_valid),
    .launch_block   (launch_block),
    .launch_jid     (launch_jid),
    .launch_entry   (launch_entry),
    .room           (room),
    .empty          (empty),
    .idle           (idle),
    .rel_sched_valid(rel_sched_valid),
    .rel_sched_entry(rel_sched_entry),
    .head_hold      (head_hold),
    .free_any       (free_any),
    .held_valid     (held_valid_reg),
    .held_wait      (held_wait_reg)
);

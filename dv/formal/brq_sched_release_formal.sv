// Release queue sends, holds and flags under the pushes and launches its neighbours may make
`include "brq_defs.vh"

module brq_sched_release_formal #(
    parameter int PORTS = 5,
    parameter int DEPTH = 16,
    parameter int LAUNCH_GAP = 40,
    parameter int SLOT_PUSHES = 10,
    parameter int HELD_LIMIT = 40
) (
    input logic                                     clk,
    input logic [                        PORTS-1:0] push_valid,
    input logic [           PORTS*`BRQ_ENTRY_W-1:0] push_entries,
    input logic [PORTS*(`BRQ_CTX_W+`BRQ_JOB_W)-1:0] push_jids,
    input logic                                     launch_valid,
    input logic                                     launch_block,
    input logic [        `BRQ_CTX_W+`BRQ_JOB_W-1:0] launch_jid,
    input logic [                 `BRQ_ENTRY_W-1:0] launch_entry
);

    localparam int EW = `BRQ_ENTRY_W;
    localparam int JW = `BRQ_CTX_W + `BRQ_JOB_W;
    localparam int FW = JW + EW;
    localparam int NHELD = 4;
    localparam int SLOTS = NHELD + 1;  // one more than the unit, to see an overflow
    localparam int ROOM_LIMIT = DEPTH - 2 * PORTS;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic          room;
    logic          empty;
    logic          idle;
    logic          rel_sched_valid;
    logic [EW-1:0] rel_sched_entry;

    brq_sched_release #(
        .PORTS(PORTS),
        .DEPTH(DEPTH)
    ) dut (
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
        .rel_sched_entry(rel_sched_entry)
    );

    // REFERENCE QUEUE
    // Releases queue in port order, port 0 first, and the head leaves the queue in every
    // cycle. It is sent in the next cycle unless one of the last three launch pulses, this
    // cycle's included, was a block of its job and entry. Then it is held until the third
    // pulse after the newest such block lies before the cycle that sends it.
    logic [FW-1:0] queued[DEPTH+PORTS];
    logic [4:0] count;
    logic [FW-1:0] pushed[PORTS];
    logic [2:0] push_count;

    logic [FW-1:0] recent[3];  // newest first
    logic [2:0] recent_block;
    logic [FW-1:0] window[3];
    logic [2:0] window_block;

    logic [FW-1:0] head;
    logic head_valid;
    logic head_match;
    logic [1:0] head_since;  // pulses after the matched block, this one included

    always_comb begin
        push_count = 3'd0;
        for (int p = 0; p < PORTS; p++) begin
            pushed[p] = {push_jids[p*JW+:JW], push_entries[p*EW+:EW]};
            push_count = push_count + 3'(push_valid[p]);
        end

        window[0] = launch_valid ? {launch_jid, launch_entry} : recent[0];
        window[1] = launch_valid ? recent[0] : recent[1];
        window[2] = launch_valid ? recent[1] : recent[2];
        window_block = launch_valid ? {recent_block[1:0], launch_block} : recent_block;

        head = queued[0];
        head_valid = count != 5'd0;
        head_match = 1'b0;
        head_since = 2'd0;
        for (int r = 2; r >= 0; r--) begin
            if (window_block[r] && window[r] == head) begin
                head_match = 1'b1;
                head_since = 2'(r);
            end
        end
    end

    // HELD RELEASES
    logic [SLOTS-1:0] held;
    logic [FW-1:0] held_release[SLOTS];
    logic [1:0] held_since[SLOTS];  // launch pulses after its block, up to 3
    logic [SLOTS-1:0] ready;  // due in the cycle before
    logic [6:0] held_age[SLOTS];  // cycles since it became due
    logic [2:0] held_quiet[SLOTS];  // of those, cycles in which the queue sent nothing

    logic [SLOTS-1:0] due;
    logic [2:0] held_count;
    logic [$clog2(SLOTS)-1:0] free_slot;
    logic [$clog2(SLOTS)-1:0] sent_slot;
    logic sent_found;
    logic send_held;
    logic expect_valid;
    logic [EW-1:0] expect_entry;

    always_comb begin
        held_count = 3'd0;
        free_slot = '0;
        sent_slot = '0;
        sent_found = 1'b0;
        for (int s = SLOTS - 1; s >= 0; s--) begin
            due[s] = held[s] && held_since[s] == 2'd3;
            held_count = held_count + 3'(held[s]);
            if (!held[s]) free_slot = s[$clog2(SLOTS)-1:0];
            if (ready[s] && held_release[s][EW-1:0] == rel_sched_entry) begin
                sent_slot  = s[$clog2(SLOTS)-1:0];
                sent_found = 1'b1;
            end
        end
    end
    assign send_held = rel_sched_valid && !expect_valid;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            count        <= '0;
            recent       <= '{default: '0};
            recent_block <= '0;
            held         <= '0;
            ready        <= '0;
            expect_valid <= 1'b0;
            expect_entry <= '0;
        end else begin
            automatic logic [4:0] at = count;

            // Head decision, then pushes behind it
            expect_valid <= head_valid && !head_match;
            expect_entry <= head[EW-1:0];
            if (head_valid) begin
                for (int i = 0; i < DEPTH + PORTS - 1; i++) queued[i] <= queued[i+1];
                at = at - 5'd1;
            end
            for (int p = 0; p < PORTS; p++) begin
                if (push_valid[p]) begin
                    queued[at] <= pushed[p];
                    at = at + 5'd1;
                end
            end
            count        <= at;
            recent       <= window;
            recent_block <= window_block;

            // Held releases age with the launch pulses
            for (int s = 0; s < SLOTS; s++) begin
                ready[s] <= due[s];
                if (launch_valid && held_since[s] != 2'd3) held_since[s] <= held_since[s] + 2'd1;
                if (due[s]) begin
                    held_age[s] <= held_age[s] + 7'd1;
                    if (!(head_valid && !head_match)) held_quiet[s] <= held_quiet[s] + 3'd1;
                end
            end
            if (send_held && sent_found) begin
                held[sent_slot]  <= 1'b0;
                ready[sent_slot] <= 1'b0;
            end
            if (head_valid && head_match) begin
                held[free_slot]         <= 1'b1;
                held_release[free_slot] <= head;
                held_since[free_slot]   <= head_since;
                held_age[free_slot]     <= '0;
                held_quiet[free_slot]   <= '0;
            end
        end
    end

    // NEIGHBOURS
    // Once room is seen the neighbours push at most two cycles of every port before they
    // look at room again, as before. Launch pulses come at least LAUNCH_GAP cycles apart
    // and bring at most SLOT_PUSHES releases each, counted from the pulse, so the queue
    // drains between pulses. A job names each code once, so a release never names the job
    // and entry of one that is queued, held or pushed beside it.
    logic [(1<<FW)-1:0] outstanding;  // job and entry pairs queued or held
    logic [(1<<FW)-1:0] outstanding_next;
    logic [FW-1:0] sent_release;
    assign sent_release = held_release[sent_slot];

    always_comb begin
        outstanding_next = outstanding;
        if (head_valid && !head_match) outstanding_next[head] = 1'b0;
        if (send_held && sent_found) outstanding_next[sent_release] = 1'b0;
        for (int p = 0; p < PORTS; p++) begin
            if (push_valid[p]) outstanding_next[pushed[p]] = 1'b1;
        end
    end
    logic [4:0] spent;
    logic [4:0] spent_next;
    logic [6:0] since_launch;
    logic [5:0] slot_pushes;
    logic [5:0] slot_pushes_next;
    assign spent_next = room ? 5'(push_count) : spent + 5'(push_count);
    assign slot_pushes_next = launch_valid ? 6'(push_count) : slot_pushes + 6'(push_count);

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            outstanding  <= '0;
            spent        <= '0;
            since_launch <= 7'(LAUNCH_GAP);
            slot_pushes  <= '0;
        end else begin
            outstanding  <= outstanding_next;
            spent        <= spent_next;
            since_launch <= launch_valid ? 7'd1 : since_launch + 7'(since_launch < 7'(LAUNCH_GAP));
            slot_pushes  <= slot_pushes_next;
        end
    end

    always_comb begin
        if (!rst_n) begin
            assume (push_valid == '0);
            assume (!launch_valid);
        end else begin
            assume (spent_next <= 5'(2 * PORTS));
            assume (slot_pushes_next <= 6'(SLOT_PUSHES));
        end
        if (launch_valid) assume (since_launch >= 7'(LAUNCH_GAP));
        for (int p = 0; p < PORTS; p++) begin
            if (push_valid[p]) begin
                assume (!outstanding[pushed[p]]);
                for (int q = 0; q < p; q++) begin
                    if (push_valid[q]) assume (pushed[q] != pushed[p]);
                end
            end
        end
    end

    // PROPERTIES
    a_queue_send : assert property (@(posedge clk) !rst_n || !expect_valid
        || rel_sched_valid && rel_sched_entry == expect_entry);
    a_held_send : assert property (@(posedge clk) !rst_n || !send_held || sent_found);
    a_queue_bound : assert property (@(posedge clk) !rst_n || count <= 5'(DEPTH));
    a_held_room : assert property (@(posedge clk) !rst_n || !(head_valid && head_match)
        || held_count < 3'(NHELD));
    a_held_unit_room : assert property (@(posedge clk) !rst_n || !dut.head_hold || dut.free_any);
    a_empty : assert property (@(posedge clk) !rst_n
        || empty == (count == 5'd0 && !expect_valid && due == '0));
    a_idle : assert property (@(posedge clk) !rst_n
        || idle == (count == 5'd0 && !expect_valid && held == '0));
    a_room : assert property (@(posedge clk) !rst_n || room == (count <= 5'(ROOM_LIMIT)));


    // Held releases sent late: over HELD_LIMIT cycles after they are due, or after more
    // cycles without a queue send than there are other places
    logic [SLOTS-1:0] late;
    logic [SLOTS-1:0] passed_over;
    always_comb begin
        for (int s = 0; s < SLOTS; s++) begin
            late[s] = due[s] && held_age[s] > 7'(HELD_LIMIT);
            passed_over[s] = due[s] && held_quiet[s] > 3'(NHELD);
        end
    end

    a_held_late : assert property (@(posedge clk) !rst_n || late == '0);
    a_held_quiet : assert property (@(posedge clk) !rst_n || passed_over == '0);

endmodule

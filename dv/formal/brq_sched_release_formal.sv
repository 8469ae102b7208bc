// Release queue order, loss, duplication and room under the pushes its neighbours may make
`include "brq_defs.vh"

module brq_sched_release_formal #(
    parameter int PORTS = 5,
    parameter int DEPTH = 16
) (
    input logic             clk,
    input logic [PORTS-1:0] push_valid,
    input logic [PORTS-1:0] mark_push
);

    localparam int EW = `BRQ_ENTRY_W;
    localparam int ROOM_LIMIT = DEPTH - 2 * PORTS;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    // MARKED RELEASE
    // One release of the run, chosen freely, carries a mark and the others carry zero. The
    // queue never reads an entry, so the marked one stands for every release.
    localparam logic [EW-1:0] MARK = EW'(1);

    logic [PORTS*EW-1:0] push_entries;
    logic [2:0] push_count;
    logic [2:0] before_mark;

    always_comb begin
        push_count = 3'd0;
        before_mark = 3'd0;
        push_entries = '0;
        for (int p = 0; p < PORTS; p++) begin
            if (mark_push[p]) begin
                push_entries[p*EW+:EW] = MARK;
                before_mark = push_count;
            end
            push_count = push_count + 3'(push_valid[p]);
        end
    end

    logic room;
    logic empty;
    logic rel_sched_valid;
    logic [EW-1:0] rel_sched_entry;

    brq_sched_release #(
        .PORTS(PORTS),
        .DEPTH(DEPTH)
    ) dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .push_valid     (push_valid),
        .push_entries   (push_entries),
        .room           (room),
        .empty          (empty),
        .rel_sched_valid(rel_sched_valid),
        .rel_sched_entry(rel_sched_entry)
    );

    // PUSH BUDGET
    // Once room is seen the neighbours may push two cycles of every port before they look
    // at room again, which is what a kill and the drops of its cycle need.
    logic [4:0] spent;
    logic [4:0] spent_next;
    assign spent_next = room ? 5'(push_count) : spent + 5'(push_count);

    logic [5:0] held;  // pushed and not yet pulsed
    logic [2:0] fresh;  // pushed in the cycle before
    logic       mark_sent;
    logic       mark_out;
    logic [5:0] ahead;  // releases to leave before the mark

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            held      <= '0;
            fresh     <= '0;
            spent     <= '0;
            mark_sent <= 1'b0;
            mark_out  <= 1'b0;
            ahead     <= '0;
        end else begin
            held  <= held + 6'(push_count) - 6'(rel_sched_valid);
            fresh <= push_count;
            spent <= spent_next;
            if (mark_push != '0) begin
                mark_sent <= 1'b1;
                ahead     <= held - 6'(rel_sched_valid) + 6'(before_mark);
            end else if (mark_sent && rel_sched_valid) begin
                if (ahead == 6'd0) mark_out <= 1'b1;
                else ahead <= ahead - 6'd1;
            end
        end
    end

    always_comb begin
        if (!rst_n) assume (push_valid == '0);
        else assume (spent_next <= 5'(2 * PORTS));
        assume ((mark_push & (mark_push - 1'b1)) == '0 && (mark_push & ~push_valid) == '0);
        if (mark_sent) assume (mark_push == '0);
    end

    // PROPERTIES
    // A release waits at most one cycle behind those ahead of it, so the queue pulses exactly
    // when something was pushed before the last cycle and is not yet out.
    logic mark_next;
    assign mark_next = mark_sent && !mark_out && ahead == 6'd0;

    a_order : assert property (@(posedge clk) !rst_n || !rel_sched_valid
        || (rel_sched_entry == MARK) == mark_next);
    a_no_loss : assert property (@(posedge clk) !rst_n
        || rel_sched_valid == (held != 6'(fresh)));
    a_held_bound : assert property (@(posedge clk) !rst_n || held <= 6'(DEPTH + 1));
    a_empty : assert property (@(posedge clk) !rst_n || empty == (held == 6'd0));
    a_room : assert property (@(posedge clk) !rst_n
        || room == (held - 6'(rel_sched_valid) <= 6'(ROOM_LIMIT)));

    // QUEUE STATE
    // The queue holds what the harness counts, within the room budget, with the mark at its
    // place and zero in every other held slot. These hold the queue to the harness in the
    // induction.
    logic [5:0] mark_slot;
    logic       mark_held;
    logic       slots_match;
    assign mark_slot = ahead - 6'(rel_sched_valid);
    assign mark_held = mark_sent && !mark_out && !(ahead == 6'd0 && rel_sched_valid);

    always_comb begin
        slots_match = 1'b1;
        for (int i = 0; i < DEPTH; i++) begin
            if (6'(i) < 6'(dut.count_reg) && dut.fifo_reg[i*EW+:EW]
                != (mark_held && mark_slot == 6'(i) ? MARK : EW'(0))) slots_match = 1'b0;
        end
    end

    a_count : assert property (@(posedge clk) !rst_n
        || 6'(dut.count_reg) == held - 6'(rel_sched_valid));
    a_budget : assert property (@(posedge clk) !rst_n
        || 6'(dut.count_reg) <= 6'(ROOM_LIMIT) + 6'(spent));
    a_slots : assert property (@(posedge clk) !rst_n || slots_match);
    a_mark : assert property (@(posedge clk) !rst_n || (mark_sent || !mark_out)
        && (!mark_sent || mark_out || ahead < held));
    a_output : assert property (@(posedge clk) !rst_n || !rel_sched_valid || mark_next
        || rel_sched_entry == EW'(0));

endmodule

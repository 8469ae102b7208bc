// Spectrum entry releases for satellites that will never reach the multiply
`include "brq_defs.vh"

module brq_sched_release #(
    parameter PORTS = 5,
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [                        PORTS-1:0] push_valid,
    input wire [           PORTS*`BRQ_ENTRY_W-1:0] push_entries,
    // Context and job number of each released satellite
    input wire [PORTS*(`BRQ_CTX_W+`BRQ_JOB_W)-1:0] push_jids,

    // BLOCK LAUNCHES
    input wire                             launch_valid,
    input wire                             launch_block,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] launch_jid,
    input wire [         `BRQ_ENTRY_W-1:0] launch_entry,

    // Room for a kill and every other release of its cycle
    output wire room,
    // Nothing queued or due, so a reservation sees every release that was not held back
    output wire empty,
    // Nothing queued or held back
    output wire idle,

    output reg                    rel_sched_valid,
    output reg [`BRQ_ENTRY_W-1:0] rel_sched_entry
);

    localparam EW = `BRQ_ENTRY_W;
    localparam JW = `BRQ_CTX_W + `BRQ_JOB_W;
    localparam FW = JW + EW;
    localparam LW = FW + 1;
    localparam CW = $clog2(DEPTH + 1);
    localparam integer ROOM_LIMIT = DEPTH - 2 * PORTS;
    localparam NHELD = 4;  // releases held back at once
    localparam HW = $clog2(NHELD);
    localparam PW = $clog2(PORTS);  // pushes ahead of the last port

    reg [DEPTH*FW-1:0] fifo_reg;
    reg [CW-1:0] count_reg;

    // RECENT BLOCK LAUNCHES
    // A launched block reads its entry up to the multiply, even when its job has been killed,
    // and that read ends before the third launch pulse after its own. A release whose job and
    // entry match one of the last three launches is held back until that pulse. A job names
    // each code once, so such a match is always a block of the released satellite.
    reg [3*LW-1:0] recent_reg;  // newest first, each {block, job, entry}
    wire [LW-1:0] launch_word = {launch_block, launch_jid, launch_entry};
    wire [3*LW-1:0] recent_now = launch_valid ? {recent_reg[0+:2*LW], launch_word} : recent_reg;

    wire [FW-1:0] head = fifo_reg[0+:FW];
    wire head_valid = (count_reg != {CW{1'b0}});

    // The head is compared with the window both as it stands and as a launch pulse would shift
    // it, and launch_valid only picks between the two results. This keeps the high-fanout
    // launch_valid off the compare.
    wire launch_hit = launch_block & ({launch_jid, launch_entry} == head);
    reg [2:0] past_hit;
    integer r;
    always @(*) begin
        for (r = 0; r < 3; r = r + 1) begin
            past_hit[r] = recent_reg[r*LW+FW] & (recent_reg[r*LW+:FW] == head);
        end
    end

    wire [1:0] wait_launch = launch_hit ? 2'd3 : past_hit[0] ? 2'd2 : past_hit[1] ? 2'd1 : 2'd0;
    wire [1:0] wait_quiet = past_hit[0] ? 2'd3 : past_hit[1] ? 2'd2 : past_hit[2] ? 2'd1 : 2'd0;
    wire [1:0] head_wait = launch_valid ? wait_launch : wait_quiet;
    wire match_launch = launch_hit | past_hit[0] | past_hit[1];
    wire match_quiet = |past_hit;
    wire head_match = launch_valid ? match_launch : match_quiet;

    wire head_send = head_valid & ~head_match;
    wire head_hold = head_valid & head_match;

    // HELD RELEASES
    reg [NHELD-1:0] held_valid_reg;
    reg [NHELD*2-1:0] held_wait_reg;
    reg [NHELD*EW-1:0] held_entry_reg;

    reg [NHELD-1:0] held_due;
    reg [HW-1:0] free_pick;
    reg free_any;
    reg [HW-1:0] due_pick;
    reg due_any;
    integer h;
    always @(*) begin
        free_pick = {HW{1'b0}};
        free_any  = 1'b0;
        due_pick  = {HW{1'b0}};
        due_any   = 1'b0;
        for (h = NHELD - 1; h >= 0; h = h - 1) begin
            held_due[h] = held_valid_reg[h] & (held_wait_reg[2*h+:2] == 2'd0);
            if (!held_valid_reg[h]) begin
                free_pick = h[HW-1:0];
                free_any  = 1'b1;
            end
            if (held_due[h]) begin
                due_pick = h[HW-1:0];
                due_any  = 1'b1;
            end
        end
    end
    // The queue goes first, so a due release waits for an idle cycle of the queue
    wire due_send = due_any & ~head_send;

    // A head to be held back stays in the queue while every holding place is taken
    wire head_pop = head_send | (head_hold & free_any);

    // COMPACTION
    // Pushes are placed behind the unpopped queue, one slot deeper than the queue, and head_pop
    // then shifts the result down by one entry. The write position is one-hot over every count
    // value, so a push only rotates it and a position wraps exactly as the count does.
    // The last port's word is written behind the other pushes whether it is valid or not, and
    // its valid only moves the count. That valid is the launch queue's discard, which waits on
    // fold and the kill requests. The slot it fills lies past the count when the port is idle.
    localparam LAST = PORTS - 1;
    localparam NPOS = 1 << CW;
    localparam [NPOS-1:0] POS_FIRST = {{(NPOS - 1) {1'b0}}, 1'b1};
    wire [FW-1:0] last_word = {push_jids[LAST*JW+:JW], push_entries[LAST*EW+:EW]};
    wire last_valid = push_valid[LAST];

    reg [NPOS-1:0] slot_at;
    reg [(DEPTH+1)*PORTS-1:0] lands;
    reg [PW-1:0] pushes;
    integer p;
    always @(*) begin
        slot_at = POS_FIRST << count_reg;
        pushes  = {PW{1'b0}};
        for (p = 0; p < LAST; p = p + 1) begin
            lands[p*(DEPTH+1)+:DEPTH+1] = push_valid[p] ? slot_at[DEPTH:0] : {(DEPTH + 1) {1'b0}};
            if (push_valid[p]) begin
                slot_at = {slot_at[NPOS-2:0], slot_at[NPOS-1]};
                pushes  = pushes + {{(PW - 1) {1'b0}}, 1'b1};
            end
        end
        lands[LAST*(DEPTH+1)+:DEPTH+1] = slot_at[DEPTH:0];
    end

    reg [(DEPTH+1)*FW-1:0] placed;
    reg [(DEPTH+1)*FW-1:0] placed_last;
    reg [FW-1:0] word;
    reg hit;
    integer k;
    always @(*) begin
        for (k = 0; k <= DEPTH; k = k + 1) begin
            word = {FW{1'b0}};
            hit  = 1'b0;
            for (p = 0; p < LAST; p = p + 1) begin
                if (lands[p*(DEPTH+1)+k]) begin
                    word = word | {push_jids[p*JW+:JW], push_entries[p*EW+:EW]};
                    hit  = 1'b1;
                end
            end
            if (hit) begin
                placed[k*FW+:FW] = word;
            end else if (k < DEPTH) begin
                placed[k*FW+:FW] = fifo_reg[k*FW+:FW];
            end else begin
                placed[k*FW+:FW] = {FW{1'b0}};
            end
            placed_last[k*FW+:FW] = lands[LAST*(DEPTH+1)+k] ? last_word : placed[k*FW+:FW];
        end
    end

    wire [DEPTH*FW-1:0] next_fifo = head_pop ? placed_last[FW+:DEPTH*FW] : placed_last[0+:DEPTH*FW];

    wire [CW-1:0] at = count_reg + {{(CW - PW) {1'b0}}, pushes};
    wire [CW-1:0] at_less = at - {{(CW - 1) {1'b0}}, 1'b1};
    wire [CW-1:0] at_more = at + {{(CW - 1) {1'b0}}, 1'b1};
    // Both counts are kept as wires, so that synthesis does not fold the discard into the adds
    (* keep *)
    wire [CW-1:0] count_if_last = head_pop ? at : at_more;
    (* keep *)
    wire [CW-1:0] count_if_none = head_pop ? at_less : at;
    wire [CW-1:0] next_count = last_valid ? count_if_last : count_if_none;

    always @(posedge clk) begin
        if (!rst_n) begin
            fifo_reg        <= {DEPTH * FW{1'b0}};
            count_reg       <= {CW{1'b0}};
            recent_reg      <= {3 * LW{1'b0}};
            held_valid_reg  <= {NHELD{1'b0}};
            held_wait_reg   <= {NHELD * 2{1'b0}};
            held_entry_reg  <= {NHELD * EW{1'b0}};
            rel_sched_valid <= 1'b0;
            rel_sched_entry <= {EW{1'b0}};
        end else begin
            fifo_reg        <= next_fifo;
            count_reg       <= next_count;
            recent_reg      <= recent_now;
            rel_sched_valid <= head_send | due_send;
            rel_sched_entry <= head_send ? head[EW-1:0] : held_entry_reg[due_pick*EW+:EW];

            // Each launch pulse brings every held release one step nearer
            for (h = 0; h < NHELD; h = h + 1) begin
                if (launch_valid && held_wait_reg[2*h+:2] != 2'd0) begin
                    held_wait_reg[2*h+:2] <= held_wait_reg[2*h+:2] - 2'd1;
                end
            end
            if (due_send) begin
                held_valid_reg[due_pick] <= 1'b0;
            end
            if (head_hold && free_any) begin
                held_valid_reg[free_pick]        <= 1'b1;
                held_wait_reg[2*free_pick+:2]    <= head_wait;
                held_entry_reg[free_pick*EW+:EW] <= head[EW-1:0];
            end
        end
    end

    assign room  = (count_reg <= ROOM_LIMIT[CW-1:0]);
    assign empty = ~head_valid & ~rel_sched_valid & ~due_any;
    assign idle  = empty & ~|held_valid_reg;

endmodule

// Pin look-ahead over the next three epochs of the capture
`include "brq_defs.vh"

module brq_snap_pin #(
    parameter COPIES = 4
) (
    input wire clk,
    input wire rst_n,

    // STAMP READ SLOT AND STAGE TURNOVER
    input wire [4*`BRQ_RING_MS_W-1:0] read_slots,  // entry k: first read slot plus k
    input wire [4*COPIES*`BRQ_RING_MS_W-1:0] read_copies,  // COPIES of each, for the epoch bits
    input wire beat,  // a beat reaches the capture in this cycle
    input wire beat_start,  // with a beat, a millisecond starts at this edge unless pinned
    input wire beat_end,  // with a beat, the last beat of a millisecond stamps it
    input wire jump,  // the stages no longer match the next epoch after this edge
    input wire [2:0] start_queue,  // bit k: the start reaches the capture in 3 - k cycles

    // STAMP WRITES OF THE CAPTURE
    input wire [`BRQ_RING_MS_W-1:0] start_slot,  // cleared when a millisecond starts
    input wire [`BRQ_RING_MS_W-1:0] end_slot,    // written by the last beat

    // CONTEXTS, WINDOWS AND STAMPS
    input wire [                `BRQ_NCTX-1:0] ctx_active,
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_start,
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_end,
    input wire [                `BRQ_NCTX-1:0] win_wrap,
    input wire [             `BRQ_RING_MS-1:0] stamp_written,
    input wire [`BRQ_RING_MS*`BRQ_EPOCH_W-1:0] stamp_epoch,

    // PIN OF THE NEXT EPOCH
    output wire       pinned,
    output wire [3:0] pinned_copies,  // one for each read slot select of the capture
    output wire       fresh
);

    localparam NCTX = `BRQ_NCTX;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam RING_W = `BRQ_RING_MS_W;
    localparam STAMP_W = EPOCH_W + 1;
    localparam COPY_W = EPOCH_W / COPIES;  // epoch bits of one slot copy
    localparam AHEAD = 3;  // epochs held in the stamp stage
    localparam ACTIVE_DELAY = 3;  // capture input delay less one
    localparam [RING_W-1:0] ONE_SLOT = 1;

    // Entry k of each stage belongs to the next epoch plus k. When the capture starts a
    // millisecond the entries move down by one, so a mark on every beat still finds its pin
    // ready; after a jump the stages refill and fresh stays low for three cycles.
    //
    // While a start waits in the input delay the stages refill from the start slot, each one in
    // the cycle after the running capture last needs it, and ignore that capture's shifts. A
    // first mark right at the start then finds its pin ready.
    reg [    AHEAD*STAMP_W-1:0] stamp_stage_reg;
    reg [           RING_W-1:0] stamp_slot_reg;  // slot of entry 0
    reg [           2*NCTX-1:0] window_stage_reg;
    reg [                  1:0] written_stage_reg;
    reg [           RING_W-1:0] window_slot_reg;  // slot of entry 0
    reg                         pinned_reg;
    reg [ACTIVE_DELAY*NCTX-1:0] active_delay_reg;
    reg [                  1:0] age_reg;

    // STAGE TURNOVER
    // The stamp and window stages take their shifts from start and copies of the pin, one
    // for each entry and slot, so that no shift selects more than 17 bits. The head keeps the
    // shift of the capture.
    localparam STAMP_COPY = 4;  // first copy of the stamp stage, after those of the capture
    localparam WINDOW_COPY = STAMP_COPY + AHEAD + 1;
    localparam PINNED_COPIES = WINDOW_COPY + 2;

    reg [PINNED_COPIES-1:0] pinned_copies_reg;
    wire read_start = |start_queue;
    wire window_start = |start_queue[2:1];
    wire begin_beat = beat_start && !pinned_reg;
    wire shift_slot = beat_start && !pinned_copies_reg[WINDOW_COPY-1] && !read_start;
    wire shift_window = beat_start && !pinned_copies_reg[WINDOW_COPY] && !window_start;
    wire shift_window_slot = beat_start && !pinned_copies_reg[WINDOW_COPY+1] && !window_start;
    wire shift_pinned = begin_beat && !start_queue[2];

    // Each stage forms its next value both for a cycle with a beat and for one without, and
    // the beat picks one at the register. The slot compares of the stamp writes are made
    // apart from the beat and the start, which keeps the beat a single select ahead of the
    // registers.

    // STAMP READS
    // A stamp that the capture writes at this edge is taken from the write, here and in the
    // later stages, because a capture that is still running may write a start slot.
    wire [AHEAD*STAMP_W-1:0] stamp_idle;
    wire [(AHEAD+1)*STAMP_W-1:0] stamp_beat;

    genvar ahead_index;
    genvar copy_index;
    generate
        for (ahead_index = 0; ahead_index <= AHEAD; ahead_index = ahead_index + 1) begin : g_read
            wire [RING_W-1:0] slot = read_slots[ahead_index*RING_W+:RING_W];
            wire stored = stamp_written[slot];
            wire               written = begin_beat ? stored && start_slot != slot
                                                    : stored || (beat_end && end_slot == slot);
            wire [EPOCH_W-1:0] epoch;

            for (copy_index = 0; copy_index < COPIES; copy_index = copy_index + 1) begin : g_copy
                localparam COPY_LSB = copy_index * COPY_W;

                wire [RING_W-1:0] copy_slot =
                    read_copies[(ahead_index*COPIES+copy_index)*RING_W+:RING_W];

                assign epoch[COPY_LSB+:COPY_W] = stamp_epoch[copy_slot*EPOCH_W+COPY_LSB+:COPY_W];
            end

            if (ahead_index < AHEAD) begin : g_idle
                assign stamp_idle[ahead_index*STAMP_W+:STAMP_W] = {stored, epoch};
            end
            assign stamp_beat[ahead_index*STAMP_W+:STAMP_W] = {written, epoch};
        end
    endgenerate

    wire [AHEAD*STAMP_W-1:0] stamp_next;

    generate
        for (ahead_index = 0; ahead_index < AHEAD; ahead_index = ahead_index + 1) begin : g_shift
            wire shift_entry =
                beat_start && !pinned_copies_reg[STAMP_COPY+ahead_index] && !read_start;
            assign stamp_next[ahead_index*STAMP_W+:STAMP_W] = !beat
                ? stamp_idle[ahead_index*STAMP_W+:STAMP_W]
                : (shift_entry ? stamp_beat[(ahead_index+1)*STAMP_W+:STAMP_W]
                               : stamp_beat[ahead_index*STAMP_W+:STAMP_W]);
        end
    endgenerate

    wire [RING_W-1:0] stamp_slot_next = beat && shift_slot ? read_slots[RING_W+:RING_W]
                                                           : read_slots[0+:RING_W];

    // WINDOW COMPARES
    wire [AHEAD*NCTX-1:0] in_window;
    wire [AHEAD-1:0] written_beat;

    genvar entry_index;
    genvar ctx_index;
    generate
        for (entry_index = 0; entry_index < AHEAD; entry_index = entry_index + 1) begin : g_entry
            wire [STAMP_W-1:0] stamp = stamp_stage_reg[entry_index*STAMP_W+:STAMP_W];
            wire [ RING_W-1:0] slot = stamp_slot_reg + entry_index[RING_W-1:0];
            wire [EPOCH_W-1:0] epoch = stamp[EPOCH_W-1:0];
            assign written_beat[entry_index] = begin_beat
                ? stamp[EPOCH_W] && start_slot != slot
                : stamp[EPOCH_W] || (beat_end && end_slot == slot);
            for (ctx_index = 0; ctx_index < NCTX; ctx_index = ctx_index + 1) begin : g_ctx
                wire above_start = epoch >= win_start[ctx_index*EPOCH_W+:EPOCH_W];
                wire below_end = epoch < win_end[ctx_index*EPOCH_W+:EPOCH_W];
                assign in_window[entry_index*NCTX+ctx_index] = win_wrap[ctx_index]
                    ? (above_start || below_end) : (above_start && below_end);
            end
        end
    endgenerate

    wire [2*NCTX-1:0] window_next = beat && shift_window ? in_window[NCTX+:2*NCTX]
                                                         : in_window[0+:2*NCTX];
    wire [1:0] written_idle = {stamp_stage_reg[2*STAMP_W-1], stamp_stage_reg[STAMP_W-1]};
    wire [1:0] written_next = !beat ? written_idle
        : (shift_window_slot ? written_beat[2:1] : written_beat[1:0]);
    wire [RING_W-1:0] window_slot_next = beat && shift_window_slot ? stamp_slot_reg + ONE_SLOT
                                                                   : stamp_slot_reg;

    // HEAD ENTRY
    // Both head slots are checked against the writes, and the step picks one.
    wire [RING_W-1:0] head_step_slot = window_slot_reg + ONE_SLOT;
    wire head_stay_written = begin_beat
        ? written_stage_reg[0] && start_slot != window_slot_reg
        : written_stage_reg[0] || (beat_end && end_slot == window_slot_reg);
    wire head_step_written = begin_beat
        ? written_stage_reg[1] && start_slot != head_step_slot
        : written_stage_reg[1] || (beat_end && end_slot == head_step_slot);
    wire [NCTX-1:0] active_then = active_delay_reg[(ACTIVE_DELAY-1)*NCTX+:NCTX];
    wire stay_in_window = |(window_stage_reg[0+:NCTX] & active_then);
    wire step_in_window = |(window_stage_reg[NCTX+:NCTX] & active_then);
    wire pinned_idle = written_stage_reg[0] && stay_in_window;
    wire pinned_beat = shift_pinned ? head_step_written && step_in_window
                                    : head_stay_written && stay_in_window;
    wire pinned_next = beat ? pinned_beat : pinned_idle;

    always @(posedge clk) begin
        stamp_stage_reg   <= stamp_next;
        stamp_slot_reg    <= stamp_slot_next;
        window_stage_reg  <= window_next;
        written_stage_reg <= written_next;
        window_slot_reg   <= window_slot_next;
    end

    // The pin uses the contexts as they were when the beat reached the capture input.
    always @(posedge clk) begin
        if (!rst_n) begin
            pinned_reg       <= 1'b0;
            active_delay_reg <= {(ACTIVE_DELAY * NCTX) {1'b0}};
            age_reg          <= 2'd0;
        end else begin
            pinned_reg       <= pinned_next;
            active_delay_reg <= {active_delay_reg[0+:(ACTIVE_DELAY-1)*NCTX], ctx_active};
            if (jump) begin
                age_reg <= 2'd0;
            end else if (age_reg != 2'd3) begin
                age_reg <= age_reg + 1'b1;
            end
        end
    end

    // The copies are marked keep so that synthesis does not merge them with pinned_reg.
    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            pinned_copies_reg <= {PINNED_COPIES{1'b0}};
        end else begin
            pinned_copies_reg <= {PINNED_COPIES{pinned_next}};
        end
    end

    assign pinned        = pinned_reg;
    assign pinned_copies = pinned_copies_reg[3:0];
    assign fresh         = age_reg == 2'd3;

endmodule

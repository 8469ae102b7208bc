// Pin look-ahead over the next three epochs of the capture
`include "brq_defs.vh"

module brq_snap_pin (
    input wire clk,
    input wire rst_n,

    // RING SLOT OF THE NEXT EPOCH
    input wire [`BRQ_RING_MS_W-1:0] look_slot,
    input wire shift,  // the next epoch steps by one at this edge
    input wire jump,  // the next epoch takes an unrelated value at this edge

    // CONTEXTS, WINDOWS AND STAMPS
    input wire [                `BRQ_NCTX-1:0] ctx_active,
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_start,
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_end,
    input wire [                `BRQ_NCTX-1:0] win_wrap,
    input wire [             `BRQ_RING_MS-1:0] stamp_written,
    input wire [`BRQ_RING_MS*`BRQ_EPOCH_W-1:0] stamp_epoch,

    // PIN OF THE NEXT EPOCH
    output wire pinned,
    output wire fresh
);

    localparam NCTX = `BRQ_NCTX;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam RING_W = `BRQ_RING_MS_W;
    localparam STAMP_W = EPOCH_W + 1;
    localparam AHEAD = 3;  // epochs held in the stamp stage
    localparam ACTIVE_DELAY = 3;  // capture input delay less one

    // Entry k of each stage belongs to the next epoch plus k. When the capture starts a
    // millisecond the entries move down by one, so a mark on every beat still finds its pin
    // ready; after a jump the stages refill and fresh stays low for three cycles.
    reg  [    AHEAD*STAMP_W-1:0] stamp_stage_reg;
    reg  [           2*NCTX-1:0] hit_stage_reg;
    reg                          pinned_reg;
    reg  [ACTIVE_DELAY*NCTX-1:0] active_delay_reg;
    reg  [                  1:0] age_reg;

    // STAMP READS
    wire [(AHEAD+1)*STAMP_W-1:0] stamp_read;

    genvar ahead_index;
    generate
        for (ahead_index = 0; ahead_index <= AHEAD; ahead_index = ahead_index + 1) begin : g_read
            wire [RING_W-1:0] slot = look_slot + ahead_index[RING_W-1:0];
            assign stamp_read[ahead_index*STAMP_W+:STAMP_W] = {
                stamp_written[slot], stamp_epoch[slot*EPOCH_W+:EPOCH_W]
            };
        end
    endgenerate

    wire [AHEAD*STAMP_W-1:0] stamp_next = shift ? stamp_read[STAMP_W+:AHEAD*STAMP_W]
                                                : stamp_read[0+:AHEAD*STAMP_W];

    // WINDOW HITS
    wire [AHEAD*NCTX-1:0] hit;

    genvar entry_index;
    genvar ctx_index;
    generate
        for (entry_index = 0; entry_index < AHEAD; entry_index = entry_index + 1) begin : g_entry
            wire [STAMP_W-1:0] stamp = stamp_stage_reg[entry_index*STAMP_W+:STAMP_W];
            wire               written = stamp[EPOCH_W];
            wire [EPOCH_W-1:0] epoch = stamp[EPOCH_W-1:0];
            for (ctx_index = 0; ctx_index < NCTX; ctx_index = ctx_index + 1) begin : g_ctx
                wire above_start = epoch >= win_start[ctx_index*EPOCH_W+:EPOCH_W];
                wire below_end = epoch < win_end[ctx_index*EPOCH_W+:EPOCH_W];
                wire in_window = win_wrap[ctx_index] ? (above_start || below_end)
                                                     : (above_start && below_end);
                assign hit[entry_index*NCTX+ctx_index] = written && in_window;
            end
        end
    endgenerate

    wire [2*NCTX-1:0] hit_next = shift ? hit[NCTX+:2*NCTX] : hit[0+:2*NCTX];
    wire [  NCTX-1:0] hit_head = shift ? hit_stage_reg[NCTX+:NCTX] : hit_stage_reg[0+:NCTX];
    wire [  NCTX-1:0] active_then = active_delay_reg[(ACTIVE_DELAY-1)*NCTX+:NCTX];

    always @(posedge clk) begin
        stamp_stage_reg <= stamp_next;
        hit_stage_reg   <= hit_next;
    end

    // The pin uses the contexts as they were when the beat reached the capture input.
    always @(posedge clk) begin
        if (!rst_n) begin
            pinned_reg       <= 1'b0;
            active_delay_reg <= {(ACTIVE_DELAY * NCTX) {1'b0}};
            age_reg          <= 2'd0;
        end else begin
            pinned_reg       <= |(hit_head & active_then);
            active_delay_reg <= {active_delay_reg[0+:(ACTIVE_DELAY-1)*NCTX], ctx_active};
            if (jump) begin
                age_reg <= 2'd0;
            end else if (age_reg != 2'd3) begin
                age_reg <= age_reg + 1'b1;
            end
        end
    end

    assign pinned = pinned_reg;
    assign fresh  = age_reg == 2'd3;

endmodule

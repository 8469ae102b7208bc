// Span check against a context window and the stamps, one millisecond per cycle
`include "brq_defs.vh"

module brq_snap_span (
    input wire clk,
    input wire rst_n,
    input wire cancel,

    // REQUEST
    input  wire                      req_valid,
    output wire                      req_ready,
    input  wire [    `BRQ_CTX_W-1:0] req_ctx,
    input  wire [  `BRQ_EPOCH_W-1:0] req_epoch,
    input  wire [`BRQ_WIN_LEN_W-1:0] req_len,

    // WINDOWS AND STAMPS
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_start,
    input wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] win_end,
    input wire [                `BRQ_NCTX-1:0] win_wrap,
    input wire [             `BRQ_RING_MS-1:0] stamp_valid,
    input wire [`BRQ_RING_MS*`BRQ_EPOCH_W-1:0] stamp_epoch,

    // RESULT
    output wire                      rsp_valid,
    input  wire                      rsp_ready,
    output wire                      rsp_window_ok,
    output wire                      rsp_capture_ok,
    output wire [  `BRQ_EPOCH_W-1:0] rsp_epoch,
    output wire [`BRQ_WIN_LEN_W-1:0] rsp_len
);

    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam LEN_W = `BRQ_WIN_LEN_W;
    localparam RING_W = `BRQ_RING_MS_W;

    // REQUEST AND WALK STATE
    reg busy_reg;
    reg done_reg;
    reg [EPOCH_W-1:0] req_epoch_reg;
    reg [LEN_W-1:0] req_len_reg;
    reg [EPOCH_W-1:0] start_reg;  // window of the requesting context
    reg [EPOCH_W-1:0] end_reg;
    reg wrap_reg;
    reg [EPOCH_W-1:0] walk_epoch_reg;
    reg [LEN_W-1:0] walk_left_reg;

    // STAMP STAGE
    reg look_valid_reg;
    reg look_last_reg;
    reg [EPOCH_W-1:0] look_epoch_reg;
    reg look_stamp_valid_reg;
    reg [EPOCH_W-1:0] look_stamp_epoch_reg;
    reg look_in_window_reg;

    reg window_ok_reg;
    reg capture_ok_reg;

    wire accept = req_valid && req_ready && !cancel;
    wire walk = busy_reg && walk_left_reg != {LEN_W{1'b0}};
    wire [RING_W-1:0] walk_slot = walk_epoch_reg[RING_W-1:0];

    // An empty window has end equal to start and no wrap, so nothing lies in it.
    wire walk_above_start = walk_epoch_reg >= start_reg;
    wire walk_below_end = walk_epoch_reg < end_reg;
    wire walk_in_window = wrap_reg ? (walk_above_start || walk_below_end)
                                                 : (walk_above_start && walk_below_end);

    wire look_capture_ok = look_stamp_valid_reg && look_stamp_epoch_reg == look_epoch_reg;

    // REQUEST
    always @(posedge clk) begin
        if (accept) begin
            req_epoch_reg <= req_epoch;
            req_len_reg   <= req_len;
            start_reg     <= win_start[req_ctx*EPOCH_W+:EPOCH_W];
            end_reg       <= win_end[req_ctx*EPOCH_W+:EPOCH_W];
            wrap_reg      <= win_wrap[req_ctx];
        end
    end

    // WALK
    always @(posedge clk) begin
        if (!rst_n) begin
            busy_reg       <= 1'b0;
            done_reg       <= 1'b0;
            walk_epoch_reg <= {EPOCH_W{1'b0}};
            walk_left_reg  <= {LEN_W{1'b0}};
            look_valid_reg <= 1'b0;
            look_last_reg  <= 1'b0;
            window_ok_reg  <= 1'b0;
            capture_ok_reg <= 1'b0;
        end else if (cancel) begin
            busy_reg       <= 1'b0;
            done_reg       <= 1'b0;
            walk_left_reg  <= {LEN_W{1'b0}};
            look_valid_reg <= 1'b0;
            look_last_reg  <= 1'b0;
        end else begin
            if (accept) begin
                busy_reg       <= req_len != {LEN_W{1'b0}};
                done_reg       <= req_len == {LEN_W{1'b0}};
                walk_epoch_reg <= req_epoch;
                walk_left_reg  <= req_len;
                window_ok_reg  <= 1'b1;
                capture_ok_reg <= 1'b1;
            end else if (walk) begin
                walk_epoch_reg <= walk_epoch_reg + 1'b1;
                walk_left_reg  <= walk_left_reg - 1'b1;
            end

            look_valid_reg <= walk;
            look_last_reg  <= walk && walk_left_reg == {{(LEN_W - 1) {1'b0}}, 1'b1};

            if (look_valid_reg) begin
                window_ok_reg  <= window_ok_reg && look_in_window_reg;
                capture_ok_reg <= capture_ok_reg && look_capture_ok;
            end
            if (look_valid_reg && look_last_reg) begin
                busy_reg <= 1'b0;
                done_reg <= 1'b1;
            end else if (done_reg && rsp_ready) begin
                done_reg <= 1'b0;
            end
        end
    end

    // STAMP STAGE
    always @(posedge clk) begin
        if (walk) begin
            look_epoch_reg       <= walk_epoch_reg;
            look_stamp_valid_reg <= stamp_valid[walk_slot];
            look_stamp_epoch_reg <= stamp_epoch[walk_slot*EPOCH_W+:EPOCH_W];
            look_in_window_reg   <= walk_in_window;
        end
    end

    assign req_ready      = !busy_reg && !done_reg;
    assign rsp_valid      = done_reg;
    assign rsp_window_ok  = window_ok_reg;
    assign rsp_capture_ok = capture_ok_reg;
    assign rsp_epoch      = req_epoch_reg;
    assign rsp_len        = req_len_reg;

endmodule

// Radix-2^2 pair of size 2^LOG2L of the forward or inverse transform on four lanes
`include "brq_defs.vh"

module brq_fft_pair #(
    parameter LOG2L   = 11,
    parameter INVERSE = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [     `BRQ_SLOT_W-1:0] phase_next,  // local phase of din in the next cycle
    input  wire [`BRQ_LANE_DATA_W-1:0] din,         // lane l in bits [32 l +: 32]
    output wire [`BRQ_LANE_DATA_W-1:0] dout
);

    localparam ROT_NONE = 0;
    localparam ROT_MINUS_J = 1;
    localparam ROT_PLUS_J = 2;
    localparam INDEX_W = LOG2L - 2;
    localparam C = `BRQ_CPLX_W;  // one lane of complex data
    localparam PHASE_W = `BRQ_SLOT_W;

    // Inside the pair, lane bits 1 and 0 hold element bits LOG2L-1 and LOG2L-2, so the lane
    // of an element is its quarter q, and j1 is the low phase bits. The forward pair gets
    // them by exchanging lane bits with time bits LOG2L-1 and LOG2L-2, the inverse pair with
    // time bits LOG2L-4 and LOG2L-3, or time bit 0 alone for its first pair.
    localparam FIRST_DEPTH = INVERSE ? (LOG2L == 3 ? 1 : 1 << (LOG2L - 4)) :
        (LOG2L == 11 ? 0 : 1 << (LOG2L - 1));
    localparam SECOND_DEPTH = INVERSE ? (LOG2L == 3 ? 0 : 1 << (LOG2L - 3)) :
        (LOG2L == 11 ? 0 : 1 << (LOG2L - 2));
    localparam SWAP_DELAY = FIRST_DEPTH + SECOND_DEPTH;

    // The twiddle registers load with the data entering the multiplier input register, and
    // the tables are read a cycle before that.
    localparam ROM_OFFSET = INVERSE ? SWAP_DELAY : SWAP_DELAY + 1;
    localparam ROM_AHEAD = ROM_OFFSET - 1;

    // The swap selects and the table indexes are registered here from the phase of the next
    // cycle, and take the values of phase 0 in reset.
    localparam [PHASE_W-1:0] SECOND_PHASE_RESET = ((1 << PHASE_W) - FIRST_DEPTH) % (1 << PHASE_W);
    localparam [INDEX_W-1:0] ROM_INDEX_RESET =
        ((1 << INDEX_W) - ROM_OFFSET % (1 << INDEX_W)) % (1 << INDEX_W);

    wire [4*C-1:0] mul_in;
    wire [4*C-1:0] mul_copy;  // mul_in again, for the products of the imaginary parts
    wire [4*C-1:0] mul_out;
    wire [INDEX_W-1:0] rom_index_next = phase_next[INDEX_W-1:0] - ROM_AHEAD[INDEX_W-1:0];

    generate
        if (!INVERSE) begin : g_forward

            // SWAPS
            // The swaps feed the step 1 adders directly, so their selects are copied per nibble.
            wire [4*C-1:0] swapped;

            if (LOG2L == 11) begin : g_no_swap
                assign swapped = din;
            end else begin : g_swap
                wire [PHASE_W-1:0] second_phase_next = phase_next - FIRST_DEPTH[PHASE_W-1:0];
                wire [2*C-1:0] high_out_low;
                wire [2*C-1:0] high_out_high;
                wire [2*C-1:0] low_out_low;
                wire [2*C-1:0] low_out_high;

                // lane bit 1 pairs lanes 0-2 and 1-3
                brq_fft_swap #(
                    .DEPTH    (FIRST_DEPTH),
                    .WIDTH    (64),
                    .SEL_RESET(0),
                    .GROUP_W  (4)
                ) u_swap_high (
                    .clk     (clk),
                    .rst_n   (rst_n),
                    .sel_next(phase_next[LOG2L-1]),
                    .in_low  (din[0+:2*C]),
                    .in_high (din[2*C+:2*C]),
                    .out_low (high_out_low),
                    .out_high(high_out_high)
                );

                // lane bit 0 pairs lanes 0-1 and 2-3
                brq_fft_swap #(
                    .DEPTH    (SECOND_DEPTH),
                    .WIDTH    (64),
                    .SEL_RESET(SECOND_PHASE_RESET[LOG2L-2]),
                    .GROUP_W  (4)
                ) u_swap_low (
                    .clk     (clk),
                    .rst_n   (rst_n),
                    .sel_next(second_phase_next[LOG2L-2]),
                    .in_low  ({high_out_high[0+:C], high_out_low[0+:C]}),
                    .in_high ({high_out_high[C+:C], high_out_low[C+:C]}),
                    .out_low (low_out_low),
                    .out_high(low_out_high)
                );

                assign swapped = {
                    low_out_high[C+:C], low_out_low[C+:C], low_out_high[0+:C], low_out_low[0+:C]
                };
            end

            // STEP 1 BUTTERFLIES
            wire [4*C-1:0] step1;

            brq_fft_bf #(
                .ROT(ROT_NONE)
            ) u_step1_even (
                .clk (clk),
                .a   (swapped[0+:C]),
                .b   (swapped[2*C+:C]),
                .sum (step1[0+:C]),
                .diff(step1[2*C+:C])
            );

            brq_fft_bf #(
                .ROT(ROT_NONE)
            ) u_step1_odd (
                .clk (clk),
                .a   (swapped[C+:C]),
                .b   (swapped[3*C+:C]),
                .sum (step1[C+:C]),
                .diff(step1[3*C+:C])
            );

            // STEP 3 BUTTERFLIES WITH -j ON THE LAST QUARTER
            wire [2*C-1:0] low_sum;
            wire [2*C-1:0] low_diff;
            wire [2*C-1:0] high_sum;
            wire [2*C-1:0] high_diff;

            brq_fft_bf #(
                .ROT   (ROT_NONE),
                .COPIES(2)
            ) u_step3_low (
                .clk (clk),
                .a   (step1[0+:C]),
                .b   (step1[C+:C]),
                .sum (low_sum),
                .diff(low_diff)
            );

            brq_fft_bf #(
                .ROT   (ROT_MINUS_J),
                .COPIES(2)
            ) u_step3_high (
                .clk (clk),
                .a   (step1[2*C+:C]),
                .b   (step1[3*C+:C]),
                .sum (high_sum),
                .diff(high_diff)
            );

            assign mul_in = {high_diff[0+:C], high_sum[0+:C], low_diff[0+:C], low_sum[0+:C]};
            assign mul_copy = {high_diff[C+:C], high_sum[C+:C], low_diff[C+:C], low_sum[C+:C]};

            assign dout = mul_out;

        end else begin : g_inverse

            // SWAPS
            wire [4*C-1:0] swapped;
            wire [2*C-1:0] low_out_low;
            wire [2*C-1:0] low_out_high;
            wire [4*C-1:0] after_low;

            brq_fft_swap #(
                .DEPTH    (FIRST_DEPTH),
                .WIDTH    (64),
                .SEL_RESET(0)
            ) u_swap_low (
                .clk     (clk),
                .rst_n   (rst_n),
                .sel_next(phase_next[$clog2(FIRST_DEPTH)]),
                .in_low  ({din[2*C+:C], din[0+:C]}),
                .in_high ({din[3*C+:C], din[C+:C]}),
                .out_low (low_out_low),
                .out_high(low_out_high)
            );

            assign after_low = {
                low_out_high[C+:C], low_out_low[C+:C], low_out_high[0+:C], low_out_low[0+:C]
            };

            if (LOG2L == 3) begin : g_one_swap
                assign swapped = after_low;
            end else begin : g_two_swaps
                wire [PHASE_W-1:0] second_phase_next = phase_next - FIRST_DEPTH[PHASE_W-1:0];
                wire [2*C-1:0] high_out_low;
                wire [2*C-1:0] high_out_high;

                brq_fft_swap #(
                    .DEPTH    (SECOND_DEPTH),
                    .WIDTH    (64),
                    .SEL_RESET(SECOND_PHASE_RESET[LOG2L-3])
                ) u_swap_high (
                    .clk     (clk),
                    .rst_n   (rst_n),
                    .sel_next(second_phase_next[LOG2L-3]),
                    .in_low  (after_low[0+:2*C]),
                    .in_high (after_low[2*C+:2*C]),
                    .out_low (high_out_low),
                    .out_high(high_out_high)
                );

                assign swapped = {high_out_high, high_out_low};
            end

            reg [4*C-1:0] swapped_reg;

            always @(posedge clk) begin
                swapped_reg <= swapped;
            end

            // The block is marked keep so that synthesis does not merge the copy.
            reg [4*C-1:0] swapped_copy_reg;

            (* keep *)
            always @(posedge clk) begin
                swapped_copy_reg <= swapped;
            end

            assign mul_in   = swapped_reg;
            assign mul_copy = swapped_copy_reg;

            // STEP 3 BUTTERFLIES
            wire [4*C-1:0] step3;

            brq_fft_bf #(
                .ROT(ROT_NONE)
            ) u_step3_low (
                .clk (clk),
                .a   (mul_out[0+:C]),
                .b   (mul_out[C+:C]),
                .sum (step3[0+:C]),
                .diff(step3[C+:C])
            );

            brq_fft_bf #(
                .ROT(ROT_NONE)
            ) u_step3_high (
                .clk (clk),
                .a   (mul_out[2*C+:C]),
                .b   (mul_out[3*C+:C]),
                .sum (step3[2*C+:C]),
                .diff(step3[3*C+:C])
            );

            // STEP 1 BUTTERFLIES WITH +j ON THE LAST QUARTER
            brq_fft_bf #(
                .ROT(ROT_NONE)
            ) u_step1_even (
                .clk (clk),
                .a   (step3[0+:C]),
                .b   (step3[2*C+:C]),
                .sum (dout[0+:C]),
                .diff(dout[2*C+:C])
            );

            brq_fft_bf #(
                .ROT(ROT_PLUS_J)
            ) u_step1_odd (
                .clk (clk),
                .a   (step3[C+:C]),
                .b   (step3[3*C+:C]),
                .sum (dout[C+:C]),
                .diff(dout[3*C+:C])
            );

        end
    endgenerate

    // TWIDDLES
    // Quarter q sits in lane q and takes factor j1 mq with mq = 0, 2, 1, 3. Lane 0 only
    // waits for the multiplier latency.
    reg [C-1:0] lane0_delay_reg[0:2];

    always @(posedge clk) begin
        lane0_delay_reg[0] <= mul_in[0+:C];
        lane0_delay_reg[1] <= lane0_delay_reg[0];
        lane0_delay_reg[2] <= lane0_delay_reg[1];
    end

    assign mul_out[0+:C] = lane0_delay_reg[2];

    // Lane 0 is not multiplied, so its copy has no reader and synthesis drops it.
    wire unused_lane0_copy = ^mul_copy[0+:C];

    // The 512-entry tables take a copy per nibble, the smaller ones a copy per byte.
    localparam ROM_COPIES = LOG2L == 11 ? 8 : 4;
    localparam COPY_W = 32 / ROM_COPIES;
    localparam LINES_W = 24;

    // one-hot groups of index bits 8:6, 5:3 and 2:0
    function [LINES_W-1:0] index_lines;
        input [INDEX_W-1:0] index;
        reg [8:0] wide;
        integer position;
        begin
            wide = 9'd0;
            for (position = 0; position < INDEX_W; position = position + 1) begin
                wide[position] = index[position];
            end
            index_lines = {8'd1 << wide[8:6], 8'd1 << wide[5:3], 8'd1 << wide[2:0]};
        end
    endfunction

    genvar lane;
    genvar copy;
    for (lane = 1; lane < 4; lane = lane + 1) begin : g_twiddle
        localparam MQ = lane == 1 ? 2 : lane == 2 ? 1 : 3;

        // The table is read into registers of its own a cycle ahead of the twiddle registers,
        // from the index of the phase two cycles ahead, taken as the next phase plus one. That
        // is wrong only in the cycle after a start that breaks the count of the phase, and
        // there only for data that entered before the start. The index is held as decoded
        // lines, because a table does not follow an index decode in one cycle with margin.
        // Each byte or nibble of the table output has its own copy of the lines and of the
        // table, so that no line register drives all 32 bits. The line block is marked keep
        // so that synthesis does not merge the copies.
        reg  [ROM_COPIES*LINES_W-1:0] rom_lines_reg;
        wire [ROM_COPIES*LINES_W-1:0] rom_lines = rom_lines_reg;
        wire [                  31:0] rom_word;  // {w_im, w_re}

        // The decoded lines are kept as a net so that the reset gates them last. Otherwise
        // synthesis can fold the reset into the index arithmetic, which puts the late rst_n
        // input at the head of the decode.
        (* keep *)
        wire [           LINES_W-1:0] lines_next = index_lines(rom_index_next);

        (* keep *)
        always @(posedge clk) begin
            if (!rst_n) begin
                rom_lines_reg <= {ROM_COPIES{index_lines(ROM_INDEX_RESET)}};
            end else begin
                rom_lines_reg <= {ROM_COPIES{lines_next}};
            end
        end

        for (copy = 0; copy < ROM_COPIES; copy = copy + 1) begin : g_rom
            wire [23:0] lines = rom_lines[copy*LINES_W+:LINES_W];
            wire [15:0] copy_re;
            wire [15:0] copy_im;
            wire [31:0] copy_word = {copy_im, copy_re};

            brq_fft_twiddle #(
                .LOG2L(LOG2L),
                .MQ   (MQ)
            ) u_rom (
                .low_lines (lines[7:0]),
                .mid_lines (lines[15:8]),
                .high_lines(lines[23:16]),
                .w_re      (copy_re),
                .w_im      (copy_im)
            );

            assign rom_word[COPY_W*copy+:COPY_W] = copy_word[COPY_W*copy+:COPY_W];

            wire [31:0] own_bits = {{(32 - COPY_W) {1'b0}}, {COPY_W{1'b1}}} << (COPY_W * copy);
            wire unused_word = ^(copy_word & ~own_bits);
        end

        wire [15:0] rom_re = rom_word[15:0];
        wire [15:0] rom_im = rom_word[31:16];
        reg  [15:0] rom_re_reg;
        reg  [15:0] rom_im_reg;
        reg         unity_reg;
        reg  [ 8:0] w_re_high_reg;
        reg  [ 7:0] w_re_low_reg;
        reg  [ 8:0] w_im_high_reg;
        reg  [ 7:0] w_im_low_reg;
        reg  [50:0] w_re_copies_reg;
        reg  [50:0] w_im_copies_reg;

        always @(posedge clk) begin
            rom_re_reg <= rom_re;
            rom_im_reg <= rom_im;
            unity_reg  <= rom_lines[0] & rom_lines[8] & rom_lines[16];
        end

        // m = 0 bypasses the rounding multiply, which a factor of 2^15 reproduces exactly. The
        // imaginary part needs no bypass, because every table holds zero there.
        wire [16:0] w_re = unity_reg ? 17'h08000 : {rom_re_reg[15], rom_re_reg};
        wire [16:0] w_im = {rom_im_reg[15], rom_im_reg};

        // A small table has few distinct values, and synthesis would otherwise merge the equal
        // bits of a factor into one register with a fan-out of 30 into the low products. The
        // block is marked keep to avoid that.
        (* keep *)
        always @(posedge clk) begin
            {w_re_high_reg, w_re_low_reg} <= w_re;
            {w_im_high_reg, w_im_low_reg} <= w_im;
        end

        // Each factor feeds four 8x5 products, and copies serve three of them, so that no
        // register drives more than one product. The block is marked keep so that synthesis
        // does not merge the copies again.
        (* keep *)
        always @(posedge clk) begin
            w_re_copies_reg <= {3{w_re}};
            w_im_copies_reg <= {3{w_im}};
        end

        brq_fft_cmul #(
            .CONJ(INVERSE)
        ) u_cmul (
            .clk        (clk),
            .z          (mul_in[C*lane+:C]),
            .z_copy     (mul_copy[C*lane+:C]),
            .w_re_high  (w_re_high_reg),
            .w_re_low   (w_re_low_reg),
            .w_im_high  (w_im_high_reg),
            .w_im_low   (w_im_low_reg),
            .w_re_copies(w_re_copies_reg),
            .w_im_copies(w_im_copies_reg),
            .y          (mul_out[C*lane+:C])
        );
    end

endmodule

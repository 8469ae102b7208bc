// Three-point vertex offset floor((64 (c - a) + den) / (2 den)) with a pipelined divider.
`include "brq_defs.vh"

module brq_det_div #(
    parameter TAG_W = 4
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_valid,
    input  wire [     TAG_W-1:0] s_tag,
    input  wire [`BRQ_ACC_W-1:0] s_low,    // a, below the vertex value
    input  wire [`BRQ_ACC_W-1:0] s_mid,    // b
    input  wire [`BRQ_ACC_W-1:0] s_high,   // c, at most b
    output wire                  m_valid,
    output wire [     TAG_W-1:0] m_tag,
    output wire [           6:0] m_frac    // signed, -32 to 32
);

    // With x = b - a > 0 and y = b - c >= 0 the result is floor((129 x + y) / (2 (x + y))) - 32,
    // whose quotient lies in 0 to 64, so seven restoring steps suffice. Each step spends two
    // stages on a 32-bit compare. The first subtracts both halves, the upper one for either
    // borrow of the lower, and the second picks the upper difference by that borrow.
    localparam ACC_W = `BRQ_ACC_W;
    localparam HALF_W = ACC_W / 2;
    localparam BITS = 7;

    genvar step;

    // DIFFERENCES, LOW HALVES
    wire [  HALF_W:0] x_low = {1'b0, s_mid[HALF_W-1:0]} - {1'b0, s_low[HALF_W-1:0]};
    wire [  HALF_W:0] y_low = {1'b0, s_mid[HALF_W-1:0]} - {1'b0, s_high[HALF_W-1:0]};

    reg               d1_valid_reg;
    reg  [ TAG_W-1:0] d1_tag_reg;
    reg  [HALF_W-1:0] d1_x_low_reg;
    reg  [HALF_W-1:0] d1_y_low_reg;
    reg               d1_x_borrow_reg;
    reg               d1_y_borrow_reg;
    reg  [HALF_W-1:0] d1_mid_reg;
    reg  [HALF_W-1:0] d1_low_reg;
    reg  [HALF_W-1:0] d1_high_reg;

    always @(posedge clk) begin
        d1_tag_reg      <= s_tag;
        d1_x_low_reg    <= x_low[HALF_W-1:0];
        d1_y_low_reg    <= y_low[HALF_W-1:0];
        d1_x_borrow_reg <= x_low[HALF_W];
        d1_y_borrow_reg <= y_low[HALF_W];
        d1_mid_reg      <= s_mid[ACC_W-1:HALF_W];
        d1_low_reg      <= s_low[ACC_W-1:HALF_W];
        d1_high_reg     <= s_high[ACC_W-1:HALF_W];
    end

    // DIFFERENCES, HIGH HALVES
    wire [HALF_W-1:0] x_high = d1_mid_reg - d1_low_reg - {{(HALF_W - 1) {1'b0}}, d1_x_borrow_reg};
    wire [HALF_W-1:0] y_high = d1_mid_reg - d1_high_reg - {{(HALF_W - 1) {1'b0}}, d1_y_borrow_reg};

    reg               d2_valid_reg;
    reg  [ TAG_W-1:0] d2_tag_reg;
    reg  [ ACC_W-1:0] d2_x_reg;
    reg  [ ACC_W-1:0] d2_y_reg;

    always @(posedge clk) begin
        d2_tag_reg <= d1_tag_reg;
        d2_x_reg   <= {x_high, d1_x_low_reg};
        d2_y_reg   <= {y_high, d1_y_low_reg};
    end

    // DENOMINATOR x + y, LOW 13 BITS
    wire [     13:0] den_low = {1'b0, d2_x_reg[12:0]} + {1'b0, d2_y_reg[12:0]};

    reg              d3_valid_reg;
    reg  [TAG_W-1:0] d3_tag_reg;
    reg  [ACC_W-1:0] d3_x_reg;
    reg  [     10:0] d3_y_high_reg;
    reg  [     12:0] d3_den_low_reg;
    reg              d3_carry_reg;

    always @(posedge clk) begin
        d3_tag_reg     <= d2_tag_reg;
        d3_x_reg       <= d2_x_reg;
        d3_y_high_reg  <= d2_y_reg[23:13];
        d3_den_low_reg <= den_low[12:0];
        d3_carry_reg   <= den_low[13];
    end

    // DENOMINATOR, HIGH BITS
    wire [11:0] den_high = {1'b0, d3_x_reg[23:13]} + {1'b0, d3_y_high_reg} + {11'd0, d3_carry_reg};

    reg d4_valid_reg;
    reg [TAG_W-1:0] d4_tag_reg;
    reg [ACC_W-1:0] d4_x_reg;
    reg [24:0] d4_den_reg;

    always @(posedge clk) begin
        d4_tag_reg <= d3_tag_reg;
        d4_x_reg   <= d3_x_reg;
        d4_den_reg <= {den_high, d3_den_low_reg};
    end

    // NUMERATOR 128 x + den, LOW HALF
    wire [     31:0] x_scaled = {1'b0, d4_x_reg, 7'd0};
    wire [     16:0] num_low = {1'b0, x_scaled[15:0]} + {1'b0, d4_den_reg[15:0]};

    reg              d5_valid_reg;
    reg  [TAG_W-1:0] d5_tag_reg;
    reg  [     15:0] d5_x_high_reg;
    reg  [     15:0] d5_num_low_reg;
    reg              d5_carry_reg;
    reg  [     24:0] d5_den_reg;

    always @(posedge clk) begin
        d5_tag_reg     <= d4_tag_reg;
        d5_x_high_reg  <= x_scaled[31:16];
        d5_num_low_reg <= num_low[15:0];
        d5_carry_reg   <= num_low[16];
        d5_den_reg     <= d4_den_reg;
    end

    // NUMERATOR, HIGH HALF
    wire [     15:0] num_high = d5_x_high_reg + {7'd0, d5_den_reg[24:16]} + {15'd0, d5_carry_reg};

    reg              d6_valid_reg;
    reg  [TAG_W-1:0] d6_tag_reg;
    reg  [     31:0] d6_rem_reg;
    reg  [     25:0] d6_div_reg;

    always @(posedge clk) begin
        d6_tag_reg <= d5_tag_reg;
        d6_rem_reg <= {num_high, d5_num_low_reg};
        d6_div_reg <= {d5_den_reg, 1'b0};
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            d1_valid_reg <= 1'b0;
            d2_valid_reg <= 1'b0;
            d3_valid_reg <= 1'b0;
            d4_valid_reg <= 1'b0;
            d5_valid_reg <= 1'b0;
            d6_valid_reg <= 1'b0;
        end else begin
            d1_valid_reg <= s_valid;
            d2_valid_reg <= d1_valid_reg;
            d3_valid_reg <= d2_valid_reg;
            d4_valid_reg <= d3_valid_reg;
            d5_valid_reg <= d4_valid_reg;
            d6_valid_reg <= d5_valid_reg;
        end
    end

    // RESTORING STEPS
    wire [BITS:0] step_valid;
    wire [(BITS+1)*TAG_W-1:0] step_tag;
    wire [(BITS+1)*BITS-1:0] step_quot;
    wire [(BITS+1)*32-1:0] step_rem;
    wire [(BITS+1)*26-1:0] step_div;

    // The remainder and divisor after the last step are not needed.
    wire unused_last = ^{step_rem[BITS*32+:32], step_div[BITS*26+:26]};

    assign step_valid[0] = d6_valid_reg;
    assign step_tag[0+:TAG_W] = d6_tag_reg;
    assign step_rem[0+:32] = d6_rem_reg;
    assign step_div[0+:26] = d6_div_reg;
    assign step_quot[0+:BITS] = {BITS{1'b0}};

    generate
        for (step = 0; step < BITS; step = step + 1) begin : g_step
            localparam SHIFT = BITS - 1 - step;

            wire [     31:0] rem_in = step_rem[step*32+:32];
            wire [     31:0] shifted = {6'd0, step_div[step*26+:26]} << SHIFT;
            wire [     16:0] diff_low = {1'b0, rem_in[15:0]} - {1'b0, shifted[15:0]};
            wire [     16:0] diff_high_plain = {1'b0, rem_in[31:16]} - {1'b0, shifted[31:16]};
            wire [     16:0] diff_high_borrow = {1'b0, rem_in[31:16]} + {1'b1, ~shifted[31:16]};

            // Both halves, with the borrow of the low half held for the select.
            reg              low_valid_reg;
            reg  [TAG_W-1:0] low_tag_reg;
            reg  [     31:0] low_rem_reg;
            reg  [     25:0] low_div_reg;
            reg  [ BITS-1:0] low_quot_reg;
            reg  [     15:0] low_diff_reg;
            reg              low_borrow_reg;
            reg  [     16:0] low_high_plain_reg;
            reg  [     16:0] low_high_borrow_reg;

            always @(posedge clk) begin
                low_tag_reg    <= step_tag[step*TAG_W+:TAG_W];
                low_rem_reg    <= rem_in;
                low_div_reg    <= step_div[step*26+:26];
                low_quot_reg   <= step_quot[step*BITS+:BITS];
                low_diff_reg   <= diff_low[15:0];
                low_borrow_reg <= diff_low[16];
                low_high_plain_reg <= diff_high_plain;
                low_high_borrow_reg <= diff_high_borrow;
            end

            wire [16:0] diff_high = low_borrow_reg ? low_high_borrow_reg : low_high_plain_reg;
            wire fits = !diff_high[16];

            reg high_valid_reg;
            reg [TAG_W-1:0] high_tag_reg;
            reg [31:0] high_rem_reg;
            reg [25:0] high_div_reg;
            reg [BITS-1:0] high_quot_reg;

            always @(posedge clk) begin
                high_tag_reg  <= low_tag_reg;
                high_rem_reg  <= fits ? {diff_high[15:0], low_diff_reg} : low_rem_reg;
                high_div_reg  <= low_div_reg;
                high_quot_reg <= low_quot_reg | ({{(BITS - 1) {1'b0}}, fits} << SHIFT);
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    low_valid_reg  <= 1'b0;
                    high_valid_reg <= 1'b0;
                end else begin
                    low_valid_reg  <= step_valid[step];
                    high_valid_reg <= low_valid_reg;
                end
            end

            assign step_valid[step+1] = high_valid_reg;
            assign step_tag[(step+1)*TAG_W+:TAG_W] = high_tag_reg;
            assign step_rem[(step+1)*32+:32] = high_rem_reg;
            assign step_div[(step+1)*26+:26] = high_div_reg;
            assign step_quot[(step+1)*BITS+:BITS] = high_quot_reg;
        end
    endgenerate

    // OFFSET
    reg             out_valid_reg;
    reg [TAG_W-1:0] out_tag_reg;
    reg [      6:0] out_frac_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
        end else begin
            out_valid_reg <= step_valid[BITS];
        end
    end

    always @(posedge clk) begin
        out_tag_reg  <= step_tag[BITS*TAG_W+:TAG_W];
        out_frac_reg <= step_quot[BITS*BITS+:BITS] - 7'd32;
    end

    assign m_valid = out_valid_reg;
    assign m_tag   = out_tag_reg;
    assign m_frac  = out_frac_reg;

endmodule

// Twiddle multiply ((z w + 2^14) >> 15 per component) in three stages
module brq_fft_cmul #(
    parameter CONJ = 0  // 1 multiplies by conj(w)
) (
    input  wire        clk,
    input  wire [31:0] z,            // {Q, I}
    input  wire [31:0] z_copy,       // z again, for z_re w_im and z_im w_re
    input  wire [ 8:0] w_re_high,    // signed, w_re[15:8], or 128 for the unit factor
    input  wire [ 7:0] w_re_low,
    input  wire [ 8:0] w_im_high,
    input  wire [ 7:0] w_im_low,
    input  wire [50:0] w_re_copies,  // w_re again, for z_re high, z_im low and z_im high
    input  wire [50:0] w_im_copies,  // w_im again, for z_im high, z_re low and z_re high
    output wire [31:0] y
);

    localparam SUM_W = 33;
    localparam HIGH_W = SUM_W - 16;
    localparam [SUM_W-1:0] ROUND = 33'd16384;

    // STAGE 1: SLICED PRODUCTS
    // The 17-bit factor {high, low} is cut into a signed top nibble of 5 bits and three
    // unsigned nibbles, and z into an unsigned low byte and a signed high byte, so a product
    // is 8x5 at most and no carry runs past 14 bits. The unit factor arrives as high 128, low
    // 0, which gives z exactly. Each byte of each product takes the factor from registers of
    // its own, so that no factor bit drives more than one 8x5 product, and the imaginary
    // part takes z from a copy, so that no bit of z drives more than four.
    wire signed [ 8:0] z_re_low = {1'b0, z[7:0]};
    wire signed [ 7:0] z_re_high = z[15:8];
    wire signed [ 8:0] z_im_low = {1'b0, z[23:16]};
    wire signed [ 7:0] z_im_high = z[31:24];
    wire signed [ 8:0] copy_re_low = {1'b0, z_copy[7:0]};
    wire signed [ 7:0] copy_re_high = z_copy[15:8];
    wire signed [ 8:0] copy_im_low = {1'b0, z_copy[23:16]};
    wire signed [ 7:0] copy_im_high = z_copy[31:24];
    wire        [16:0] w_re = {w_re_high, w_re_low};
    wire        [16:0] w_im = {w_im_high, w_im_low};

    // slice s of a factor, signed; slice 3 is the top one
    function signed [4:0] slice;
        input [16:0] factor;
        input integer position;
        begin
            if (position == 3) begin
                slice = factor[16:12];
            end else begin
                slice = {1'b0, factor[4*position+:4]};
            end
        end
    endfunction

    localparam NEG_IM_RE = CONJ ? 0 : 1;  // sign of z_im w_im in the real part
    localparam NEG_RE_IM = CONJ ? 1 : 0;  // sign of z_re w_im in the imaginary part

    // Both products of a part that have the same weight are joined here, which halves the
    // terms of the next stage. Part 2 s + b joins slice s and byte b of z, worth 2^(4 s + 8 b).
    reg signed [13:0] re_part_reg[0:7];
    reg signed [13:0] im_part_reg[0:7];

    genvar part;
    generate
        for (part = 0; part < 4; part = part + 1) begin : g_slice
            wire signed [13:0] rr_low = z_re_low * slice(w_re, part);
            wire signed [13:0] rr_high = z_re_high * slice(w_re_copies[0+:17], part);
            wire signed [13:0] ii_low = z_im_low * slice(w_im, part);
            wire signed [13:0] ii_high = z_im_high * slice(w_im_copies[0+:17], part);
            wire signed [13:0] ri_low = copy_re_low * slice(w_im_copies[17+:17], part);
            wire signed [13:0] ri_high = copy_re_high * slice(w_im_copies[34+:17], part);
            wire signed [13:0] ir_low = copy_im_low * slice(w_re_copies[17+:17], part);
            wire signed [13:0] ir_high = copy_im_high * slice(w_re_copies[34+:17], part);

            always @(posedge clk) begin
                re_part_reg[2*part]   <= NEG_IM_RE ? rr_low - ii_low : rr_low + ii_low;
                re_part_reg[2*part+1] <= NEG_IM_RE ? rr_high - ii_high : rr_high + ii_high;
                im_part_reg[2*part]   <= NEG_RE_IM ? ir_low - ri_low : ir_low + ri_low;
                im_part_reg[2*part+1] <= NEG_RE_IM ? ir_high - ri_high : ir_high + ri_high;
            end
        end
    endgenerate

    // TERMS
    // A part p enters as p with its sign bit flipped, which is p + 2^13, so no term needs sign
    // bits, and the constant takes the 2^13 of every term back. Bits past the sum are dropped,
    // which the sum, taken modulo 2^33, allows.
    localparam TERMS = 8;

    function integer term_shift;
        input integer entry;
        begin
            term_shift = 4 * (entry >> 1) + 8 * (entry & 1);
        end
    endfunction

    function [SUM_W-1:0] term;
        input [13:0] value;
        input integer entry;
        begin
            term = {{(SUM_W - 14) {1'b0}}, value ^ 14'h2000} << term_shift(entry);
        end
    endfunction

    // what the first count terms add beyond their value
    function [SUM_W-1:0] term_offset;
        input integer count;
        integer entry;
        begin
            term_offset = {SUM_W{1'b0}};
            for (entry = 0; entry < count; entry = entry + 1) begin
                term_offset = term_offset + (33'h2000 << term_shift(entry));
            end
        end
    endfunction

    localparam [SUM_W-1:0] PART_CONST = ROUND - term_offset(TERMS);

    reg [TERMS*SUM_W-1:0] re_terms;
    reg [TERMS*SUM_W-1:0] im_terms;
    integer index;

    always @(*) begin
        for (index = 0; index < TERMS; index = index + 1) begin
            re_terms[SUM_W*index+:SUM_W] = term(re_part_reg[index], index);
            im_terms[SUM_W*index+:SUM_W] = term(im_part_reg[index], index);
        end
    end

    // STAGE 2: LOW HALF AND HIGH CARRY-SAVE
    // The low halves of the terms and the constant stay below 9 * 2^16, so four carry bits
    // hold their sum.
    function [19:0] low_sum;
        input [TERMS*SUM_W-1:0] terms;
        input [15:0] constant;
        integer count;
        begin
            low_sum = {4'd0, constant};
            for (count = 0; count < TERMS; count = count + 1) begin
                low_sum = low_sum + {4'd0, terms[SUM_W*count+:16]};
            end
        end
    endfunction

    // 3:2 compressor on the high halves
    function [2*HIGH_W-1:0] csa;
        input [HIGH_W-1:0] a;
        input [HIGH_W-1:0] b;
        input [HIGH_W-1:0] c;
        reg [HIGH_W-1:0] carry;
        begin
            carry = ((a & b) | (a & c) | (b & c)) << 1;
            csa   = {carry, a ^ b ^ c};
        end
    endfunction

    // The high halves of the terms and of the constant are taken three at a time, oldest
    // first, and each sum and carry join the end of the queue until two words are left.
    localparam WORDS = 3 * TERMS - 1;  // the constant and one sum and carry per compressor

    function [2*HIGH_W-1:0] compress;
        input [TERMS*SUM_W-1:0] terms;
        input [HIGH_W-1:0] constant;
        reg [HIGH_W-1:0] queue[0:WORDS-1];
        reg [2*HIGH_W-1:0] pair;
        integer head;
        integer tail;
        begin
            for (tail = 0; tail < TERMS; tail = tail + 1) begin
                queue[tail] = terms[SUM_W*tail+16+:HIGH_W];
            end
            queue[TERMS] = constant;
            head = 0;
            for (tail = TERMS + 1; tail < WORDS; tail = tail + 2) begin
                pair          = csa(queue[head], queue[head+1], queue[head+2]);
                queue[tail]   = pair[HIGH_W-1:0];
                queue[tail+1] = pair[2*HIGH_W-1:HIGH_W];
                head          = head + 3;
            end
            compress = {queue[WORDS-1], queue[WORDS-2]};
        end
    endfunction

    wire [        19:0] re_low_sum = low_sum(re_terms, PART_CONST[15:0]);
    wire [        19:0] im_low_sum = low_sum(im_terms, PART_CONST[15:0]);

    reg  [         3:0] re_carry_reg;
    reg                 re_bit15_reg;
    reg  [2*HIGH_W-1:0] re_save_reg;
    reg  [         3:0] im_carry_reg;
    reg                 im_bit15_reg;
    reg  [2*HIGH_W-1:0] im_save_reg;

    always @(posedge clk) begin
        re_carry_reg <= re_low_sum[19:16];
        re_bit15_reg <= re_low_sum[15];
        re_save_reg  <= compress(re_terms, PART_CONST[SUM_W-1:16]);
        im_carry_reg <= im_low_sum[19:16];
        im_bit15_reg <= im_low_sum[15];
        im_save_reg  <= compress(im_terms, PART_CONST[SUM_W-1:16]);
    end

    // STAGE 3: HIGH HALF
    // The high half is the carry-save pair plus the low carry. Bits 32 to 30 of the sum
    // stay equal on every in-range input.
    wire [HIGH_W-1:0] re_high_sum = re_save_reg[HIGH_W-1:0] + re_save_reg[2*HIGH_W-1:HIGH_W] +
        {{(HIGH_W - 4) {1'b0}}, re_carry_reg};
    wire [HIGH_W-1:0] im_high_sum = im_save_reg[HIGH_W-1:0] + im_save_reg[2*HIGH_W-1:HIGH_W] +
        {{(HIGH_W - 4) {1'b0}}, im_carry_reg};

    reg [31:0] y_reg;

    always @(posedge clk) begin
        y_reg <= {im_high_sum[14:0], im_bit15_reg, re_high_sum[14:0], re_bit15_reg};
    end

    assign y = y_reg;

    // Bits below 15 only carry, and the top bits are read by the bound checker alone.
    wire unused_sum_bits = ^{re_low_sum[14:0], im_low_sum[14:0], re_high_sum[16:15],
                             im_high_sum[16:15]};

endmodule

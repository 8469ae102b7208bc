// Twiddle multiply ((z w + 2^14) >> 15 per component) in three stages
module brq_fft_cmul #(
    parameter CONJ = 0  // 1 multiplies by conj(w)
) (
    input  wire        clk,
    input  wire [31:0] z,          // {Q, I}
    input  wire [ 8:0] w_re_high,  // signed, w_re[15:8], or 128 for the unit factor
    input  wire [ 7:0] w_re_low,
    input  wire [ 8:0] w_im_high,
    input  wire [ 7:0] w_im_low,
    output wire [31:0] y
);

    localparam SUM_W = 33;
    localparam HIGH_W = SUM_W - 16;
    localparam [SUM_W-1:0] ROUND = 33'd16384;

    // STAGE 1: SLICED PRODUCTS
    // The 17-bit factor {high, low} is cut into a signed top nibble of 5 bits and three
    // unsigned nibbles, so a stage holds a 16x5 product at most. The unit factor arrives as
    // high 128, low 0, which gives z exactly.
    wire signed [15:0] z_re = z[15:0];
    wire signed [15:0] z_im = z[31:16];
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

    reg signed [20:0] rr_reg[0:3];  // z_re w_re, by slice
    reg signed [20:0] ii_reg[0:3];  // z_im w_im
    reg signed [20:0] ri_reg[0:3];  // z_re w_im
    reg signed [20:0] ir_reg[0:3];  // z_im w_re
    integer           index;

    always @(posedge clk) begin
        for (index = 0; index < 4; index = index + 1) begin
            rr_reg[index] <= z_re * slice(w_re, index);
            ii_reg[index] <= z_im * slice(w_im, index);
            ri_reg[index] <= z_re * slice(w_im, index);
            ir_reg[index] <= z_im * slice(w_re, index);
        end
    end

    // TERMS
    // A subtracted term enters inverted, and its +1 joins the rounding constant.
    function [SUM_W-1:0] term;
        input [20:0] product;
        input integer shift;
        input integer negate;
        reg [SUM_W-1:0] extended;
        begin
            extended = {{(SUM_W - 21) {product[20]}}, product} << shift;
            term = (negate != 0) ? ~extended : extended;
        end
    endfunction

    localparam NEG_IM_RE = CONJ ? 0 : 1;  // sign of z_im w_im in the real part
    localparam NEG_RE_IM = CONJ ? 1 : 0;  // sign of z_re w_im in the imaginary part
    localparam [SUM_W-1:0] RE_CONST = ROUND + 4 * NEG_IM_RE;
    localparam [SUM_W-1:0] IM_CONST = ROUND + 4 * NEG_RE_IM;

    reg [SUM_W-1:0] re_term[0:7];
    reg [SUM_W-1:0] im_term[0:7];

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            re_term[index]   = term(rr_reg[index], 4 * index, 0);
            re_term[index+4] = term(ii_reg[index], 4 * index, NEG_IM_RE);
            im_term[index]   = term(ir_reg[index], 4 * index, 0);
            im_term[index+4] = term(ri_reg[index], 4 * index, NEG_RE_IM);
        end
    end

    // STAGE 2: LOW HALF AND HIGH CARRY-SAVE
    function [19:0] low_sum;
        input [8*SUM_W-1:0] terms;
        input [15:0] constant;
        integer count;
        begin
            low_sum = {4'd0, constant};
            for (count = 0; count < 8; count = count + 1) begin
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

    // eight high halves to two in four levels
    function [2*HIGH_W-1:0] compress;
        input [8*SUM_W-1:0] terms;
        reg [HIGH_W-1:0] t[0:7];
        reg [2*HIGH_W-1:0] l1a;
        reg [2*HIGH_W-1:0] l1b;
        reg [2*HIGH_W-1:0] l2a;
        reg [2*HIGH_W-1:0] l2b;
        reg [2*HIGH_W-1:0] l3;
        integer count;
        begin
            for (count = 0; count < 8; count = count + 1) begin
                t[count] = terms[SUM_W*count+16+:HIGH_W];
            end
            l1a      = csa(t[0], t[1], t[2]);
            l1b      = csa(t[3], t[4], t[5]);
            l2a      = csa(l1a[HIGH_W-1:0], l1a[2*HIGH_W-1:HIGH_W], l1b[HIGH_W-1:0]);
            l2b      = csa(l1b[2*HIGH_W-1:HIGH_W], t[6], t[7]);
            l3       = csa(l2a[HIGH_W-1:0], l2a[2*HIGH_W-1:HIGH_W], l2b[HIGH_W-1:0]);
            compress = csa(l3[HIGH_W-1:0], l3[2*HIGH_W-1:HIGH_W], l2b[2*HIGH_W-1:HIGH_W]);
        end
    endfunction

    reg [8*SUM_W-1:0] re_terms;
    reg [8*SUM_W-1:0] im_terms;

    always @(*) begin
        for (index = 0; index < 8; index = index + 1) begin
            re_terms[SUM_W*index+:SUM_W] = re_term[index];
            im_terms[SUM_W*index+:SUM_W] = im_term[index];
        end
    end

    wire [        19:0] re_low_sum = low_sum(re_terms, RE_CONST[15:0]);
    wire [        19:0] im_low_sum = low_sum(im_terms, IM_CONST[15:0]);

    reg  [         3:0] re_carry_reg;
    reg                 re_bit15_reg;
    reg  [2*HIGH_W-1:0] re_save_reg;
    reg  [         3:0] im_carry_reg;
    reg                 im_bit15_reg;
    reg  [2*HIGH_W-1:0] im_save_reg;

    always @(posedge clk) begin
        re_carry_reg <= re_low_sum[19:16];
        re_bit15_reg <= re_low_sum[15];
        re_save_reg  <= compress(re_terms);
        im_carry_reg <= im_low_sum[19:16];
        im_bit15_reg <= im_low_sum[15];
        im_save_reg  <= compress(im_terms);
    end

    // STAGE 3: HIGH HALF
    // The constants have no bits above 15, so the high half is the carry-save pair plus
    // the low carry. Bits 32 to 30 of the sum stay equal on every in-range input.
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

// Halving radix-2 butterfly on one lane pair with an optional quarter turn of b
module brq_fft_bf #(
    parameter ROT    = 0,  // 0 none, 1 b times -j, 2 b times +j
    parameter COPIES = 1   // registers of each output, the copies above the first
) (
    input  wire                 clk,
    input  wire [         31:0] a,    // {Q, I}
    input  wire [         31:0] b,
    output wire [32*COPIES-1:0] sum,  // half(a, b)
    output wire [32*COPIES-1:0] diff  // half(a, -b)
);

    localparam ROT_NONE = 0;
    localparam ROT_MINUS_J = 1;

    // (x + y + 1) >> 1 and (x - y + 1) >> 1 on 17 bits; bit 0 of the sum is dropped
    function [15:0] half_add;
        input [15:0] x;
        input [15:0] y;
        reg [16:0] total;
        begin
            total    = {x[15], x} + {y[15], y} + 17'd1;
            half_add = total[16:1];
        end
    endfunction

    function [15:0] half_sub;
        input [15:0] x;
        input [15:0] y;
        reg [16:0] total;
        begin
            total    = {x[15], x} - {y[15], y} + 17'd1;
            half_sub = total[16:1];
        end
    endfunction

    wire [15:0] a_re = a[15:0];
    wire [15:0] a_im = a[31:16];
    wire [15:0] b_re = b[15:0];
    wire [15:0] b_im = b[31:16];

    wire [31:0] sum_next;
    wire [31:0] diff_next;

    // The quarter turn is folded into the adds: -j b = (b_im, -b_re), +j b = (-b_im, b_re).
    generate
        if (ROT == ROT_NONE) begin : g_plain
            assign sum_next  = {half_add(a_im, b_im), half_add(a_re, b_re)};
            assign diff_next = {half_sub(a_im, b_im), half_sub(a_re, b_re)};
        end else if (ROT == ROT_MINUS_J) begin : g_minus_j
            assign sum_next  = {half_sub(a_im, b_re), half_add(a_re, b_im)};
            assign diff_next = {half_add(a_im, b_re), half_sub(a_re, b_im)};
        end else begin : g_plus_j
            assign sum_next  = {half_add(a_im, b_re), half_sub(a_re, b_im)};
            assign diff_next = {half_sub(a_im, b_re), half_add(a_re, b_im)};
        end
    endgenerate

    // OUTPUT REGISTERS
    reg [32*COPIES-1:0] sum_reg;
    reg [32*COPIES-1:0] diff_reg;

    generate
        if (COPIES == 1) begin : g_single
            always @(posedge clk) begin
                sum_reg  <= sum_next;
                diff_reg <= diff_next;
            end
        end else begin : g_copies
            // The block is marked keep so that synthesis does not merge the copies.
            (* keep *)
            always @(posedge clk) begin
                sum_reg  <= {COPIES{sum_next}};
                diff_reg <= {COPIES{diff_next}};
            end
        end
    endgenerate

    assign sum  = sum_reg;
    assign diff = diff_reg;

endmodule

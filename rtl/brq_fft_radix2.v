// Radix-2 stage on element bit 0: last of the forward transform, first of the inverse
module brq_fft_radix2 #(
    parameter INVERSE = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         phase0_next,  // time bit 0 of the local phase of din in the next cycle
    input  wire [127:0] din,
    output wire [127:0] dout
);

    localparam ROT_NONE = 0;

    wire [127:0] pairs;

    generate
        if (!INVERSE) begin : g_swap
            wire [63:0] out_low;
            wire [63:0] out_high;

            // lane bit 0 takes time bit 0
            brq_fft_swap #(
                .DEPTH    (1),
                .WIDTH    (64),
                .SEL_RESET(0)
            ) u_swap (
                .clk     (clk),
                .rst_n   (rst_n),
                .sel_next(phase0_next),
                .in_low  ({din[95:64], din[31:0]}),
                .in_high ({din[127:96], din[63:32]}),
                .out_low (out_low),
                .out_high(out_high)
            );

            assign pairs = {out_high[63:32], out_low[63:32], out_high[31:0], out_low[31:0]};
        end else begin : g_direct
            assign pairs = din;

            wire unused_inputs = rst_n ^ phase0_next;
        end
    endgenerate

    brq_fft_bf #(
        .ROT(ROT_NONE)
    ) u_bf_low (
        .clk (clk),
        .a   (pairs[31:0]),
        .b   (pairs[63:32]),
        .sum (dout[31:0]),
        .diff(dout[63:32])
    );

    brq_fft_bf #(
        .ROT(ROT_NONE)
    ) u_bf_high (
        .clk (clk),
        .a   (pairs[95:64]),
        .b   (pairs[127:96]),
        .sum (dout[95:64]),
        .diff(dout[127:96])
    );

endmodule

// Delay commutator that exchanges one lane bit with time bit log2(DEPTH)
module brq_fft_swap #(
    parameter DEPTH = 1,
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sel,      // exchanged time bit of the input phase
    input  wire [WIDTH-1:0] in_low,   // lanes with the exchanged lane bit at 0
    input  wire [WIDTH-1:0] in_high,
    output wire [WIDTH-1:0] out_low,
    output wire [WIDTH-1:0] out_high
);

    wire [WIDTH-1:0] high_delayed;
    wire [WIDTH-1:0] crossed;

    brq_fft_delay #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_in_delay (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (in_high),
        .dout (high_delayed)
    );

    assign out_high = sel ? in_low : high_delayed;
    assign crossed  = sel ? high_delayed : in_low;

    brq_fft_delay #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_out_delay (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (crossed),
        .dout (out_low)
    );

endmodule

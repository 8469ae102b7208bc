// Delay commutator that exchanges one lane bit with time bit log2(DEPTH)
module brq_fft_swap #(
    parameter DEPTH     = 1,
    parameter WIDTH     = 64,
    parameter SEL_RESET = 0,
    parameter GROUP_W   = 8    // multiplexer bits per select copy
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             sel_next,  // exchanged time bit of the input phase, a cycle ahead
    input  wire [WIDTH-1:0] in_low,    // lanes with the exchanged lane bit at 0
    input  wire [WIDTH-1:0] in_high,
    output wire [WIDTH-1:0] out_low,
    output wire [WIDTH-1:0] out_high
);

    localparam GROUPS = WIDTH / GROUP_W;

    wire [ WIDTH-1:0] high_delayed;
    wire [ WIDTH-1:0] crossed;

    // SELECT COPIES
    // Every group of both multiplexers takes the select from a register of its own, so that no
    // register drives more than 2 GROUP_W multiplexer bits. The block is marked keep so that
    // synthesis does not merge the copies.
    reg  [GROUPS-1:0] sel_reg;

    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            sel_reg <= {GROUPS{SEL_RESET[0]}};
        end else begin
            sel_reg <= {GROUPS{sel_next}};
        end
    end

    brq_fft_delay #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_in_delay (
        .clk  (clk),
        .rst_n(rst_n),
        .din  (in_high),
        .dout (high_delayed)
    );

    genvar group;
    generate
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
            localparam LSB = group * GROUP_W;

            assign out_high[LSB+:GROUP_W] = sel_reg[group] ? in_low[LSB+:GROUP_W]
                                                           : high_delayed[LSB+:GROUP_W];
            assign crossed[LSB+:GROUP_W] = sel_reg[group] ? high_delayed[LSB+:GROUP_W]
                                                          : in_low[LSB+:GROUP_W];
        end
    endgenerate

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

// Fixed delay of a bus by a chain of registers.
module brq_cd_delay #(
    parameter WIDTH  = 1,
    parameter CYCLES = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

    reg [WIDTH-1:0] chain_reg[0:CYCLES-1];

    genvar stage;

    always @(posedge clk) begin
        chain_reg[0] <= in_data;
    end

    generate
        for (stage = 1; stage < CYCLES; stage = stage + 1) begin : g_chain
            always @(posedge clk) begin
                chain_reg[stage] <= chain_reg[stage-1];
            end
        end
    endgenerate

    assign out_data = chain_reg[CYCLES-1];

endmodule

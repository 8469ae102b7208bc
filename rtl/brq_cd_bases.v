// Tau bases of the active state's satellites, stepped along rho and reloaded per bearing.
`include "brq_defs.vh"

module brq_cd_bases (
    input wire clk,
    input wire rst_n,

    // ROW AND BEARING STEPS
    input wire op_step,
    input wire op_next,

    // PROJECTIONS
    input wire [    `BRQ_NSAT-1:0] set_valid,   // base and step of the current row, by satellite
    input wire [    `BRQ_NSAT-1:0] next_valid,  // base and step of the next bearing, by satellite
    input wire [`BRQ_CD_TAU_W-1:0] proj_base,
    input wire [`BRQ_CD_TAU_W-1:0] proj_step,

    // BASES, TWO CYCLES AFTER THE STEP THAT MADE THEM
    output wire [`BRQ_NSAT*`BRQ_CD_TAU_W-1:0] bases
);

    localparam NSAT = `BRQ_NSAT;
    localparam TAU_W = `BRQ_CD_TAU_W;

    genvar sat;

    // The upper half adds one cycle after the lower half, with its carry.
    reg [TAU_W-1:0] next_base_reg[0:NSAT-1];
    reg [TAU_W-1:0] next_step_reg[0:NSAT-1];
    reg [TAU_W-1:0] step_reg[0:NSAT-1];

    generate
        for (sat = 0; sat < NSAT; sat = sat + 1) begin : g_sat
            reg [15:0] low_reg;
            reg carry_reg;
            reg [15:0] high_reg;
            reg [15:0] low_late_reg;
            reg add_reg;
            reg set_reg;
            reg [15:0] set_high_reg;

            wire set_now = set_valid[sat];
            wire [TAU_W-1:0] target = set_now ? proj_base : next_base_reg[sat];

            always @(posedge clk) begin
                if (!rst_n) begin
                    add_reg <= 1'b0;
                    set_reg <= 1'b0;
                end else begin
                    add_reg <= op_step && !set_now;
                    set_reg <= set_now || op_next;
                end
            end

            always @(posedge clk) begin
                if (set_now || op_next) begin
                    low_reg       <= target[15:0];
                    carry_reg     <= 1'b0;
                    set_high_reg  <= target[31:16];
                    step_reg[sat] <= set_now ? proj_step : next_step_reg[sat];
                end else if (op_step) begin
                    {carry_reg, low_reg} <= {1'b0, low_reg} + {1'b0, step_reg[sat][15:0]};
                end
                if (next_valid[sat]) begin
                    next_base_reg[sat] <= proj_base;
                    next_step_reg[sat] <= proj_step;
                end
                low_late_reg <= low_reg;
                if (set_reg) begin
                    high_reg <= set_high_reg;
                end else if (add_reg) begin
                    high_reg <= high_reg + step_reg[sat][31:16] + {15'd0, carry_reg};
                end
            end

            assign bases[sat*TAU_W+:TAU_W] = {high_reg, low_late_reg};
        end
    endgenerate

endmodule

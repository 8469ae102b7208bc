// Reciprocal of a cell mean by restoring division, two cycles per quotient bit.
`include "brq_defs.vh"

module brq_cd_weight (
    input wire clk,
    input wire rst_n,

    // MEAN
    input wire                  in_valid,
    input wire [           3:0] in_state,
    input wire [`BRQ_SAT_W-1:0] in_sat,
    input wire [`BRQ_ACC_W-1:0] in_mean,

    // RECIPROCAL AND EXPONENT, HELD UNTIL TAKEN
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [                3:0] out_state,
    output wire [     `BRQ_SAT_W-1:0] out_sat,
    output wire [`BRQ_CD_RECIP_W-1:0] out_recip,
    output wire [ `BRQ_CD_MEXP_W-1:0] out_exp
);

    localparam ACC_W = `BRQ_ACC_W;

    localparam [2:0] IDLE = 3'd0;
    localparam [2:0] LENGTH = 3'd1;
    localparam [2:0] NORMALIZE = 3'd2;
    localparam [2:0] LOW = 3'd3;
    localparam [2:0] HIGH = 3'd4;
    localparam [2:0] DONE = 3'd5;

    integer index;

    reg [2:0] phase_reg;
    reg [3:0] state_reg;
    reg [`BRQ_SAT_W-1:0] sat_reg;
    reg [ACC_W-1:0] mean_reg;
    reg [`BRQ_CD_MEXP_W-1:0] exp_reg;
    reg [ACC_W-1:0] divisor_reg;
    reg [15:0] low_ones_reg;  // dividend bits 15:0
    reg [ACC_W-1:0] rem_reg;
    reg [12:0] diff_low_reg;
    reg [15:0] quotient_reg;
    reg [3:0] bit_reg;

    // BIT LENGTH
    reg [`BRQ_CD_MEXP_W-1:0] length;

    always @(*) begin
        length = {`BRQ_CD_MEXP_W{1'b0}};
        for (index = 0; index < ACC_W; index = index + 1) begin
            if (mean_reg[index]) begin
                length = index[`BRQ_CD_MEXP_W-1:0] + 5'd1;
            end
        end
    end

    // DIVIDEND
    // The dividend 2^39 - 2^(24-e) is the mean's numerator scaled with the divisor, so its
    // bit j is set exactly when j is at least 24 - e.
    reg  [38:0] dividend;
    wire [ 5:0] lowest_one = 6'd24 - {1'b0, exp_reg};

    always @(*) begin
        for (index = 0; index < 39; index = index + 1) begin
            dividend[index] = index[5:0] >= lowest_one;
        end
    end

    wire [24:0] trial = {rem_reg, low_ones_reg[bit_reg]};
    wire [13:0] diff_high = {1'b0, trial[24:12]} - {2'b00, divisor_reg[23:12]} -
        {13'd0, diff_low_reg[12]};
    wire unused_diff = diff_high[12];

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= IDLE;
        end else begin
            case (phase_reg)
                IDLE: begin
                    if (in_valid) begin
                        phase_reg <= LENGTH;
                    end
                end
                LENGTH: phase_reg <= NORMALIZE;
                NORMALIZE: phase_reg <= (exp_reg == 5'd0) ? DONE : LOW;
                LOW: phase_reg <= HIGH;
                HIGH: phase_reg <= (bit_reg == 4'd0) ? DONE : LOW;
                DONE: begin
                    if (out_ready) begin
                        phase_reg <= IDLE;
                    end
                end
                default: phase_reg <= IDLE;
            endcase
        end
    end

    always @(posedge clk) begin
        case (phase_reg)
            IDLE: begin
                state_reg <= in_state;
                sat_reg   <= in_sat;
                mean_reg  <= in_mean;
            end
            LENGTH: begin
                exp_reg <= length;
            end
            NORMALIZE: begin
                divisor_reg  <= mean_reg << (ACC_W[`BRQ_CD_MEXP_W-1:0] - exp_reg);
                low_ones_reg <= dividend[15:0];
                bit_reg      <= 4'd15;
                quotient_reg <= 16'd0;
            end
            default: ;
        endcase
        if (phase_reg == NORMALIZE) begin
            rem_reg <= {1'b0, dividend[38:16]};
        end else if (phase_reg == LOW) begin
            diff_low_reg <= {1'b0, trial[11:0]} - {1'b0, divisor_reg[11:0]};
        end else if (phase_reg == HIGH) begin
            if (!diff_high[13]) begin
                rem_reg <= {diff_high[11:0], diff_low_reg[11:0]};
            end else begin
                rem_reg <= trial[23:0];
            end
            quotient_reg <= {quotient_reg[14:0], !diff_high[13]};
            bit_reg <= bit_reg - 4'd1;
        end
    end

    assign out_valid = phase_reg == DONE;
    assign out_state = state_reg;
    assign out_sat   = sat_reg;
    assign out_recip = quotient_reg;
    assign out_exp   = exp_reg;

endmodule

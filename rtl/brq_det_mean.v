// Cell mean of a final pass: the sum of all 2,048 words shifted right by 11.
`include "brq_defs.vh"

module brq_det_mean (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    input  wire                       s_first,
    input  wire                       s_last,
    input  wire [`BRQ_LANE_ACC_W-1:0] s_data,
    output wire                       m_valid,  // one cycle, six cycles after s_last
    output wire [     `BRQ_ACC_W-1:0] m_mean
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam HALF_W = ACC_W / 2;

    // Each word is split into its low and high 12 bits, which are summed apart and joined once
    // at the end, so no adder is wider than 16 bits.
    wire [HALF_W-1:0] low0 = s_data[0*ACC_W+:HALF_W];
    wire [HALF_W-1:0] low1 = s_data[1*ACC_W+:HALF_W];
    wire [HALF_W-1:0] low2 = s_data[2*ACC_W+:HALF_W];
    wire [HALF_W-1:0] low3 = s_data[3*ACC_W+:HALF_W];
    wire [HALF_W-1:0] high0 = s_data[0*ACC_W+HALF_W+:HALF_W];
    wire [HALF_W-1:0] high1 = s_data[1*ACC_W+HALF_W+:HALF_W];
    wire [HALF_W-1:0] high2 = s_data[2*ACC_W+HALF_W+:HALF_W];
    wire [HALF_W-1:0] high3 = s_data[3*ACC_W+HALF_W+:HALF_W];

    // PAIR SUMS
    reg  [  HALF_W:0] low01_reg;
    reg  [  HALF_W:0] low23_reg;
    reg  [  HALF_W:0] high01_reg;
    reg  [  HALF_W:0] high23_reg;
    reg  [       1:0] first_reg;
    reg  [       2:0] last_reg;
    reg  [       1:0] valid_reg;

    always @(posedge clk) begin
        low01_reg  <= {1'b0, low0} + {1'b0, low1};
        low23_reg  <= {1'b0, low2} + {1'b0, low3};
        high01_reg <= {1'b0, high0} + {1'b0, high1};
        high23_reg <= {1'b0, high2} + {1'b0, high3};
    end

    // LANE SUMS
    reg [HALF_W+1:0] low_reg;
    reg [HALF_W+1:0] high_reg;

    always @(posedge clk) begin
        low_reg  <= {1'b0, low01_reg} + {1'b0, low23_reg};
        high_reg <= {1'b0, high01_reg} + {1'b0, high23_reg};
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 2'b00;
            first_reg <= 2'd0;
            last_reg  <= 3'd0;
        end else begin
            valid_reg <= {valid_reg[0], s_valid};
            first_reg <= {first_reg[0], s_valid && s_first};
            last_reg  <= {last_reg[1:0], s_valid && s_last};
        end
    end

    // ACCUMULATORS
    // Each holds 16 low bits and 7 high bits, the carry between them one cycle late.
    reg  [      15:0] acc_low0_reg;
    reg  [       6:0] acc_low1_reg;
    reg               carry_low_reg;
    reg  [      15:0] acc_high0_reg;
    reg  [       6:0] acc_high1_reg;
    reg               carry_high_reg;

    wire [HALF_W+1:0] low_in = valid_reg[1] ? low_reg : {(HALF_W + 2) {1'b0}};
    wire [HALF_W+1:0] high_in = valid_reg[1] ? high_reg : {(HALF_W + 2) {1'b0}};
    wire [      16:0] low_sum = {1'b0, first_reg[1] ? 16'd0 : acc_low0_reg} + {3'd0, low_in};
    wire [      16:0] high_sum = {1'b0, first_reg[1] ? 16'd0 : acc_high0_reg} + {3'd0, high_in};

    always @(posedge clk) begin
        acc_low0_reg   <= low_sum[15:0];
        carry_low_reg  <= low_sum[16];
        acc_high0_reg  <= high_sum[15:0];
        carry_high_reg <= high_sum[16];
        if (first_reg[1]) begin
            acc_low1_reg  <= 7'd0;
            acc_high1_reg <= 7'd0;
        end else begin
            acc_low1_reg  <= acc_low1_reg + {6'd0, carry_low_reg};
            acc_high1_reg <= acc_high1_reg + {6'd0, carry_high_reg};
        end
    end

    // TOTALS
    // The last word's carry is still on its way when the next pass restarts the accumulators,
    // so the totals are taken with that carry added.
    // Each total is below 2,048 times 4,095, which fits 23 bits. Only bits 22 to 11 of the low
    // total reach the mean.
    wire [11:0] total_low = {acc_low1_reg + {6'd0, carry_low_reg}, acc_low0_reg[15:11]};

    reg  [11:0] total_low_reg;
    reg  [22:0] total_high_reg;

    always @(posedge clk) begin
        if (last_reg[2]) begin
            total_low_reg  <= total_low;
            total_high_reg <= {acc_high1_reg + {6'd0, carry_high_reg}, acc_high0_reg};
        end
    end

    // JOIN
    // total = low + 4096 high and mean = total >> 11.
    wire [12:0] join_low = {1'b0, total_high_reg[11:0]} + {2'b00, total_low_reg[11:1]};

    reg  [11:0] join_low_reg;
    reg         join_carry_reg;
    reg  [10:0] join_high_reg;
    reg         join_bit_reg;
    reg  [11:0] mean_low_reg;
    reg  [10:0] mean_high_reg;
    reg         mean_bit_reg;
    reg         total_valid_reg;
    reg         join_valid_reg;
    reg         mean_valid_reg;

    always @(posedge clk) begin
        join_low_reg   <= join_low[11:0];
        join_carry_reg <= join_low[12];
        join_high_reg  <= total_high_reg[22:12];
        join_bit_reg   <= total_low_reg[0];
        mean_low_reg   <= join_low_reg;
        mean_high_reg  <= join_high_reg + {10'd0, join_carry_reg};
        mean_bit_reg   <= join_bit_reg;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            total_valid_reg <= 1'b0;
            join_valid_reg  <= 1'b0;
            mean_valid_reg  <= 1'b0;
        end else begin
            total_valid_reg <= last_reg[2];
            join_valid_reg  <= total_valid_reg;
            mean_valid_reg  <= join_valid_reg;
        end
    end

    assign m_valid = mean_valid_reg;
    assign m_mean  = {mean_high_reg, mean_low_reg, mean_bit_reg};

endmodule

// One scan lane: bank read of a row pair, interpolation and weighting of two bias candidates.
`include "brq_defs.vh"

module brq_cd_lane (
    input wire clk,
    input wire rst_n,

    // ISSUE
    input wire                      in_valid,
    input wire [               1:0] in_q,
    input wire [`BRQ_CD_BIAS_W-1:0] in_bias_first,
    input wire [`BRQ_CD_BIAS_W-1:0] in_bias_second,

    // SATELLITES OF THE LANE, ONE PER PAIR CYCLE
    input wire [                 3:0] sat_active,
    input wire [   4*`BRQ_CELL_W-1:0] sat_cell,
    input wire [ 4*`BRQ_CD_TAU_W-1:0] sat_base,    // read one cycle after the issue
    input wire [   4*`BRQ_CD_W_W-1:0] sat_weight,
    input wire [4*`BRQ_CD_MEXP_W-1:0] sat_shift,

    // BANK PORT
    output wire                     bank_rd_valid,
    output wire [  `BRQ_CELL_W-1:0] bank_rd_cell,
    output wire [ `BRQ_PHASE_W-4:0] bank_rd_row,
    input  wire [16*`BRQ_ACC_W-1:0] bank_rd_data,

    // CONTRIBUTIONS, TWENTY CYCLES AFTER THE ISSUE
    output wire [2*`BRQ_CD_CONTRIB_W-1:0] out_contrib,  // {second, first}
    output wire [               2*19-1:0] out_phase,
    output wire [       2*`BRQ_ACC_W-1:0] out_value
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam TAU_W = `BRQ_CD_TAU_W;
    localparam CELL_W = `BRQ_CELL_W;

    genvar cand;

    // ISSUE REGISTERS
    reg valid_reg;
    reg [1:0] q_reg;
    reg [`BRQ_CD_BIAS_W-1:0] bias_reg[0:1];

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 1'b0;
        end else begin
            valid_reg <= in_valid;
        end
    end

    always @(posedge clk) begin
        q_reg <= in_q;
        bias_reg[0] <= in_bias_first;
        bias_reg[1] <= in_bias_second;
    end

    // PREDICTED PHASES
    // The bias enters at bit 18, so only the upper 14 bits of the base take an add.
    wire [TAU_W-1:0] base = sat_base[q_reg*TAU_W+:TAU_W];
    wire [13:0] tau_high_first = base[31:18] + bias_reg[0][13:0];
    wire [13:0] tau_high_second = base[31:18] + bias_reg[1][13:0];

    reg [TAU_W-1:0] tau_reg[0:1];
    reg read_reg;
    reg [CELL_W-1:0] cell_reg;
    reg active_reg;
    reg [1:0] q2_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_reg <= 1'b0;
        end else begin
            read_reg <= valid_reg && sat_active[q_reg];
        end
    end

    always @(posedge clk) begin
        tau_reg[0] <= {tau_high_first, base[17:0]};
        tau_reg[1] <= {tau_high_second, base[17:0]};
        cell_reg   <= sat_cell[q_reg*CELL_W+:CELL_W];
        active_reg <= valid_reg && sat_active[q_reg];
        q2_reg     <= q_reg;
    end

    assign bank_rd_valid = read_reg;
    assign bank_rd_cell  = cell_reg;
    assign bank_rd_row   = tau_reg[0][31:24];

    // WAIT FOR THE BANK
    wire [TAU_W-1:0] tau_first_late;
    wire [TAU_W-1:0] tau_second_late;
    wire active_late;
    wire [1:0] q_late;

    brq_cd_delay #(
        .WIDTH (2 * TAU_W + 3),
        .CYCLES(3)
    ) u_bank_wait (
        .clk     (clk),
        .in_data ({tau_reg[1], tau_reg[0], active_reg, q2_reg}),
        .out_data({tau_second_late, tau_first_late, active_late, q_late})
    );

    // PHASE SELECT
    wire [3:0] offset_first = {1'b0, tau_first_late[23:21]};
    wire [3:0] offset_second = tau_second_late[24:21] - {tau_first_late[24], 3'b000};

    function [ACC_W-1:0] word_at;
        input [16*ACC_W-1:0] words;
        input [3:0] index;
        begin
            word_at = words[index*ACC_W+:ACC_W];
        end
    endfunction

    wire [TAU_W-1:0] tau_late[0:1];
    wire [3:0] offset[0:1];
    assign tau_late[0] = tau_first_late;
    assign tau_late[1] = tau_second_late;
    assign offset[0]   = offset_first;
    assign offset[1]   = offset_second;

    // Control after the select: active and pair cycle, six to twenty cycles after the issue
    reg [2:0] control_reg[6:19];

    always @(posedge clk) begin
        control_reg[6] <= {active_late, q_late};
    end

    genvar stage;
    generate
        for (stage = 7; stage <= 19; stage = stage + 1) begin : g_control
            always @(posedge clk) begin
                control_reg[stage] <= control_reg[stage-1];
            end
        end
    endgenerate

    wire active_out = control_reg[19][2];

    // SHIFT OF THE SATELLITE
    wire [`BRQ_CD_MEXP_W-1:0] shift_pick =
        sat_shift[control_reg[17][1:0]*`BRQ_CD_MEXP_W+:`BRQ_CD_MEXP_W];

    generate
        for (cand = 0; cand < 2; cand = cand + 1) begin : g_cand

            // SELECT
            reg [ACC_W-1:0] low_reg;
            reg [ACC_W-1:0] high_reg;
            reg [`BRQ_CD_INTERP_W-1:0] frac_reg;
            reg [18:0] phase_reg;

            always @(posedge clk) begin
                low_reg   <= word_at(bank_rd_data, offset[cand]);
                high_reg  <= word_at(bank_rd_data, offset[cand] + 4'd1);
                frac_reg  <= tau_late[cand][20:13];
                phase_reg <= tau_late[cand][31:13];
            end

            // DIFFERENCE
            reg [12:0] diff_low_reg;
            reg [11:0] low_high_reg;
            reg [11:0] high_high_reg;
            reg signed [12:0] diff_high_reg;
            reg [11:0] diff_low2_reg;
            reg [ACC_W-1:0] low2_reg;
            reg [ACC_W-1:0] low3_reg;
            reg [7:0] frac2_reg;

            always @(posedge clk) begin
                diff_low_reg <= {1'b0, high_reg[11:0]} - {1'b0, low_reg[11:0]};
                low_high_reg <= low_reg[23:12];
                high_high_reg <= high_reg[23:12];
                low2_reg <= low_reg;
                frac2_reg <= frac_reg;
                diff_high_reg <= $signed(
                    {1'b0, high_high_reg}
                ) - $signed(
                    {1'b0, low_high_reg}
                ) - $signed(
                    {12'd0, diff_low_reg[12]}
                );
                diff_low2_reg <= diff_low_reg[11:0];
                low3_reg <= low2_reg;
            end

            // Each product below takes the fraction from a copy of its own. The low bits of the
            // fraction are equal in both candidates, so the block is marked keep to stop
            // synthesis from merging the copies of both with each other and with the phase.
            reg [4*8-1:0] frac_copies_reg;

            (* keep *)
            always @(posedge clk) begin
                frac_copies_reg <= {4{frac2_reg}};
            end

            wire [7:0] frac_low_byte = frac_copies_reg[0+:8];
            wire [7:0] frac_low_top = frac_copies_reg[8+:8];
            wire [7:0] frac_high_byte = frac_copies_reg[16+:8];
            wire [7:0] frac_high_top = frac_copies_reg[24+:8];

            // INTERPOLATION PRODUCT
            // Both differences are split at bit 8. The low product is rounded at bit 7 as its
            // two parts are summed.
            reg [15:0] low_byte_reg;
            reg [11:0] low_top_product_reg;
            reg [15:0] high_byte_reg;
            reg signed [12:0] high_top_product_reg;
            reg [ACC_W-1:0] low4_reg;
            reg [ACC_W-1:0] low5_reg;
            reg [ACC_W-1:0] low6_reg;

            wire signed [13:0] high_top = $signed(
                {1'b0, frac_high_top}
            ) * $signed(
                diff_high_reg[12:8]
            );
            wire unused_high_top = high_top[13];

            always @(posedge clk) begin
                low_byte_reg <= frac_low_byte * diff_low2_reg[7:0];
                low_top_product_reg <= frac_low_top * diff_low2_reg[11:8];
                high_byte_reg <= frac_high_byte * diff_high_reg[7:0];
                high_top_product_reg <= high_top[12:0];
                low4_reg <= low3_reg;
            end

            reg [11:0] round_low_reg;  // bits 19:8 of the low product plus bit 7
            reg signed [20:0] prod_high2_reg;
            reg [16:0] mid_reg;
            reg [3:0] top_high_reg;
            reg [3:0] round_bits_reg;

            always @(posedge clk) begin
                round_low_reg <= {4'd0, low_byte_reg[15:8]} + low_top_product_reg +
                    {11'd0, low_byte_reg[7]};
                prod_high2_reg <= {
                    high_top_product_reg + $signed({5'd0, high_byte_reg[15:8]}), high_byte_reg[7:0]
                };
                low5_reg <= low4_reg;
                mid_reg <= {1'b0, prod_high2_reg[15:0]} + {9'd0, round_low_reg[11:4]};
                top_high_reg <= prod_high2_reg[19:16];
                round_bits_reg <= round_low_reg[3:0];
                low6_reg <= low5_reg;
            end

            wire unused_product_bits = ^{low_byte_reg[6:0], prod_high2_reg[20]};

            // INTERPOLATED VALUE
            reg [3:0] top_reg;
            reg [16:0] value_low_reg;
            reg [3:0] mid_high_reg;
            reg [7:0] low_top_reg;
            reg [ACC_W-1:0] value_reg;

            always @(posedge clk) begin
                top_reg <= top_high_reg + {3'd0, mid_reg[16]};
                value_low_reg <= {1'b0, low6_reg[15:0]} + {1'b0, mid_reg[11:0], round_bits_reg};
                mid_high_reg <= mid_reg[15:12];
                low_top_reg <= low6_reg[23:16];
                value_reg <= {
                    low_top_reg + {top_reg, mid_high_reg} + {7'd0, value_low_reg[16]},
                    value_low_reg[15:0]
                };
            end

            // WEIGHT PRODUCT
            // The weight is picked a stage ahead, to keep the select out of the multiply. Each
            // value byte takes the weight from a copy of its own, so that no register drives
            // more than one byte product. Both candidates pick the same weight, so the block is
            // marked keep to stop synthesis from merging the copies of both.
            wire [`BRQ_CD_W_W-1:0] weight_pick =
                sat_weight[control_reg[12][1:0]*`BRQ_CD_W_W+:`BRQ_CD_W_W];
            reg [3*`BRQ_CD_W_W-1:0] weight_copies_reg;

            (* keep *)
            always @(posedge clk) begin
                weight_copies_reg <= {3{weight_pick}};
            end

            // The value takes a second copy, so that each value byte drives one product per
            // copy, marked keep for the same reason.
            reg [ACC_W-1:0] value_copy_reg;

            (* keep *)
            always @(posedge clk) begin
                value_copy_reg <= {
                    low_top_reg + {top_reg, mid_high_reg} + {7'd0, value_low_reg[16]},
                    value_low_reg[15:0]
                };
            end

            wire [`BRQ_CD_W_W-1:0] weight0 = weight_copies_reg[0+:`BRQ_CD_W_W];
            wire [`BRQ_CD_W_W-1:0] weight1 = weight_copies_reg[`BRQ_CD_W_W+:`BRQ_CD_W_W];
            wire [`BRQ_CD_W_W-1:0] weight2 = weight_copies_reg[2*`BRQ_CD_W_W+:`BRQ_CD_W_W];

            // Eight-bit partial products, summed by position in the next four stages: bytes
            // v0 to v2 of the value against bytes w0 and w1 of the weight.
            reg [15:0] v0w0_reg;
            reg [15:0] v0w1_reg;
            reg [15:0] v1w0_reg;
            reg [15:0] v1w1_reg;
            reg [15:0] v2w0_reg;
            reg [15:0] v2w1_reg;
            reg [ACC_W-1:0] value2_reg;

            always @(posedge clk) begin
                v0w0_reg   <= value_reg[7:0] * weight0[7:0];
                v0w1_reg   <= value_copy_reg[7:0] * weight0[15:8];
                v1w0_reg   <= value_reg[15:8] * weight1[7:0];
                v1w1_reg   <= value_copy_reg[15:8] * weight1[15:8];
                v2w0_reg   <= value_reg[23:16] * weight2[7:0];
                v2w1_reg   <= value_copy_reg[23:16] * weight2[15:8];
                value2_reg <= value_reg;
            end

            // Sums at bits 8 and 16
            reg [16:0] sum8_reg;
            reg [16:0] sum16_reg;
            reg [15:0] v0w0_2_reg;
            reg [15:0] v2w1_2_reg;

            always @(posedge clk) begin
                sum8_reg   <= {1'b0, v0w1_reg} + {1'b0, v1w0_reg};
                sum16_reg  <= {1'b0, v1w1_reg} + {1'b0, v2w0_reg};
                v0w0_2_reg <= v0w0_reg;
                v2w1_2_reg <= v2w1_reg;
            end

            // Bits 15:8, and the upper sum from bit 16
            reg [ 8:0] p_byte1_reg;
            reg [ 7:0] p_byte0_reg;
            reg [ 8:0] sum8_high_reg;
            reg [23:0] upper_reg;

            always @(posedge clk) begin
                p_byte1_reg   <= {1'b0, v0w0_2_reg[15:8]} + {1'b0, sum8_reg[7:0]};
                p_byte0_reg   <= v0w0_2_reg[7:0];
                sum8_high_reg <= sum8_reg[16:8];
                upper_reg     <= {v2w1_2_reg + {7'd0, sum16_reg[16:8]}, sum16_reg[7:0]};
            end

            reg [16:0] p_mid_reg;
            reg [ 7:0] p_top_reg;
            reg [15:0] p_low_reg;

            always @(posedge clk) begin
                p_mid_reg <= {1'b0, upper_reg[15:0]} + {8'd0, sum8_high_reg} + {16'd0, p_byte1_reg[8]};
                p_top_reg <= upper_reg[23:16];
                p_low_reg <= {p_byte1_reg[7:0], p_byte0_reg};
            end

            reg [39:0] p_reg;

            always @(posedge clk) begin
                p_reg <= {p_top_reg + {7'd0, p_mid_reg[16]}, p_mid_reg[15:0], p_low_reg};
            end

            // SHIFT, ROUND AND CLAMP
            // Each candidate shifts by a copy of its own of s - 1, marked keep so that
            // synthesis does not merge the copies of both.
            reg [`BRQ_CD_MEXP_W-1:0] shift_less_reg;

            (* keep *)
            always @(posedge clk) begin
                shift_less_reg <= shift_pick - 5'd1;
            end

            wire [39:0] shifted = p_reg >> shift_less_reg;

            reg [16:0] scaled_reg;
            reg over_reg;
            reg [`BRQ_CD_CONTRIB_W-1:0] contrib_reg;

            always @(posedge clk) begin
                scaled_reg <= shifted[16:0];
                over_reg   <= |shifted[39:17];
                if (!active_out) begin
                    contrib_reg <= {`BRQ_CD_CONTRIB_W{1'b0}};
                end else if (over_reg || &scaled_reg) begin
                    contrib_reg <= {`BRQ_CD_CONTRIB_W{1'b1}};
                end else begin
                    contrib_reg <= scaled_reg[16:1] + {15'd0, scaled_reg[0]};
                end
            end

            // VALUE AND PHASE FOR THE SATELLITE WORDS
            wire [ACC_W-1:0] value_out;
            wire [18:0] phase_out;

            brq_cd_delay #(
                .WIDTH (ACC_W),
                .CYCLES(6)
            ) u_value_delay (
                .clk     (clk),
                .in_data (value2_reg),
                .out_data(value_out)
            );

            brq_cd_delay #(
                .WIDTH (19),
                .CYCLES(14)
            ) u_phase_delay (
                .clk     (clk),
                .in_data (phase_reg),
                .out_data(phase_out)
            );

            assign out_contrib[cand*`BRQ_CD_CONTRIB_W+:`BRQ_CD_CONTRIB_W] = contrib_reg;
            assign out_phase[cand*19+:19] = phase_out;
            assign out_value[cand*ACC_W+:ACC_W] = value_out;
        end
    endgenerate

endmodule

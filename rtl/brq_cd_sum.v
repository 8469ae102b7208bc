// Metric of a bias candidate pair, summed over the lanes and the pair's cycles.
`include "brq_defs.vh"

module brq_cd_sum (
    input wire clk,
    input wire rst_n,

    // CONTRIBUTIONS
    input wire in_valid,
    input wire in_first,
    input wire in_last,
    input wire [2*`BRQ_LANES*`BRQ_CD_CONTRIB_W-1:0] in_contrib,  // lane l, candidate c at (2 l + c)

    // METRICS, FIVE CYCLES AFTER THE LAST CYCLE OF THE PAIR
    output wire                          out_valid,
    output wire [2*`BRQ_CD_METRIC_W-1:0] out_metric  // {second, first}
);

    localparam CW = `BRQ_CD_CONTRIB_W;
    localparam MW = `BRQ_CD_METRIC_W;

    genvar cand;

    // FLAGS
    reg [4:1] valid_reg;
    reg [4:1] first_reg;
    reg [4:1] last_reg;
    reg out_valid_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg     <= 4'd0;
            last_reg      <= 4'd0;
            out_valid_reg <= 1'b0;
        end else begin
            valid_reg     <= {valid_reg[3:1], in_valid};
            last_reg      <= {last_reg[3:1], in_valid && in_last};
            out_valid_reg <= valid_reg[4] && last_reg[4];
        end
    end

    always @(posedge clk) begin
        first_reg <= {first_reg[3:1], in_first};
    end

    generate
        for (cand = 0; cand < 2; cand = cand + 1) begin : g_cand
            wire [CW-1:0] lane0 = in_contrib[(0+cand)*CW+:CW];
            wire [CW-1:0] lane1 = in_contrib[(2+cand)*CW+:CW];
            wire [CW-1:0] lane2 = in_contrib[(4+cand)*CW+:CW];
            wire [CW-1:0] lane3 = in_contrib[(6+cand)*CW+:CW];

            // LANE SUM
            reg [16:0] pair_low_reg;
            reg [16:0] pair_high_reg;
            reg [9:0] half_reg;
            reg [7:0] upper_a_reg;
            reg [7:0] upper_b_reg;
            reg [17:0] cycle_sum_reg;

            always @(posedge clk) begin
                pair_low_reg <= {1'b0, lane0} + {1'b0, lane1};
                pair_high_reg <= {1'b0, lane2} + {1'b0, lane3};
                half_reg <= {1'b0, pair_low_reg[8:0]} + {1'b0, pair_high_reg[8:0]};
                upper_a_reg <= pair_low_reg[16:9];
                upper_b_reg <= pair_high_reg[16:9];
                cycle_sum_reg <= {
                    {1'b0, upper_a_reg} + {1'b0, upper_b_reg} + {8'd0, half_reg[9]}, half_reg[8:0]
                };
            end

            // PAIR ACCUMULATION
            // The upper half adds one cycle after the lower half, with its carry.
            reg [10:0] acc_low_reg;
            reg [9:0] acc_high_reg;
            reg [7:0] cycle_high_reg;
            reg [MW-1:0] metric_reg;

            wire [9:0] acc_high_next = (first_reg[4] ? 10'd0 : acc_high_reg) +
                {2'd0, cycle_high_reg} + {9'd0, acc_low_reg[10]};

            always @(posedge clk) begin
                acc_low_reg <= {1'b0, first_reg[3] ? 10'd0 : acc_low_reg[9:0]} +
                    {1'b0, cycle_sum_reg[9:0]};
                cycle_high_reg <= cycle_sum_reg[17:10];
                acc_high_reg <= acc_high_next;
                metric_reg <= {acc_high_next, acc_low_reg[9:0]};
            end

            assign out_metric[cand*MW+:MW] = metric_reg;
        end
    endgenerate

    assign out_valid = out_valid_reg;

endmodule

// Candidate and detection tests of the kept peaks of a cell and of the pending cell.
`include "brq_defs.vh"

module brq_det_test (
    input wire clk,

    // CELL
    input wire [  `BRQ_ACC_W-1:0] mean,  // held from the cell's start until its tests are done
    input wire [2*`BRQ_THR_W-1:0] thr,   // a copy for each half of the mean

    // STEPS
    input wire compare,  // compare the halves
    input wire decide,   // join them, in the next cycle

    // KEPT PEAKS OF THIS CELL
    input wire [  `BRQ_PEAKS-1:0] kept_valid,
    input wire [4*`BRQ_ACC_W-1:0] kept_value,
    input wire [4*`BRQ_ACC_W-1:0] low,         // at the same index in the previous cell

    // KEPT PEAKS OF THE PENDING CELL
    input wire                    prev,        // the pending cell is this cell's predecessor
    input wire [  `BRQ_PEAKS-1:0] prev_peak,
    input wire                    pend_dlo,
    input wire [4*`BRQ_ACC_W-1:0] pend_value,
    input wire [4*`BRQ_ACC_W-1:0] pend_low,    // at the same index in the cell before it
    input wire [4*`BRQ_ACC_W-1:0] high,        // at the same index in this cell

    // RESULTS
    output wire [`BRQ_PEAKS-1:0] cur_cand,
    output wire [`BRQ_PEAKS-1:0] pend_cand,
    output wire [`BRQ_PEAKS-1:0] detected
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam HALF_W = ACC_W / 2;
    localparam THR_FRAC = 4;  // fraction bits of THR
    localparam LIMIT_W = ACC_W + `BRQ_THR_W;
    localparam LIMIT_HALF = LIMIT_W / 2;

    genvar peak;

    // Split compare: {a > b, a == b} from the halves, joined in the next stage.
    function [3:0] halves;
        input [ACC_W-1:0] a;
        input [ACC_W-1:0] b;
        begin
            halves = {
                a[ACC_W-1:HALF_W] > b[ACC_W-1:HALF_W],
                a[ACC_W-1:HALF_W] == b[ACC_W-1:HALF_W],
                a[HALF_W-1:0] > b[HALF_W-1:0],
                a[HALF_W-1:0] == b[HALF_W-1:0]
            };
        end
    endfunction

    function wins;
        input [3:0] part;
        input tie;
        begin
            wins = part[3] || (part[2] && (part[1] || (tie && part[0])));
        end
    endfunction

    // THRESHOLD PRODUCT mean times THR, IN FOUR STAGES
    // The limit is needed in the first test cycle, at least seven cycles after the start.
    reg [15:0] thr_part_reg[0:3];  // {mean half, THR nibble}: 00, 01, 10, 11
    reg [19:0] thr_low_reg;
    reg [19:0] thr_high_reg;
    reg [11:0] thr_sum_low_reg;
    reg [12:0] thr_mid_reg;
    reg [7:0] thr_top_reg;
    reg [LIMIT_W-1:0] limit_reg;

    always @(posedge clk) begin
        thr_part_reg[0] <= mean[11:0] * thr[3:0];
        thr_part_reg[1] <= mean[11:0] * thr[7:4];
        thr_part_reg[2] <= mean[23:12] * thr[11:8];
        thr_part_reg[3] <= mean[23:12] * thr[15:12];
        thr_low_reg <= {thr_part_reg[1] + {4'd0, thr_part_reg[0][15:4]}, thr_part_reg[0][3:0]};
        thr_high_reg <= {thr_part_reg[3] + {4'd0, thr_part_reg[2][15:4]}, thr_part_reg[2][3:0]};
        thr_sum_low_reg <= thr_low_reg[11:0];
        thr_mid_reg <= {1'b0, thr_high_reg[11:0]} + {5'd0, thr_low_reg[19:12]};
        thr_top_reg <= thr_high_reg[19:12];
        limit_reg <= {thr_top_reg + {7'd0, thr_mid_reg[12]}, thr_mid_reg[11:0], thr_sum_low_reg};
    end

    // TESTS
    reg [4*4-1:0] cur_low_reg;  // value against the previous cell
    reg [4*4-1:0] pend_low_reg;  // pending value against its previous cell
    reg [4*4-1:0] pend_high_reg;  // pending value against this cell
    reg [4*4-1:0] detect_reg;  // 16 value against mean times THR, per half of the limit
    reg [    3:0] cur_cand_reg;
    reg [    3:0] pend_cand_reg;
    reg [    3:0] detected_reg;

    generate
        for (peak = 0; peak < 4; peak = peak + 1) begin : g_test
            wire [ACC_W-1:0] value = kept_value[peak*ACC_W+:ACC_W];
            wire [ACC_W-1:0] pending = pend_value[peak*ACC_W+:ACC_W];
            wire [LIMIT_W-1:0] scaled = {
                {(LIMIT_W - ACC_W - THR_FRAC) {1'b0}}, value, {THR_FRAC{1'b0}}
            };

            always @(posedge clk) begin
                if (compare) begin
                    cur_low_reg[peak*4+:4] <= halves(value, low[peak*ACC_W+:ACC_W]);
                    pend_low_reg[peak*4+:4] <= halves(pending, pend_low[peak*ACC_W+:ACC_W]);
                    pend_high_reg[peak*4+:4] <= halves(pending, high[peak*ACC_W+:ACC_W]);
                    detect_reg[peak*4+:4] <= {
                        scaled[LIMIT_W-1:LIMIT_HALF] > limit_reg[LIMIT_W-1:LIMIT_HALF],
                        scaled[LIMIT_W-1:LIMIT_HALF] == limit_reg[LIMIT_W-1:LIMIT_HALF],
                        scaled[LIMIT_HALF-1:0] > limit_reg[LIMIT_HALF-1:0],
                        scaled[LIMIT_HALF-1:0] == limit_reg[LIMIT_HALF-1:0]
                    };
                end
                if (decide) begin
                    cur_cand_reg[peak] <= kept_valid[peak] && (!prev || wins(
                        cur_low_reg[peak*4+:4], 1'b0
                    ));
                    pend_cand_reg[peak] <= prev && prev_peak[peak] && (pend_dlo || wins(
                        pend_low_reg[peak*4+:4], 1'b0
                    )) && wins(
                        pend_high_reg[peak*4+:4], 1'b1
                    );
                    detected_reg[peak] <= wins(detect_reg[peak*4+:4], 1'b0);
                end
            end
        end
    endgenerate

    assign cur_cand  = cur_cand_reg;
    assign pend_cand = pend_cand_reg;
    assign detected  = detected_reg;

endmodule

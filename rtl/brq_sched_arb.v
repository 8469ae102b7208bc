// Weighted deficit round robin decision, one per slot grant
`include "brq_defs.vh"

module brq_sched_arb (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [  `BRQ_NCTX-1:0] backlog,
    input  wire [  `BRQ_NCTX-1:0] live,
    input  wire [`BRQ_NCTX*9-1:0] quota,
    output reg                    done,
    output reg  [ `BRQ_CTX_W-1:0] winner
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam DW = 12;  // deficits stay within +-512
    localparam [DW-1:0] CREDIT_MAX = 12'd256;

    reg [NCTX*DW-1:0] deficit_reg;

    // STAGE 1: ADD QUOTAS, PAIR SUMS
    reg               s1_reg;
    reg [   NCTX-1:0] s1_live_reg;
    reg [NCTX*DW-1:0] s1_def_reg;
    reg [   4*10-1:0] s1_qpair_reg;

    // STAGE 2: PAIR WINNERS, QUAD SUMS
    reg               s2_reg;
    reg [        3:0] s2_live_reg;
    reg [   4*CW-1:0] s2_idx_reg;
    reg [   4*DW-1:0] s2_def_reg;
    reg [   2*11-1:0] s2_qquad_reg;

    // STAGE 3: QUAD WINNERS, TOTAL
    reg               s3_reg;
    reg [        1:0] s3_live_reg;
    reg [   2*CW-1:0] s3_idx_reg;
    reg [   2*DW-1:0] s3_def_reg;
    reg [       11:0] s3_qsum_reg;

    // STAGE 4: WINNER
    reg               s4_reg;
    reg [     CW-1:0] s4_idx_reg;

    // Signed compare with ties to the lower index
    function pick_right;
        input live_left;
        input live_right;
        input [DW-1:0] def_left;
        input [DW-1:0] def_right;
        begin
            pick_right = live_right & (~live_left | ($signed(def_right) > $signed(def_left)));
        end
    endfunction

    integer c;
    reg [NCTX*9-1:0] gain;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            gain[c*9+:9] = (backlog[c] && $signed(deficit_reg[c*DW+:DW]) <= $signed(CREDIT_MAX)) ?
                quota[c*9+:9] : 9'd0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            deficit_reg  <= {NCTX * DW{1'b0}};
            s1_reg       <= 1'b0;
            s1_live_reg  <= {NCTX{1'b0}};
            s1_def_reg   <= {NCTX * DW{1'b0}};
            s1_qpair_reg <= {4 * 10{1'b0}};
            s2_reg       <= 1'b0;
            s2_live_reg  <= 4'd0;
            s2_idx_reg   <= {4 * CW{1'b0}};
            s2_def_reg   <= {4 * DW{1'b0}};
            s2_qquad_reg <= {2 * 11{1'b0}};
            s3_reg       <= 1'b0;
            s3_live_reg  <= 2'd0;
            s3_idx_reg   <= {2 * CW{1'b0}};
            s3_def_reg   <= {2 * DW{1'b0}};
            s3_qsum_reg  <= 12'd0;
            s4_reg       <= 1'b0;
            s4_idx_reg   <= {CW{1'b0}};
            done         <= 1'b0;
            winner       <= {CW{1'b0}};
        end else begin
            s1_reg <= start;
            s2_reg <= s1_reg;
            s3_reg <= s2_reg;
            s4_reg <= s3_reg;
            done   <= s4_reg;

            // A backlogged context gains its quota unless it already holds a frame of credit,
            // which bounds what a context without a grantable slot can save up
            if (start) begin
                s1_live_reg <= live & backlog;
                for (c = 0; c < NCTX; c = c + 1) begin
                    s1_def_reg[c*DW+:DW] <= backlog[c]
                        ? deficit_reg[c*DW+:DW] + {{(DW - 9) {1'b0}}, gain[c*9+:9]} : {DW{1'b0}};
                end
                for (c = 0; c < 4; c = c + 1) begin
                    s1_qpair_reg[c*10+:10] <= {1'b0, gain[2*c*9+:9]} + {1'b0, gain[(2*c+1)*9+:9]};
                end
            end

            if (s1_reg) begin
                // Deficits of contexts that are not backlogged drop to zero
                deficit_reg <= s1_def_reg;
                for (c = 0; c < 4; c = c + 1) begin
                    if (pick_right(
                            s1_live_reg[2*c],
                            s1_live_reg[2*c+1],
                            s1_def_reg[2*c*DW+:DW],
                            s1_def_reg[(2*c+1)*DW+:DW]
                        )) begin
                        s2_idx_reg[c*CW+:CW] <= {c[CW-2:0], 1'b1};
                        s2_def_reg[c*DW+:DW] <= s1_def_reg[(2*c+1)*DW+:DW];
                    end else begin
                        s2_idx_reg[c*CW+:CW] <= {c[CW-2:0], 1'b0};
                        s2_def_reg[c*DW+:DW] <= s1_def_reg[2*c*DW+:DW];
                    end
                    s2_live_reg[c] <= s1_live_reg[2*c] | s1_live_reg[2*c+1];
                end
                for (c = 0; c < 2; c = c + 1) begin
                    s2_qquad_reg[c*11+:11] <= {1'b0, s1_qpair_reg[2*c*10+:10]}
                        + {1'b0, s1_qpair_reg[(2*c+1)*10+:10]};
                end
            end

            if (s2_reg) begin
                for (c = 0; c < 2; c = c + 1) begin
                    if (pick_right(
                            s2_live_reg[2*c],
                            s2_live_reg[2*c+1],
                            s2_def_reg[2*c*DW+:DW],
                            s2_def_reg[(2*c+1)*DW+:DW]
                        )) begin
                        s3_idx_reg[c*CW+:CW] <= s2_idx_reg[(2*c+1)*CW+:CW];
                        s3_def_reg[c*DW+:DW] <= s2_def_reg[(2*c+1)*DW+:DW];
                    end else begin
                        s3_idx_reg[c*CW+:CW] <= s2_idx_reg[2*c*CW+:CW];
                        s3_def_reg[c*DW+:DW] <= s2_def_reg[2*c*DW+:DW];
                    end
                    s3_live_reg[c] <= s2_live_reg[2*c] | s2_live_reg[2*c+1];
                end
                s3_qsum_reg <= {1'b0, s2_qquad_reg[0+:11]} + {1'b0, s2_qquad_reg[11+:11]};
            end

            if (s3_reg) begin
                s4_idx_reg <= pick_right(s3_live_reg[0], s3_live_reg[1], s3_def_reg[0+:DW],
                                         s3_def_reg[DW+:DW]) ? s3_idx_reg[CW+:CW] :
                    s3_idx_reg[0+:CW];
            end

            // The winner pays every quota gained at this decision
            if (s4_reg) begin
                deficit_reg[s4_idx_reg*DW+:DW] <= deficit_reg[s4_idx_reg*DW+:DW] - s3_qsum_reg;
                winner                         <= s4_idx_reg;
            end
        end
    end

endmodule

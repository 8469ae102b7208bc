// Frame quotas of 256 slots by largest remainder over the member contexts
`include "brq_defs.vh"

module brq_sched_quota (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [              `BRQ_NCTX-1:0] members,
    input  wire [`BRQ_NCTX*`BRQ_WEIGHT_W-1:0] weights,
    output reg  [            `BRQ_NCTX*9-1:0] quota,
    output reg  [              `BRQ_NCTX-1:0] quota_members
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam WW = `BRQ_WEIGHT_W;
    localparam FRAME = 256;
    localparam integer LAST_CTX = NCTX - 1;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_SUM = 3'd1;
    localparam [2:0] ST_DIV = 3'd2;
    localparam [2:0] ST_RANK = 3'd3;
    localparam [2:0] ST_BONUS = 3'd4;
    localparam [2:0] ST_PUBLISH = 3'd5;

    reg     [        2:0] state_reg;
    reg     [   NCTX-1:0] set_reg;  // members being computed
    reg     [NCTX*WW-1:0] weights_reg;
    reg     [   NCTX-1:0] seen_set_reg;
    reg     [NCTX*WW-1:0] seen_weights_reg;
    reg     [     CW-1:0] index_reg;
    reg     [        8:0] total_reg;  // W, at most 256
    reg     [        3:0] bit_reg;  // dividend bit being shifted in
    reg     [        8:0] rem_reg;
    reg     [        7:0] quo_reg;
    reg     [ NCTX*9-1:0] floor_reg;
    reg     [ NCTX*9-1:0] remain_reg;
    reg     [        8:0] floor_sum_reg;
    reg     [        8:0] floor_last_reg;  // floor of the member just divided
    reg                   floor_add_reg;
    reg     [   NCTX-1:0] beaten_reg;
    reg     [   NCTX-1:0] bonus_reg;

    // CHANGE DETECT
    wire    [     WW-1:0] weight_here = weights_reg[index_reg*WW+:WW];
    wire                  changed = (members != seen_set_reg) | (weights != seen_weights_reg);

    // RESTORING DIVISION OF 256 W BY THE TOTAL
    // The dividend is the weight followed by eight zero bits, so 14 steps are enough.
    wire    [       15:0] dividend = {2'b00, weight_here, 8'd0};
    wire    [        9:0] rem_shift = {rem_reg, dividend[bit_reg]};
    wire    [        9:0] rem_sub = rem_shift - {1'b0, total_reg};
    wire                  rem_take = ~rem_sub[9];

    // The last step shifts in dividend bit 0, which is always zero. Its own subtraction keeps
    // the weight lookup off the floor and remainder registers.
    wire    [        9:0] last_shift = {rem_reg, 1'b0};
    wire    [        9:0] last_sub = last_shift - {1'b0, total_reg};
    wire                  last_take = ~last_sub[9];

    // RANK AGAINST THE OTHER MEMBERS
    wire    [        8:0] my_remain = remain_reg[index_reg*9+:9];
    reg     [   NCTX-1:0] beats_me;
    integer               c;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            beats_me[c] = set_reg[c] & (c[CW-1:0] != index_reg)
                & ((remain_reg[c*9+:9] > my_remain) | ((remain_reg[c*9+:9] == my_remain)
                & (c[CW-1:0] < index_reg)));
        end
    end

    reg [3:0] beaten_count;
    always @(*) begin
        beaten_count = 4'd0;
        for (c = 0; c < NCTX; c = c + 1) begin
            beaten_count = beaten_count + {3'd0, beaten_reg[c]};
        end
    end
    wire [8:0] leftover = FRAME[8:0] - floor_sum_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            set_reg          <= {NCTX{1'b0}};
            weights_reg      <= {NCTX * WW{1'b0}};
            seen_set_reg     <= {NCTX{1'b0}};
            seen_weights_reg <= {NCTX * WW{1'b0}};
            index_reg        <= {CW{1'b0}};
            total_reg        <= 9'd0;
            bit_reg          <= 4'd0;
            rem_reg          <= 9'd0;
            quo_reg          <= 8'd0;
            floor_reg        <= {NCTX * 9{1'b0}};
            remain_reg       <= {NCTX * 9{1'b0}};
            floor_sum_reg    <= 9'd0;
            floor_last_reg   <= 9'd0;
            floor_add_reg    <= 1'b0;
            beaten_reg       <= {NCTX{1'b0}};
            bonus_reg        <= {NCTX{1'b0}};
            quota            <= {NCTX * 9{1'b0}};
            quota_members    <= {NCTX{1'b0}};
        end else begin
            // Each floor is summed in the cycle after its last quotient bit, away from the
            // subtraction that decides that bit
            floor_add_reg <= 1'b0;
            if (floor_add_reg) begin
                floor_sum_reg <= floor_sum_reg + floor_last_reg;
            end

            // Any change restarts the computation from the new inputs
            if (changed) begin
                seen_set_reg     <= members;
                seen_weights_reg <= weights;
                set_reg          <= members;
                weights_reg      <= weights;
                index_reg        <= {CW{1'b0}};
                total_reg        <= 9'd0;
                state_reg        <= ST_SUM;
            end else begin
                case (state_reg)
                    ST_SUM: begin
                        if (set_reg[index_reg]) begin
                            total_reg <= total_reg + {3'd0, weight_here};
                        end
                        index_reg <= index_reg + {{(CW - 1) {1'b0}}, 1'b1};
                        if (index_reg == LAST_CTX[CW-1:0]) begin
                            state_reg     <= (set_reg == {NCTX{1'b0}}) ? ST_PUBLISH : ST_DIV;
                            bit_reg       <= 4'd13;
                            rem_reg       <= 9'd0;
                            quo_reg       <= 8'd0;
                            floor_sum_reg <= 9'd0;
                        end
                    end

                    ST_DIV: begin
                        if (!set_reg[index_reg]) begin
                            floor_reg[index_reg*9+:9]  <= 9'd0;
                            remain_reg[index_reg*9+:9] <= 9'd0;
                            index_reg                  <= index_reg + {{(CW - 1) {1'b0}}, 1'b1};
                            if (index_reg == LAST_CTX[CW-1:0]) begin
                                state_reg <= ST_RANK;
                            end
                        end else begin
                            rem_reg <= rem_take ? rem_sub[8:0] : rem_shift[8:0];
                            quo_reg <= {quo_reg[6:0], rem_take};
                            bit_reg <= bit_reg - 4'd1;
                            if (bit_reg == 4'd0) begin
                                floor_reg[index_reg*9+:9] <= {quo_reg[7:0], last_take};
                                remain_reg[index_reg*9+:9] <= last_take ? last_sub[8:0] : last_shift[8:0];
                                floor_last_reg <= {quo_reg[7:0], last_take};
                                floor_add_reg <= 1'b1;
                                rem_reg <= 9'd0;
                                quo_reg <= 8'd0;
                                bit_reg <= 4'd13;
                                index_reg <= index_reg + {{(CW - 1) {1'b0}}, 1'b1};
                                if (index_reg == LAST_CTX[CW-1:0]) begin
                                    state_reg <= ST_RANK;
                                end
                            end
                        end
                    end

                    // One context per cycle, counted a cycle later
                    ST_RANK: begin
                        beaten_reg <= beats_me;
                        state_reg  <= ST_BONUS;
                    end

                    ST_BONUS: begin
                        bonus_reg[index_reg] <= set_reg[index_reg] & ({5'd0, beaten_count} < leftover);
                        index_reg <= index_reg + {{(CW - 1) {1'b0}}, 1'b1};
                        state_reg <= (index_reg == LAST_CTX[CW-1:0]) ? ST_PUBLISH : ST_RANK;
                    end

                    ST_PUBLISH: begin
                        for (c = 0; c < NCTX; c = c + 1) begin
                            quota[c*9+:9] <= set_reg[c] ? floor_reg[c*9+:9] + {8'd0, bonus_reg[c]} : 9'd0;
                        end
                        quota_members <= set_reg;
                        state_reg     <= ST_IDLE;
                    end

                    default: begin
                    end
                endcase
            end
        end
    end

endmodule

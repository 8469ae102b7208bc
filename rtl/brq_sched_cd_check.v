// Validation of the CD descriptor words: grid counts, cell order, scan length and scan slots
`include "brq_defs.vh"

module brq_sched_cd_check (
    input wire clk,
    input wire rst_n,

    // DESCRIPTOR UNDER CHECK
    input wire       start,
    input wire       cd,
    input wire [5:0] nsat,
    input wire [5:0] ncell,

    // FETCHED WORDS
    input wire                   cell_valid,
    input wire [`BRQ_CELL_W-1:0] acc_cell,
    input wire                   grid_valid,
    input wire [            1:0] grid_index,
    input wire [`BRQ_AXI_DW-1:0] grid_data,

    // RESULT
    output wire                     done,
    output wire                     count_bad,
    output wire                     order_bad,
    output wire [3*`BRQ_AXI_DW-1:0] grid,
    output wire [              4:0] first_cell,
    output wire [             11:0] scans
);

    localparam [3:0] S_IDLE = 4'd0;
    localparam [3:0] S_RHO = 4'd1;
    localparam [3:0] S_RHO_Q = 4'd2;
    localparam [3:0] S_FINE = 4'd3;
    localparam [3:0] S_FINE_Q = 4'd4;
    localparam [3:0] S_THETA = 4'd5;
    localparam [3:0] S_GAP = 4'd6;
    localparam [3:0] S_SUM_LO = 4'd7;
    localparam [3:0] S_SUM_HI = 4'd8;
    localparam [3:0] S_OVER = 4'd9;
    localparam [3:0] S_DIV = 4'd10;
    localparam [3:0] S_CEIL = 4'd11;
    localparam [3:0] S_DONE = 4'd12;

    localparam [9:0] BUDGET = `BRQ_CD_BUDGET;
    localparam [15:0] BEARING_MIN = `BRQ_CD_BEARING_MIN;
    localparam [15:0] GRID_GAP = `BRQ_CD_GRID_GAP;

    reg [3*`BRQ_AXI_DW-1:0] grid_reg;
    reg [2:0] grid_seen_reg;
    reg [4:0] first_cell_reg;
    reg [5:0] next_cell_reg;
    reg any_cell_reg;
    reg order_bad_reg;
    reg order_fail_reg;  // order result, a cycle behind the words
    reg fields_fail_reg;  // field ranges, a cycle behind the words

    reg [3:0] state_reg;
    reg [4:0] step_reg;
    reg [15:0] acc_reg;  // running shift-and-add sum
    reg [15:0] multiplicand_reg;  // shifted left once per step
    reg [7:0] multiplier_reg;  // shifted right once per step
    reg [15:0] coarse_reg;  // one bearing of the coarse grid
    reg [23:0] coarse_shift_reg;  // coarse_reg shifted by THLOG
    reg [15:0] fine_reg;  // one bearing of the fine grid
    reg [23:0] length_reg;  // scan length C
    reg carry_reg;
    reg over_reg;
    reg [9:0] rem_reg;
    reg [11:0] quot_reg;

    // GRID FIELDS
    wire [`BRQ_AXI_DW-1:0] g0 = grid_reg[0+:`BRQ_AXI_DW];
    wire [`BRQ_AXI_DW-1:0] g1 = grid_reg[`BRQ_AXI_DW+:`BRQ_AXI_DW];
    wire [`BRQ_AXI_DW-1:0] g2 = grid_reg[2*`BRQ_AXI_DW+:`BRQ_AXI_DW];
    wire [3:0] ntop = g0[`BRQ_G0_NTOP];
    wire [3:0] thlog = g0[`BRQ_G0_THLOG];
    wire [7:0] nrho = g0[`BRQ_G0_NRHO];
    wire [7:0] bstep = g1[`BRQ_G1_BSTEP];
    wire [8:0] nbias = g1[`BRQ_G1_NBIAS];
    wire [2:0] frn = g2[`BRQ_G2_FRN];
    wire [2:0] ftn = g2[`BRQ_G2_FTN];
    wire [5:0] fbstep = g2[`BRQ_G2_FBSTEP];
    wire [2:0] fbn = g2[`BRQ_G2_FBN];

    // Pair cycles Q = ceil(K / 4)
    wire [2:0] pair_cycles = nsat[4:2] + {2'b00, nsat[1:0] != 2'b00};

    wire fields_bad = (nsat < 6'd2) | (ntop == 4'd0) | (ntop > 4'd8) | (thlog > 4'd8)
        | (nrho == 8'd0) | (nrho > 8'd64) | (bstep == 8'd0) | (bstep > 8'd7) | nbias[0]
        | (nbias == 9'd0) | (nbias > 9'd256) | (fbstep == 6'd0) | (fbstep > 6'd56);

    // SHIFT AND ADD
    // Each step adds the multiplicand when the low multiplier bit is set, then shifts both. The
    // fields are range checked, so no product of a valid grid passes 16 bits.
    wire [15:0] addend = multiplier_reg[0] ? multiplicand_reg : 16'd0;
    wire [15:0] acc_next = acc_reg + addend;
    wire [2:0] last_step = (state_reg == S_RHO) ? 3'd7 : 3'd3;
    wire step_end = (step_reg[2:0] == last_step);

    // Q has three bits, so the fourth step of a Q state adds nothing and the bearing minimum
    // is applied to acc_reg rather than behind the adder.
    wire [15:0] acc_floor = (acc_reg < BEARING_MIN) ? BEARING_MIN : acc_reg;

    // Coarse grid cycles: one bearing shifted by THLOG
    wire [23:0] coarse_all = {8'd0, coarse_reg} << thlog;
    wire [16:0] sum_lo = {1'b0, coarse_shift_reg[15:0]} + {1'b0, fine_reg};
    wire length_over = (length_reg[23:21] != 3'd0) | (length_reg[20] & (length_reg[19:0] != 20'd0));

    // RESTORING DIVISION BY THE BUDGET
    // The dividend is shifted out of C from bit 20 down, one bit per cycle
    wire [10:0] trial = {rem_reg, length_reg[20]};
    wire trial_fits = (trial >= {1'b0, BUDGET});
    wire [9:0] trial_less = trial[9:0] - BUDGET;

    always @(posedge clk) begin
        if (!rst_n) begin
            grid_reg         <= {3 * `BRQ_AXI_DW{1'b0}};
            grid_seen_reg    <= 3'd0;
            first_cell_reg   <= 5'd0;
            next_cell_reg    <= 6'd0;
            any_cell_reg     <= 1'b0;
            order_bad_reg    <= 1'b0;
            order_fail_reg   <= 1'b0;
            fields_fail_reg  <= 1'b0;
            state_reg        <= S_IDLE;
            step_reg         <= 5'd0;
            acc_reg          <= 16'd0;
            multiplicand_reg <= 16'd0;
            multiplier_reg   <= 8'd0;
            coarse_reg       <= 16'd0;
            coarse_shift_reg <= 24'd0;
            fine_reg         <= 16'd0;
            length_reg       <= 24'd0;
            carry_reg        <= 1'b0;
            over_reg         <= 1'b0;
            rem_reg          <= 10'd0;
            quot_reg         <= 12'd0;
        end else begin
            // Registered like the order result of the descriptor check
            order_fail_reg  <= order_bad_reg | (ncell != nsat);
            fields_fail_reg <= fields_bad;

            if (start) begin
                grid_seen_reg <= 3'd0;
                over_reg      <= 1'b0;
                any_cell_reg  <= 1'b0;
                order_bad_reg <= 1'b0;
                state_reg     <= S_IDLE;
            end

            // CELL ORDER
            // Cell word k must name cell c0 + k
            if (cell_valid) begin
                any_cell_reg  <= 1'b1;
                next_cell_reg <= {1'b0, acc_cell} + 6'd1;
                if (!any_cell_reg) begin
                    first_cell_reg <= acc_cell;
                end else if ({1'b0, acc_cell} != next_cell_reg) begin
                    order_bad_reg <= 1'b1;
                end
            end

            // GRID WORDS
            if (grid_valid) begin
                grid_reg[grid_index*`BRQ_AXI_DW+:`BRQ_AXI_DW] <= grid_data;
                grid_seen_reg[grid_index]                     <= 1'b1;
            end

            case (state_reg)
                S_IDLE: begin
                    if (cd && grid_seen_reg == 3'b111 && !start) begin
                        acc_reg          <= 16'd0;
                        multiplicand_reg <= {8'd0, nrho};
                        multiplier_reg   <= nbias[8:1];
                        step_reg         <= 5'd0;
                        state_reg        <= S_RHO;
                    end
                end

                // NRHO NBIAS / 2, then times Q, at least one bearing minimum
                S_RHO, S_RHO_Q, S_FINE, S_FINE_Q, S_THETA: begin
                    acc_reg          <= acc_next;
                    multiplicand_reg <= multiplicand_reg << 1;
                    multiplier_reg   <= multiplier_reg >> 1;
                    step_reg         <= step_reg + 5'd1;
                    if (step_end) begin
                        acc_reg  <= 16'd0;
                        step_reg <= 5'd0;
                        case (state_reg)
                            S_RHO: begin
                                multiplicand_reg <= acc_next;
                                multiplier_reg   <= {5'd0, pair_cycles};
                            end
                            S_RHO_Q: begin
                                coarse_reg       <= acc_floor;
                                multiplicand_reg <= {12'd0, frn, 1'b1};
                                multiplier_reg   <= {4'd0, 1'b0, fbn} + 8'd1;
                            end
                            S_FINE: begin
                                multiplicand_reg <= acc_next;
                                multiplier_reg   <= {5'd0, pair_cycles};
                            end
                            S_FINE_Q: begin
                                multiplicand_reg <= acc_floor;
                                multiplier_reg   <= {4'd0, ftn, 1'b1};
                            end
                            default: fine_reg <= acc_next;
                        endcase
                        state_reg <= state_reg + 4'd1;
                    end
                end

                // The shift by THLOG is registered here, off the adder of S_SUM_LO
                S_GAP: begin
                    fine_reg         <= fine_reg + GRID_GAP;
                    coarse_shift_reg <= coarse_all;
                    state_reg        <= S_SUM_LO;
                end

                // C split at bit 16 with a registered carry
                S_SUM_LO: begin
                    length_reg[15:0] <= sum_lo[15:0];
                    carry_reg        <= sum_lo[16];
                    state_reg        <= S_SUM_HI;
                end
                S_SUM_HI: begin
                    length_reg[23:16] <= coarse_shift_reg[23:16] + {7'd0, carry_reg};
                    rem_reg           <= 10'd0;
                    quot_reg          <= 12'd0;
                    step_reg          <= 5'd0;
                    state_reg         <= S_OVER;
                end
                S_OVER: begin
                    over_reg  <= length_over;
                    state_reg <= length_over ? S_DONE : S_DIV;
                end

                // One quotient bit per cycle over bits 20 to 0 of C
                S_DIV: begin
                    rem_reg    <= trial_fits ? trial_less : trial[9:0];
                    quot_reg   <= {quot_reg[10:0], trial_fits};
                    length_reg <= {length_reg[22:0], 1'b0};
                    step_reg   <= step_reg + 5'd1;
                    if (step_reg == 5'd20) begin
                        state_reg <= S_CEIL;
                    end
                end
                S_CEIL: begin
                    quot_reg  <= quot_reg + {11'd0, rem_reg != 10'd0};
                    state_reg <= S_DONE;
                end

                default: begin
                end
            endcase
        end
    end

    // OUTPUTS
    assign done       = ~cd | (state_reg == S_DONE);
    assign count_bad  = cd & (fields_fail_reg | over_reg);
    assign order_bad  = cd & order_fail_reg;
    assign grid       = grid_reg;
    assign first_cell = first_cell_reg;
    assign scans      = quot_reg;

endmodule

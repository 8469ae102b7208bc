// Ranked candidate list with sorted insertion of a bias pair per cycle.
`include "brq_defs.vh"

module brq_cd_list (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire       clear,
    input wire [3:0] ntop,

    // CANDIDATE PAIR
    input wire                          in_valid,
    input wire [                   1:0] in_enter,   // {second, first}
    input wire [2*`BRQ_CD_METRIC_W-1:0] in_metric,  // {second, first}
    input wire [   `BRQ_CD_THETA_W-1:0] in_theta,
    input wire [     `BRQ_CD_RHO_W-1:0] in_rho,
    input wire [  2*`BRQ_CD_BIAS_W-1:0] in_bias,    // {second, first}

    // LOAD AND CONTENTS IN RESULT WORDS, TWO RANKS PER 256-BIT WORD
    input  wire          load_valid,
    input  wire [   1:0] load_index,
    input  wire [ 255:0] load_data,
    output wire [1023:0] entries,

    // RANK ZERO TAKEN, FOUR CYCLES AFTER THE PAIR
    output wire rank0_valid,
    output wire rank0_second
);

    localparam MW = `BRQ_CD_METRIC_W;
    localparam HW = MW / 2;
    localparam TW = `BRQ_CD_THETA_W;
    localparam RW = `BRQ_CD_RHO_W;
    localparam BW = `BRQ_CD_BIAS_W;
    localparam CAND_W = MW + TW + RW + BW;  // {metric, theta, rho, bias}
    localparam N = `BRQ_CD_NTOP;

    integer index;

    // LIST
    reg [N-1:0] valid_reg;
    reg [CAND_W-1:0] entry_reg[0:N-1];
    wire [N*MW-1:0] list_metric;

    function [127:0] pack;
        input entry_valid;
        input [CAND_W-1:0] cand;
        begin
            pack = !entry_valid ? 128'd0 : {
                48'd0,
                cand[BW-1:0],
                entry_valid,
                7'd0,
                cand[BW+:RW],
                2'd0,
                cand[BW+RW+:TW],
                cand[BW+RW+TW+:MW]
            };
        end
    endfunction

    wire [CAND_W:0] load_even = {
        load_data[63], load_data[19:0], load_data[29:20], load_data[55:32], load_data[79:64]
    };
    wire [CAND_W:0] load_odd = {
        load_data[191],
        load_data[147:128],
        load_data[157:148],
        load_data[183:160],
        load_data[207:192]
    };
    wire unused_load = ^{
        load_data[255:208], load_data[190:184], load_data[159:158], load_data[127:80],
        load_data[62:56], load_data[31:30]
    };

    genvar rank;
    generate
        for (rank = 0; rank < N; rank = rank + 1) begin : g_pack
            assign entries[rank*128+:128]   = pack(valid_reg[rank], entry_reg[rank]);
            assign list_metric[rank*MW+:MW] = entry_reg[rank][CAND_W-1-:MW];
        end
    endgenerate

    // PAIR ORDER
    // The second candidate goes first only with a strictly larger metric, so that equal
    // metrics keep scan order.
    wire [MW-1:0] metric_first = in_metric[MW-1:0];
    wire [MW-1:0] metric_second = in_metric[2*MW-1:MW];

    reg order_valid_reg;
    reg [1:0] order_enter_reg;
    reg order_gt_high_reg;
    reg order_eq_high_reg;
    reg order_gt_low_reg;
    reg [CAND_W-1:0] order_first_reg;
    reg [CAND_W-1:0] order_second_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            order_valid_reg <= 1'b0;
        end else begin
            order_valid_reg <= in_valid && |in_enter;
        end
    end

    always @(posedge clk) begin
        order_enter_reg   <= in_enter;
        order_gt_high_reg <= metric_second[MW-1:HW] > metric_first[MW-1:HW];
        order_eq_high_reg <= metric_second[MW-1:HW] == metric_first[MW-1:HW];
        order_gt_low_reg  <= metric_second[HW-1:0] > metric_first[HW-1:0];
        order_first_reg   <= {metric_first, in_theta, in_rho, in_bias[BW-1:0]};
        order_second_reg  <= {metric_second, in_theta, in_rho, in_bias[2*BW-1:BW]};
    end

    wire second_ahead = order_enter_reg[1] &&
        (!order_enter_reg[0] || order_gt_high_reg || order_eq_high_reg && order_gt_low_reg);

    reg sorted_valid_reg;
    reg sorted_both_reg;
    reg sorted_x_second_reg;
    reg [CAND_W-1:0] x_reg;
    reg [CAND_W-1:0] y_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            sorted_valid_reg <= 1'b0;
        end else begin
            sorted_valid_reg <= order_valid_reg;
        end
    end

    always @(posedge clk) begin
        sorted_both_reg <= &order_enter_reg;
        sorted_x_second_reg <= second_ahead || !order_enter_reg[0];
        x_reg <= (second_ahead || !order_enter_reg[0]) ? order_second_reg : order_first_reg;
        y_reg <= (second_ahead || !order_enter_reg[0]) ? order_first_reg : order_second_reg;
    end

    // COMPARE HALVES
    // Both candidates are compared with every rank of the list and with the pair ahead of
    // them, whose insertion is being made in the same cycle. A candidate goes ahead of an
    // empty rank.
    function ahead;  // a ranks ahead of b
        input [MW-1:0] a;
        input [MW-1:0] b;
        begin
            ahead = a[MW-1:HW] > b[MW-1:HW] || a[MW-1:HW] == b[MW-1:HW] && a[HW-1:0] > b[HW-1:0];
        end
    endfunction

    wire [MW-1:0] x_metric = x_reg[CAND_W-1-:MW];
    wire [MW-1:0] y_metric = y_reg[CAND_W-1-:MW];

    reg cmp_valid_reg;
    reg cmp_both_reg;
    reg cmp_x_second_reg;
    reg [CAND_W-1:0] cmp_x_reg;
    reg [CAND_W-1:0] cmp_y_reg;
    reg [N-1:0] x_list_reg;  // x goes ahead of rank e
    reg [N-2:0] y_list_reg;  // ranks 0 to N - 2, as y lands one rank behind
    reg x_prev_x_reg;
    reg x_prev_y_reg;
    reg y_prev_x_reg;
    reg y_prev_y_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            cmp_valid_reg <= 1'b0;
        end else begin
            cmp_valid_reg <= sorted_valid_reg;
        end
    end

    always @(posedge clk) begin
        cmp_both_reg     <= sorted_both_reg;
        cmp_x_second_reg <= sorted_x_second_reg;
        cmp_x_reg        <= x_reg;
        cmp_y_reg        <= y_reg;
        for (index = 0; index < N; index = index + 1) begin
            x_list_reg[index] <= !valid_reg[index] || ahead(x_metric, list_metric[index*MW+:MW]);
        end
        for (index = 0; index < N - 1; index = index + 1) begin
            y_list_reg[index] <= !valid_reg[index] || ahead(y_metric, list_metric[index*MW+:MW]);
        end
        x_prev_x_reg <= ahead(x_metric, cmp_x_reg[CAND_W-1-:MW]);
        x_prev_y_reg <= ahead(x_metric, cmp_y_reg[CAND_W-1-:MW]);
        y_prev_x_reg <= ahead(y_metric, cmp_x_reg[CAND_W-1-:MW]);
        y_prev_y_reg <= ahead(y_metric, cmp_y_reg[CAND_W-1-:MW]);
    end

    // INSERTION
    // The compare was made against the list before the previous pair went in, so each rank
    // takes the flag of the entry that the previous insertion moved there. The moves are
    // kept in registers from that insertion, which keeps them off the search for the ranks.
    reg [N-1:0] from_same_reg;  // rank kept its entry
    reg [N-1:0] from_x_reg;  // rank took the previous x
    reg [N-1:0] from_y_reg;
    reg [N-1:0] from_up1_reg;  // rank took the entry one rank up
    reg [N-1:0] from_up2_reg;

    wire [N-1:0] x_list_up1 = {x_list_reg[N-2:0], 1'b1};
    wire [N-1:0] x_list_up2 = {x_list_reg[N-3:0], 2'b11};
    wire [N-2:0] y_list_up1 = {y_list_reg[N-3:0], 1'b1};
    wire [N-2:0] y_list_up2 = {y_list_reg[N-4:0], 2'b11};

    wire [N-1:0] x_ahead = from_same_reg & x_list_reg | from_x_reg & {N{x_prev_x_reg}} |
        from_y_reg & {N{x_prev_y_reg}} | from_up1_reg & x_list_up1 | from_up2_reg & x_list_up2;
    wire [N-2:0] y_ahead = from_same_reg[N-2:0] & y_list_reg |
        from_x_reg[N-2:0] & {(N - 1) {y_prev_x_reg}} | from_y_reg[N-2:0] & {(N - 1) {y_prev_y_reg}} |
        from_up1_reg[N-2:0] & y_list_up1 | from_up2_reg[N-2:0] & y_list_up2;

    // Candidate goes in at rank e or ahead of it
    wire [N-1:0] x_through;
    wire [N-2:0] y_through;

    generate
        for (rank = 0; rank < N; rank = rank + 1) begin : g_through_x
            assign x_through[rank] = cmp_valid_reg && |x_ahead[rank:0];
        end
        for (rank = 0; rank < N - 1; rank = rank + 1) begin : g_through_y
            assign y_through[rank] = cmp_valid_reg && cmp_both_reg && |y_ahead[rank:0];
        end
    endgenerate

    wire [N-1:0] x_through_up1 = {x_through[N-2:0], 1'b0};
    wire [N-1:0] y_through_up1 = {y_through, 1'b0};
    wire [N-1:0] y_through_up2 = {y_through[N-3:0], 2'b00};
    wire [N-1:0] x_pos = x_through & ~x_through_up1;
    wire [N-1:0] y_pos_up1 = y_through_up1 & ~y_through_up2;

    // The second candidate of the pair lands one rank behind its position in the list,
    // because the first one went in ahead of it.
    wire [N-1:0] to_same = ~x_through;
    wire [N-1:0] to_x = x_pos;
    wire [N-1:0] to_y = x_through_up1 & y_pos_up1;
    wire [N-1:0] to_up1 = x_through_up1 & ~y_through_up1;
    wire [N-1:0] to_up2 = x_through_up1 & y_through_up2;

    reg [N-1:0] next_valid;
    reg [CAND_W-1:0] next_entry[0:N-1];
    reg [CAND_W-1:0] entry_up1[0:N-1];
    reg [CAND_W-1:0] entry_up2[0:N-1];
    wire [N-1:0] valid_up1 = {valid_reg[N-2:0], 1'b0};
    wire [N-1:0] valid_up2 = {valid_reg[N-3:0], 2'b00};

    always @(*) begin
        entry_up1[0] = {CAND_W{1'b0}};
        entry_up2[0] = {CAND_W{1'b0}};
        entry_up2[1] = {CAND_W{1'b0}};
        for (index = 1; index < N; index = index + 1) begin
            entry_up1[index] = entry_reg[index-1];
        end
        for (index = 2; index < N; index = index + 1) begin
            entry_up2[index] = entry_reg[index-2];
        end
        for (index = 0; index < N; index = index + 1) begin
            next_valid[index] = to_same[index] && valid_reg[index] || to_x[index] ||
                to_y[index] || to_up1[index] && valid_up1[index] ||
                to_up2[index] && valid_up2[index];
            next_entry[index] = {CAND_W{to_same[index]}} & entry_reg[index] |
                {CAND_W{to_x[index]}} & cmp_x_reg | {CAND_W{to_y[index]}} & cmp_y_reg |
                {CAND_W{to_up1[index]}} & entry_up1[index] |
                {CAND_W{to_up2[index]}} & entry_up2[index];
            if (index >= ntop) begin
                next_valid[index] = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            valid_reg     <= {N{1'b0}};
            from_same_reg <= {N{1'b1}};
            from_x_reg    <= {N{1'b0}};
            from_y_reg    <= {N{1'b0}};
            from_up1_reg  <= {N{1'b0}};
            from_up2_reg  <= {N{1'b0}};
        end else if (load_valid) begin
            valid_reg[2*load_index]   <= load_even[CAND_W];
            valid_reg[2*load_index+1] <= load_odd[CAND_W];
            from_same_reg             <= {N{1'b1}};
            from_x_reg                <= {N{1'b0}};
            from_y_reg                <= {N{1'b0}};
            from_up1_reg              <= {N{1'b0}};
            from_up2_reg              <= {N{1'b0}};
        end else begin
            valid_reg     <= next_valid;
            from_same_reg <= to_same;
            from_x_reg    <= to_x;
            from_y_reg    <= to_y;
            from_up1_reg  <= to_up1;
            from_up2_reg  <= to_up2;
        end
    end

    always @(posedge clk) begin
        if (load_valid) begin
            entry_reg[2*load_index]   <= load_even[CAND_W-1:0];
            entry_reg[2*load_index+1] <= load_odd[CAND_W-1:0];
        end else begin
            for (index = 0; index < N; index = index + 1) begin
                entry_reg[index] <= next_entry[index];
            end
        end
    end

    // RANK ZERO
    reg rank0_valid_reg;
    reg rank0_second_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            rank0_valid_reg <= 1'b0;
        end else begin
            rank0_valid_reg <= x_pos[0];
        end
    end

    always @(posedge clk) begin
        rank0_second_reg <= cmp_x_second_reg;
    end

    assign rank0_valid  = rank0_valid_reg;
    assign rank0_second = rank0_second_reg;

endmodule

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
            assign entries[rank*128+:128] = pack(valid_reg[rank], entry_reg[rank]);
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
    // Both candidates are compared with the list and with the pair ahead of them, whose
    // insertion is being made in the same cycle.
    function [2:0] halves;  // {gt_high, eq_high, gt_low}: a ranks ahead of b
        input [MW-1:0] a;
        input [MW-1:0] b;
        begin
            halves = {a[MW-1:HW] > b[MW-1:HW], a[MW-1:HW] == b[MW-1:HW], a[HW-1:0] > b[HW-1:0]};
        end
    endfunction

    function ahead;
        input [2:0] flags;
        begin
            ahead = flags[2] || flags[1] && flags[0];
        end
    endfunction

    wire [MW-1:0] x_metric = x_reg[CAND_W-1-:MW];
    wire [MW-1:0] y_metric = y_reg[CAND_W-1-:MW];

    reg cmp_valid_reg;
    reg cmp_both_reg;
    reg cmp_x_second_reg;
    reg [CAND_W-1:0] cmp_x_reg;
    reg [CAND_W-1:0] cmp_y_reg;
    reg [3*N-1:0] x_list_reg;
    reg [3*N-1:0] y_list_reg;
    reg [N-1:0] list_valid_reg;
    reg [2:0] x_prev_x_reg;
    reg [2:0] x_prev_y_reg;
    reg [2:0] y_prev_x_reg;
    reg [2:0] y_prev_y_reg;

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
        list_valid_reg   <= valid_reg;
        for (index = 0; index < N; index = index + 1) begin
            x_list_reg[3*index+:3] <= halves(x_metric, entry_reg[index][CAND_W-1-:MW]);
            y_list_reg[3*index+:3] <= halves(y_metric, entry_reg[index][CAND_W-1-:MW]);
        end
        x_prev_x_reg <= halves(x_metric, cmp_x_reg[CAND_W-1-:MW]);
        x_prev_y_reg <= halves(x_metric, cmp_y_reg[CAND_W-1-:MW]);
        y_prev_x_reg <= halves(y_metric, cmp_x_reg[CAND_W-1-:MW]);
        y_prev_y_reg <= halves(y_metric, cmp_y_reg[CAND_W-1-:MW]);
    end

    // INSERTION
    // The compare was made against the list before the previous pair went in, so the
    // flags are moved to the ranks that the previous pair left.
    reg prev_valid_reg;
    reg prev_both_reg;
    reg [N:0] prev_x_pos_reg;  // one-hot rank, bit N when not entered
    reg [N:0] prev_y_pos_reg;

    reg [N-1:0] x_ahead;
    reg [N-1:0] y_ahead;
    reg [N:0] x_pos;
    reg [N:0] y_pos;
    reg x_found;
    reg y_found;
    reg [N-1:0] x_before;  // ranks behind the previous x
    reg [N-1:0] y_before;

    // Flags and entries one and two ranks up, so that rank e can read rank e - 1 and e - 2
    wire [N-1:0] list_valid_up1 = {list_valid_reg[N-2:0], 1'b0};
    wire [N-1:0] list_valid_up2 = {list_valid_reg[N-3:0], 2'b00};
    wire [3*N-1:0] x_list_up1 = {x_list_reg[3*N-4:0], 3'b000};
    wire [3*N-1:0] x_list_up2 = {x_list_reg[3*N-7:0], 6'b000000};
    wire [3*N-1:0] y_list_up1 = {y_list_reg[3*N-4:0], 3'b000};
    wire [3*N-1:0] y_list_up2 = {y_list_reg[3*N-7:0], 6'b000000};
    wire [N-1:0] prev_y_pos_up1 = {prev_y_pos_reg[N-2:0], 1'b0};
    wire [N-1:0] valid_up1 = {valid_reg[N-2:0], 1'b0};
    wire [N-1:0] valid_up2 = {valid_reg[N-3:0], 2'b00};

    always @(*) begin
        x_before[0] = 1'b0;
        y_before[0] = 1'b0;
        for (index = 1; index < N; index = index + 1) begin
            x_before[index] = x_before[index-1] || prev_x_pos_reg[index-1];
            y_before[index] = y_before[index-1] || prev_y_pos_reg[index-1];
        end
    end

    wire [N-1:0] y_before_up1 = {y_before[N-2:0], 1'b0};

    always @(*) begin
        for (index = 0; index < N; index = index + 1) begin
            if (!prev_valid_reg || !x_before[index] && !prev_x_pos_reg[index]) begin
                x_ahead[index] = !list_valid_reg[index] || ahead(x_list_reg[3*index+:3]);
                y_ahead[index] = !list_valid_reg[index] || ahead(y_list_reg[3*index+:3]);
            end else if (prev_x_pos_reg[index]) begin
                x_ahead[index] = ahead(x_prev_x_reg);
                y_ahead[index] = ahead(y_prev_x_reg);
            end else if (prev_both_reg && prev_y_pos_up1[index]) begin
                x_ahead[index] = ahead(x_prev_y_reg);
                y_ahead[index] = ahead(y_prev_y_reg);
            end else if (!prev_both_reg || !y_before_up1[index] && !prev_y_pos_up1[index]) begin
                x_ahead[index] = !list_valid_up1[index] || ahead(x_list_up1[3*index+:3]);
                y_ahead[index] = !list_valid_up1[index] || ahead(y_list_up1[3*index+:3]);
            end else begin
                x_ahead[index] = !list_valid_up2[index] || ahead(x_list_up2[3*index+:3]);
                y_ahead[index] = !list_valid_up2[index] || ahead(y_list_up2[3*index+:3]);
            end
        end
        x_pos   = {(N + 1) {1'b0}};
        y_pos   = {(N + 1) {1'b0}};
        x_found = 1'b0;
        y_found = 1'b0;
        for (index = 0; index < N; index = index + 1) begin
            if (x_ahead[index] && !x_found) begin
                x_pos[index] = 1'b1;
                x_found = 1'b1;
            end
            if (y_ahead[index] && !y_found) begin
                y_pos[index] = 1'b1;
                y_found = 1'b1;
            end
        end
        if (!x_found || !cmp_valid_reg) begin
            x_pos = {1'b1, {N{1'b0}}};
        end
        if (!y_found || !cmp_valid_reg || !cmp_both_reg) begin
            y_pos = {1'b1, {N{1'b0}}};
        end
    end

    // The second candidate of the pair lands one rank behind its position in the list,
    // because the first one went in ahead of it.
    reg [N-1:0] x_at_or_before;
    reg [N-1:0] y_at_or_before;
    reg [N-1:0] next_valid;
    reg [CAND_W-1:0] next_entry[0:N-1];
    reg [CAND_W-1:0] entry_up1[0:N-1];
    reg [CAND_W-1:0] entry_up2[0:N-1];
    wire [N-1:0] y_pos_up1 = {y_pos[N-2:0], 1'b0};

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
        x_at_or_before[0] = x_pos[0];
        y_at_or_before[0] = 1'b0;
        for (index = 1; index < N; index = index + 1) begin
            x_at_or_before[index] = x_at_or_before[index-1] || x_pos[index];
            y_at_or_before[index] = y_at_or_before[index-1] || y_pos[index-1];
        end
        for (index = 0; index < N; index = index + 1) begin
            if (!x_at_or_before[index]) begin
                next_valid[index] = valid_reg[index];
                next_entry[index] = entry_reg[index];
            end else if (x_pos[index]) begin
                next_valid[index] = 1'b1;
                next_entry[index] = cmp_x_reg;
            end else if (!y_at_or_before[index]) begin
                next_valid[index] = valid_up1[index];
                next_entry[index] = entry_up1[index];
            end else if (y_pos_up1[index]) begin
                next_valid[index] = 1'b1;
                next_entry[index] = cmp_y_reg;
            end else begin
                next_valid[index] = valid_up2[index];
                next_entry[index] = entry_up2[index];
            end
            if (index >= ntop) begin
                next_valid[index] = 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            valid_reg      <= {N{1'b0}};
            prev_valid_reg <= 1'b0;
        end else if (load_valid) begin
            valid_reg[2*load_index]   <= load_even[CAND_W];
            valid_reg[2*load_index+1] <= load_odd[CAND_W];
            prev_valid_reg            <= 1'b0;
        end else begin
            valid_reg      <= next_valid;
            prev_valid_reg <= cmp_valid_reg;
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
        prev_both_reg  <= cmp_both_reg;
        prev_x_pos_reg <= x_pos;
        prev_y_pos_reg <= y_pos;
    end

    // RANK ZERO
    reg rank0_valid_reg;
    reg rank0_second_reg;

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            rank0_valid_reg <= 1'b0;
        end else begin
            rank0_valid_reg <= cmp_valid_reg && x_pos[0];
        end
    end

    always @(posedge clk) begin
        rank0_second_reg <= cmp_x_second_reg;
    end

    assign rank0_valid  = rank0_valid_reg;
    assign rank0_second = rank0_second_reg;

endmodule

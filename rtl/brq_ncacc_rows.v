// Row cache of one row parity in front of the accumulator banks.
`include "brq_defs.vh"

module brq_ncacc_rows #(
    parameter PARITY = 0
) (
    input wire clk,
    input wire rst_n,

    // ROW LOOKAHEAD
    input wire                   la_valid,
    input wire                   la_start,
    input wire                   la_end,
    input wire [`BRQ_CELL_W-1:0] la_cell,
    input wire [            8:0] la_offset,

    // ACCUMULATE
    input  wire                       x1_valid,
    input  wire                       x0_first,   // first of its span, a cycle ahead of x1
    input  wire [`BRQ_LANE_ACC_W-1:0] x1_value,
    input  wire [     `BRQ_LANES-1:0] x1_round,   // carry into the sum, for rounding
    input  wire [     `BRQ_LANES-1:0] x1_over,
    output wire                       x2_valid,
    output wire [`BRQ_LANE_ACC_W-1:0] x2_result,
    output wire [     `BRQ_LANES-1:0] x2_clamp,

    // BANK PORT
    output wire                         op_valid,
    output wire                         op_we,
    output wire [                  1:0] op_bank,
    output wire [                  7:0] op_addr,
    input  wire                         op_grant,
    output wire [8*`BRQ_LANE_ACC_W-1:0] wb_data,
    input  wire [8*`BRQ_LANE_ACC_W-1:0] ld_data
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam HALF_W = ACC_W / 2;
    localparam LANES = `BRQ_LANES;
    localparam ENTRIES = 8;
    localparam WAYS = 3;
    localparam ROW_W = ENTRIES * ACC_W;
    localparam LINE_W = LANES * ROW_W;
    localparam DELAY = 12;  // lookahead register to the accumulate stage
    localparam [5:0] HOLD = 6'd48;
    localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};

    genvar way;
    genvar lane;
    genvar entry;
    integer                   index;

    // WAY STATE
    wire    [       WAYS-1:0] tag_valid;
    wire    [     WAYS*5-1:0] tag_cell;
    wire    [     WAYS*5-1:0] tag_row;
    wire    [     WAYS*5-1:0] data_cell;
    wire    [     WAYS*5-1:0] data_row;
    wire    [       WAYS-1:0] dirty;
    wire    [       WAYS-1:0] pend;
    wire    [     WAYS*2-1:0] uses;
    wire    [       WAYS-1:0] idle_full;
    wire    [     WAYS*2-1:0] rank;
    wire    [     WAYS*4-1:0] age;
    wire    [WAYS*LINE_W-1:0] line;

    // Way-indexed reads see four ways, the fourth empty, so no index passes the end.
    wire    [        4*5-1:0] tag_cell_pad = {5'd0, tag_cell};
    wire    [        4*5-1:0] tag_row_pad = {5'd0, tag_row};
    wire    [        4*5-1:0] data_cell_pad = {5'd0, data_cell};
    wire    [        4*5-1:0] data_row_pad = {5'd0, data_row};
    wire    [            3:0] dirty_pad = {1'b0, dirty};
    wire    [        4*2-1:0] rank_pad = {2'd3, rank};
    wire    [   4*LINE_W-1:0] line_pad = {{LINE_W{1'b0}}, line};

    // LOOKAHEAD
    wire                      mine = la_offset[3] == PARITY;
    wire    [            4:0] la_row = la_offset[8:4];
    wire                      start = la_start && mine;
    wire                      alloc = start && la_valid;

    reg     [       WAYS-1:0] hit;
    reg     [            1:0] hit_way;
    reg     [            1:0] victim;

    always @(*) begin
        hit_way = 2'd0;
        victim  = 2'd0;
        for (index = 0; index < WAYS; index = index + 1) begin
            hit[index] = tag_valid[index] && tag_cell[index*5+:5] == la_cell &&
                tag_row[index*5+:5] == la_row;
            if (hit[index]) begin
                hit_way = index[1:0];
            end
            if (rank[index*2+:2] == 2'd2) begin
                victim = index[1:0];
            end
        end
    end

    wire       miss = alloc && !(|hit);
    wire [1:0] way_new = (|hit) ? hit_way : victim;

    reg        cur_alloc_reg;
    reg  [1:0] cur_way_reg;

    wire       row_alloc = start ? alloc : cur_alloc_reg;
    wire [1:0] row_way = start ? way_new : cur_way_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            cur_alloc_reg <= 1'b0;
            cur_way_reg   <= 2'd0;
        end else if (start) begin
            cur_alloc_reg <= alloc;
            cur_way_reg   <= way_new;
        end
    end


    // DECISIONS TO THE ACCUMULATE STAGE
    localparam DEC_W = 7;
    reg [DEC_W-1:0] dec_reg[0:DELAY-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < DELAY; index = index + 1) begin
                dec_reg[index] <= {DEC_W{1'b0}};
            end
        end else begin
            dec_reg[0] <= {mine && row_alloc, la_end && mine && row_alloc, row_way, la_offset[2:0]};
            for (index = 1; index < DELAY; index = index + 1) begin
                dec_reg[index] <= dec_reg[index-1];
            end
        end
    end

    wire d_valid = dec_reg[DELAY-1][6];
    wire d_end = dec_reg[DELAY-1][5];
    wire [1:0] d_way = dec_reg[DELAY-1][4:3];
    wire [2:0] d_entry = dec_reg[DELAY-1][2:0];

    // SELECT COPIES
    // Every lane reads and writes its entries through its own copies of the way and entry, which
    // cuts the load on each select bit. The first and forward selects of the low half are copied
    // the same way, a cycle ahead. The block is kept so that synthesis does not merge them.
    reg [1:0] low_way_reg[0:LANES-1];  // with the sample in the first accumulate stage
    reg [2:0] low_entry_reg[0:LANES-1];
    reg [1:0] row_way_reg[0:LANES-1];
    reg [2:0] row_entry_reg[0:LANES-1];
    reg [1:0] write_way_reg[0:LANES-1];  // with the sample in the second accumulate stage
    reg [2:0] write_entry_reg[0:LANES-1];
    reg [LANES-1:0] low_forward_reg;  // the sample ahead writes the entry of this one
    reg [LANES-1:0] high_forward_reg;
    reg [LANES-1:0] first_reg;  // the sample in the first accumulate stage starts from zero
    reg [LANES-1:0] low_stored_reg;  // its low half is read from the line
    reg [LANES-1:0] low_ahead_reg;  // its low half is the sum of the sample ahead

    // The forward match is taken a stage early, between the decisions of the two samples.
    wire x1_op = x1_valid && d_valid;
    wire forward_next = x1_op && dec_reg[DELAY-2][4:0] == dec_reg[DELAY-1][4:0];

    (* keep *)
    always @(posedge clk) begin
        for (index = 0; index < LANES; index = index + 1) begin
            low_way_reg[index]      <= dec_reg[DELAY-2][4:3];
            low_entry_reg[index]    <= dec_reg[DELAY-2][2:0];
            row_way_reg[index]      <= dec_reg[DELAY-2][4:3];
            row_entry_reg[index]    <= dec_reg[DELAY-2][2:0];
            write_way_reg[index]    <= d_way;
            write_entry_reg[index]  <= d_entry;
            low_forward_reg[index]  <= forward_next;
            high_forward_reg[index] <= low_forward_reg[index] && !first_reg[index];
            first_reg[index]        <= x0_first;
            low_stored_reg[index]   <= !x0_first && !forward_next;
            low_ahead_reg[index]    <= !x0_first && forward_next;
        end
    end

    // ACCUMULATE, LOW HALVES
    reg s_valid_reg;
    reg s_end_reg;
    reg [1:0] s_way_reg;
    reg [LANES*HALF_W-1:0] s_sum_low_reg;
    reg [LANES-1:0] s_carry_reg;
    reg [LANES*HALF_W-1:0] s_high_reg;
    reg [LANES-1:0] s_over_reg;
    reg [LANES-1:0] s_nonzero_reg;

    reg t_valid_reg;
    reg [LANES*ACC_W-1:0] t_result_reg;
    reg [LANES-1:0] t_clamp_reg;
    reg [LANES-1:0] t_over_reg;

    // The previous sample can hit the same entry across a slot boundary, so its low half is
    // taken from the pipeline and a saturation there forces this sum to the top.

    wire [LANES*HALF_W-1:0] low_old;
    wire [LANES*(HALF_W+1)-1:0] low_sum;
    reg [HALF_W-1:0] high_old_reg[0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_low
            wire [1:0] way_low = low_way_reg[lane];
            wire [2:0] entry_low = low_entry_reg[lane];
            wire [1:0] way_row = row_way_reg[lane];
            wire [2:0] entry_row = row_entry_reg[lane];
            wire [HALF_W-1:0] stored = line_pad[way_low*LINE_W+lane*ROW_W+entry_low*ACC_W+:HALF_W];

            // The high half is taken here, ahead of the high sum. When the sample ahead writes the
            // same entry in this cycle, the next stage takes its result instead.
            always @(posedge clk) begin
                high_old_reg[lane] <= first_reg[lane] ? {HALF_W{1'b0}} :
                    line_pad[way_row*LINE_W+lane*ROW_W+entry_row*ACC_W+HALF_W+:HALF_W];
            end

            assign low_old[lane*HALF_W+:HALF_W] =
                ({HALF_W{low_ahead_reg[lane]}} & s_sum_low_reg[lane*HALF_W+:HALF_W])
                | ({HALF_W{low_stored_reg[lane]}} & stored);
            assign low_sum[lane*(HALF_W+1)+:HALF_W+1] =
                {1'b0, low_old[lane*HALF_W+:HALF_W]} +
                {1'b0, x1_value[lane*ACC_W+:HALF_W]} + {{HALF_W{1'b0}}, x1_round[lane]};
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            s_valid_reg <= 1'b0;
            s_end_reg   <= 1'b0;
        end else begin
            s_valid_reg <= x1_op;
            s_end_reg   <= d_end;
        end
    end

    always @(posedge clk) begin
        s_way_reg <= d_way;
        for (index = 0; index < LANES; index = index + 1) begin
            s_sum_low_reg[index*HALF_W+:HALF_W] <= low_sum[index*(HALF_W+1)+:HALF_W];
            s_carry_reg[index] <= low_sum[index*(HALF_W+1)+HALF_W];
            s_high_reg[index*HALF_W+:HALF_W] <= x1_value[index*ACC_W+HALF_W+:HALF_W];
            s_over_reg[index] <= x1_over[index];
            s_nonzero_reg[index] <= x1_over[index] || x1_round[index] ||
                (|x1_value[index*ACC_W+:ACC_W]);
        end
    end

    // ACCUMULATE, HIGH HALVES AND SATURATION
    wire [     LANES*ACC_W-1:0] result;
    wire [WAYS*LANES*ACC_W-1:0] way_result;
    wire [           LANES-1:0] over;
    wire [           LANES-1:0] clamp;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_high
            wire [HALF_W:0] high_in = {1'b0, s_high_reg[lane*HALF_W+:HALF_W]};
            wire [HALF_W:0] carry_in = {{HALF_W{1'b0}}, s_carry_reg[lane]};

            // The forwarded and the stored high half are each summed, and the forward select
            // follows the two carry chains, which keeps its register off their heads. The sums
            // are kept so that synthesis does not share one adder under the select.
            (* keep *)
            wire [HALF_W:0] forward_sum =
                {1'b0, t_result_reg[lane*ACC_W+HALF_W+:HALF_W]} + high_in + carry_in;
            (* keep *)
            wire [HALF_W:0] stored_sum = {1'b0, high_old_reg[lane]} + high_in + carry_in;
            wire [HALF_W:0] high_sum = high_forward_reg[lane] ? forward_sum : stored_sum;
            wire was_full = high_forward_reg[lane] && t_over_reg[lane];

            assign over[lane] = s_over_reg[lane] || was_full || high_sum[HALF_W];
            assign clamp[lane] = s_over_reg[lane] ||
                (was_full ? s_nonzero_reg[lane] : high_sum[HALF_W]);
            assign result[lane*ACC_W+:ACC_W] = over[lane] ? ACC_MAX :
                {high_sum[HALF_W-1:0], s_sum_low_reg[lane*HALF_W+:HALF_W]};

            // Every way writes its entries from its own copy of the saturated result, so no
            // result bit drives all 24 entries of the lane. The copies are marked dont_touch
            // because synthesis would otherwise merge them.
            for (way = 0; way < WAYS; way = way + 1) begin : g_copy
                (* dont_touch *)
                wire [ACC_W-1:0] copy = over[lane] ? ACC_MAX :
                    {high_sum[HALF_W-1:0], s_sum_low_reg[lane*HALF_W+:HALF_W]};

                assign way_result[(way*LANES+lane)*ACC_W+:ACC_W] = copy;
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            t_valid_reg <= 1'b0;
            t_clamp_reg <= {LANES{1'b0}};
        end else begin
            t_valid_reg <= s_valid_reg;
            t_clamp_reg <= s_valid_reg ? clamp : {LANES{1'b0}};
        end
    end

    always @(posedge clk) begin
        t_result_reg <= result;
        t_over_reg   <= over;
    end

    assign x2_valid  = t_valid_reg;
    assign x2_result = t_result_reg;
    assign x2_clamp  = t_clamp_reg;

    // BANK OPERATION CHOICE
    // Pending loads go strictly in allocation order, each after the write-back of the row that
    // its way held, so a load never reads a row whose newer copy is still waiting in a way.
    // The head is the oldest pending way, the highest index among equal ages. Every pair of ways
    // is compared at once, which keeps a chain of compares off the grant path.
    reg     [1:0] head;
    reg           head_valid;
    reg     [1:0] flush_way;
    reg           flush_valid;
    reg           oldest;
    integer       other;

    always @(*) begin
        head        = 2'd0;
        head_valid  = 1'b0;
        flush_way   = 2'd0;
        flush_valid = 1'b0;
        for (index = WAYS - 1; index >= 0; index = index - 1) begin
            oldest = pend[index];
            for (other = 0; other < WAYS; other = other + 1) begin
                if (other > index && pend[other] && age[index*4+:4] <= age[other*4+:4]) begin
                    oldest = 1'b0;
                end
                if (other < index && pend[other] && age[index*4+:4] < age[other*4+:4]) begin
                    oldest = 1'b0;
                end
            end
            if (oldest) begin
                head       = index[1:0];
                head_valid = 1'b1;
            end
            if (dirty[index] && !pend[index] && uses[index*2+:2] == 2'd0 && idle_full[index]) begin
                flush_way   = index[1:0];
                flush_valid = 1'b1;
            end
        end
    end

    wire       write_back = head_valid ? dirty_pad[head] : flush_valid;
    wire [1:0] op_way = head_valid ? head : flush_way;
    wire [4:0] op_cell = write_back ? data_cell_pad[op_way*5+:5] : tag_cell_pad[op_way*5+:5];
    wire [4:0] op_row = write_back ? data_row_pad[op_way*5+:5] : tag_row_pad[op_way*5+:5];

    assign op_valid = head_valid || flush_valid;
    assign op_we    = write_back;
    assign op_bank  = op_cell[1:0];
    assign op_addr  = {op_cell[4:2], op_row};

    wire       load_grant = op_grant && !write_back;
    wire       wb_grant = op_grant && write_back;

    // LOAD AND WRITE-BACK DATA
    reg        load_access_reg;
    reg        load_data_reg;
    reg  [1:0] load_access_way_reg;
    reg  [1:0] load_data_way_reg;
    reg  [1:0] wb_way_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            load_access_reg <= 1'b0;
            load_data_reg   <= 1'b0;
        end else begin
            load_access_reg <= load_grant;
            load_data_reg   <= load_access_reg;
        end
    end

    always @(posedge clk) begin
        load_access_way_reg <= op_way;
        load_data_way_reg   <= load_access_way_reg;
        if (wb_grant) begin
            wb_way_reg <= op_way;
        end
    end

    assign wb_data = line_pad[wb_way_reg*LINE_W+:LINE_W];

    // LINES
    generate
        for (way = 0; way < WAYS; way = way + 1) begin : g_way
            for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
                for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
                    localparam BASE = lane * ROW_W + entry * ACC_W;
                    reg [ACC_W-1:0] value_reg;

                    always @(posedge clk) begin
                        if (load_data_reg && load_data_way_reg == way) begin
                            value_reg <= ld_data[BASE+:ACC_W];
                        end else if (s_valid_reg && write_way_reg[lane] == way
                            && write_entry_reg[lane] == entry) begin
                            value_reg <= way_result[(way*LANES+lane)*ACC_W+:ACC_W];
                        end
                    end

                    assign line[way*LINE_W+BASE+:ACC_W] = value_reg;
                end
            end
        end
    endgenerate

    // WAY BOOKKEEPING
    generate
        for (way = 0; way < WAYS; way = way + 1) begin : g_state
            localparam [1:0] WAY_ID = way;

            reg        tag_valid_reg;
            reg  [4:0] tag_cell_reg;
            reg  [4:0] tag_row_reg;
            reg  [4:0] data_cell_reg;
            reg  [4:0] data_row_reg;
            reg        dirty_reg;
            reg        pend_reg;
            reg  [1:0] uses_reg;
            reg  [5:0] idle_reg;
            reg  [1:0] rank_reg;
            reg  [3:0] age_reg;

            wire       use_now = alloc && way_new == WAY_ID;
            wire       use_done = s_end_reg && s_way_reg == WAY_ID;
            wire       update = s_valid_reg && s_way_reg == WAY_ID;
            wire       chosen = op_way == WAY_ID;
            wire [1:0] rank_used = rank_pad[way_new*2+:2];

            always @(posedge clk) begin
                if (!rst_n) begin
                    tag_valid_reg <= 1'b0;
                    tag_cell_reg  <= 5'd0;
                    tag_row_reg   <= 5'd0;
                    data_cell_reg <= 5'd0;
                    data_row_reg  <= 5'd0;
                    dirty_reg     <= 1'b0;
                    pend_reg      <= 1'b0;
                    uses_reg      <= 2'd0;
                    idle_reg      <= 6'd0;
                    rank_reg      <= WAY_ID;
                    age_reg       <= 4'd0;
                end else begin
                    if (miss && victim == WAY_ID) begin
                        tag_valid_reg <= 1'b1;
                        tag_cell_reg  <= la_cell;
                        tag_row_reg   <= la_row;
                        pend_reg      <= 1'b1;
                        age_reg       <= 4'd0;
                    end else begin
                        if (load_grant && chosen) begin
                            pend_reg      <= 1'b0;
                            data_cell_reg <= tag_cell_reg;
                            data_row_reg  <= tag_row_reg;
                        end
                        if (pend_reg && age_reg != 4'hF) begin
                            age_reg <= age_reg + 4'd1;
                        end
                    end

                    dirty_reg <= update || (dirty_reg && !(wb_grant && chosen));
                    uses_reg  <= uses_reg + {1'b0, use_now} - {1'b0, use_done};

                    if (update) begin
                        idle_reg <= 6'd0;
                    end else if (uses_reg == 2'd0 && idle_reg != HOLD) begin
                        idle_reg <= idle_reg + 6'd1;
                    end

                    if (alloc) begin
                        if (use_now) begin
                            rank_reg <= 2'd0;
                        end else if (rank_reg < rank_used) begin
                            rank_reg <= rank_reg + 2'd1;
                        end
                    end
                end
            end

            assign tag_valid[way]      = tag_valid_reg;
            assign tag_cell[way*5+:5]  = tag_cell_reg;
            assign tag_row[way*5+:5]   = tag_row_reg;
            assign data_cell[way*5+:5] = data_cell_reg;
            assign data_row[way*5+:5]  = data_row_reg;
            assign dirty[way]          = dirty_reg;
            assign pend[way]           = pend_reg;
            assign uses[way*2+:2]      = uses_reg;
            assign idle_full[way]      = idle_reg == HOLD;
            assign rank[way*2+:2]      = rank_reg;
            assign age[way*4+:4]       = age_reg;
        end
    endgenerate

endmodule

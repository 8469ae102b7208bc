// Carrier NCO and wipe-off of sixteen samples per cycle
`include "brq_defs.vh"

module brq_fold_wipe #(
    parameter SIDE_W = 11
) (
    input wire clk,
    input wire rst_n,
    input wire squash,

    // LANE PHASE OFFSETS
    input  wire                  prep_valid,
    input  wire [`BRQ_FCW_W-1:0] prep_fcw,
    output wire                  prep_done,

    // QUARTER WORDS
    input wire                      block_start,
    input wire                      s_valid,
    input wire [`BRQ_QUARTER_W-1:0] s_data,
    input wire [        SIDE_W-1:0] s_side,

    // QUARTER IN THE LAST STAGE IN THE NEXT CYCLE
    output wire              look_next_valid,
    output wire [SIDE_W-1:0] look_next_side,

    // WIPED SAMPLES
    output wire                                   m_valid,
    output wire [                     SIDE_W-1:0] m_side,
    output wire [`BRQ_WIPE_LANES*`BRQ_WIPE_W-1:0] m_yi,
    output wire [`BRQ_WIPE_LANES*`BRQ_WIPE_W-1:0] m_yq
);

    localparam LANES = `BRQ_WIPE_LANES;
    localparam QUARTER_W = `BRQ_QUARTER_W;
    localparam HALF_W = 16;
    localparam LANE_IDX_W = 4;
    localparam INDEX_W = 6;
    localparam TRIG_W = 4;
    localparam Y_W = `BRQ_WIPE_W;
    localparam [LANE_IDX_W-1:0] LAST_LANE = {LANE_IDX_W{1'b1}};

    // LANE OFFSETS
    // Offset j is j FCW modulo 2^32, built by repeated addition with the high half one cycle
    // behind the low half. Lane 0 has offset zero and no register.
    reg [31:0] fcw_reg;
    reg prep_busy_reg;
    reg prep_done_reg;
    reg [LANE_IDX_W-1:0] prep_lane_reg;
    reg [HALF_W-1:0] prep_low_reg;
    reg [HALF_W-1:0] prep_high_reg;
    reg prep_carry_reg;
    reg prep_high_valid_reg;
    reg [LANE_IDX_W-1:0] prep_high_lane_reg;
    reg [HALF_W-1:0] offset_low_reg[1:LANES-1];
    reg [HALF_W-1:0] offset_high_reg[1:LANES-1];

    wire [HALF_W:0] prep_low_sum = {1'b0, prep_low_reg} + {1'b0, fcw_reg[HALF_W-1:0]};
    wire [HALF_W-1:0] prep_high_sum = prep_high_reg + fcw_reg[31:HALF_W]
        + {{(HALF_W - 1) {1'b0}}, prep_carry_reg};

    always @(posedge clk) begin
        if (!rst_n) begin
            fcw_reg             <= 32'd0;
            prep_busy_reg       <= 1'b0;
            prep_done_reg       <= 1'b0;
            prep_lane_reg       <= {LANE_IDX_W{1'b0}};
            prep_low_reg        <= {HALF_W{1'b0}};
            prep_high_reg       <= {HALF_W{1'b0}};
            prep_carry_reg      <= 1'b0;
            prep_high_valid_reg <= 1'b0;
            prep_high_lane_reg  <= {LANE_IDX_W{1'b0}};
        end else if (prep_valid) begin
            fcw_reg             <= prep_fcw;
            prep_busy_reg       <= 1'b1;
            prep_done_reg       <= 1'b0;
            prep_lane_reg       <= {{(LANE_IDX_W - 1) {1'b0}}, 1'b1};
            prep_low_reg        <= {HALF_W{1'b0}};
            prep_high_reg       <= {HALF_W{1'b0}};
            prep_carry_reg      <= 1'b0;
            prep_high_valid_reg <= 1'b0;
        end else begin
            if (prep_busy_reg) begin
                prep_low_reg   <= prep_low_sum[HALF_W-1:0];
                prep_carry_reg <= prep_low_sum[HALF_W];
                prep_lane_reg  <= prep_lane_reg + 1'b1;
                if (prep_lane_reg == LAST_LANE) begin
                    prep_busy_reg <= 1'b0;
                end
            end
            prep_high_valid_reg <= prep_busy_reg;
            prep_high_lane_reg  <= prep_lane_reg;
            if (prep_high_valid_reg) begin
                prep_high_reg <= prep_high_sum;
                if (prep_high_lane_reg == LAST_LANE) begin
                    prep_done_reg <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (prep_busy_reg) begin
            offset_low_reg[prep_lane_reg] <= prep_low_sum[HALF_W-1:0];
        end
        if (prep_high_valid_reg) begin
            offset_high_reg[prep_high_lane_reg] <= prep_high_sum;
        end
    end

    // BLOCK NCO
    // The phase of the quarter's first sample steps by 16 FCW. Its low half is used in the
    // first stage and its high half one cycle later, so the carry is registered between them.
    reg  [       HALF_W-1:0] nco_low_reg;
    reg  [       HALF_W-1:0] nco_high_reg;
    reg                      nco_carry_reg;

    wire [       HALF_W-1:0] step_low = {fcw_reg[11:0], 4'b0000};
    wire [       HALF_W-1:0] step_high = fcw_reg[27:12];
    wire [         HALF_W:0] nco_low_sum = {1'b0, nco_low_reg} + {1'b0, step_low};
    wire                     unused_fcw = ^fcw_reg[31:28];

    // STAGE REGISTERS
    reg                      lane_valid_reg;
    reg  [    QUARTER_W-1:0] lane_data_reg;
    reg  [       SIDE_W-1:0] lane_side_reg;
    reg  [        LANES-1:0] lane_carry_reg;

    reg                      index_valid_reg;
    reg  [    QUARTER_W-1:0] index_data_reg;
    reg  [       SIDE_W-1:0] index_side_reg;
    reg  [LANES*INDEX_W-1:0] index_reg;

    reg                      trig_valid_reg;
    reg  [    QUARTER_W-1:0] trig_data_reg;
    reg  [       SIDE_W-1:0] trig_side_reg;
    reg  [ LANES*TRIG_W-1:0] cos_reg;
    reg  [ LANES*TRIG_W-1:0] sin_reg;

    reg                      out_valid_reg;
    reg  [       SIDE_W-1:0] out_side_reg;
    reg  [    LANES*Y_W-1:0] yi_reg;
    reg  [    LANES*Y_W-1:0] yq_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            nco_low_reg   <= {HALF_W{1'b0}};
            nco_high_reg  <= {HALF_W{1'b0}};
            nco_carry_reg <= 1'b0;
        end else if (block_start) begin
            nco_low_reg   <= {HALF_W{1'b0}};
            nco_high_reg  <= {HALF_W{1'b0}};
            nco_carry_reg <= 1'b0;
        end else begin
            if (s_valid) begin
                nco_low_reg   <= nco_low_sum[HALF_W-1:0];
                nco_carry_reg <= nco_low_sum[HALF_W];
            end
            if (lane_valid_reg) begin
                nco_high_reg <= nco_high_reg + step_high + {{(HALF_W - 1) {1'b0}}, nco_carry_reg};
            end
        end
    end

    // VALID PIPELINE
    wire trig_valid_next = rst_n && !squash && index_valid_reg;

    always @(posedge clk) begin
        if (!rst_n || squash) begin
            lane_valid_reg  <= 1'b0;
            index_valid_reg <= 1'b0;
            trig_valid_reg  <= 1'b0;
            out_valid_reg   <= 1'b0;
        end else begin
            lane_valid_reg  <= s_valid;
            index_valid_reg <= lane_valid_reg;
            trig_valid_reg  <= index_valid_reg;
            out_valid_reg   <= trig_valid_reg;
        end
    end

    always @(posedge clk) begin
        lane_data_reg  <= s_data;
        lane_side_reg  <= s_side;
        index_data_reg <= lane_data_reg;
        index_side_reg <= lane_side_reg;
        trig_data_reg  <= index_data_reg;
        trig_side_reg  <= index_side_reg;
        out_side_reg   <= trig_side_reg;
    end

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [HALF_W-1:0] offset_low;
            wire [HALF_W-1:0] offset_high;

            if (lane == 0) begin : g_first
                assign offset_low  = {HALF_W{1'b0}};
                assign offset_high = {HALF_W{1'b0}};
            end else begin : g_rest
                assign offset_low  = offset_low_reg[lane];
                assign offset_high = offset_high_reg[lane];
            end

            // LANE CARRY
            wire [HALF_W:0] low_sum = {1'b0, nco_low_reg} + {1'b0, offset_low};

            // PHASE INDEX
            wire [HALF_W-1:0] high_sum = nco_high_reg + offset_high
                + {{(HALF_W - 1) {1'b0}}, lane_carry_reg[lane]};
            wire unused_high_sum = ^high_sum[HALF_W-INDEX_W-1:0];

            // TABLE
            wire [TRIG_W-1:0] cos_value;
            wire [TRIG_W-1:0] sin_value;

            brq_fold_trig u_trig (
                .index    (index_reg[lane*INDEX_W+:INDEX_W]),
                .cos_value(cos_value),
                .sin_value(sin_value)
            );

            // PRODUCTS
            // A 2-bit sample has its sign in the upper bit and magnitude 3 in the lower bit.
            wire [1:0] code_i = trig_data_reg[4*lane+:2];
            wire [1:0] code_q = trig_data_reg[4*lane+2+:2];
            wire signed [Y_W-1:0] cos_wide = {
                {(Y_W - TRIG_W) {cos_reg[lane*TRIG_W+TRIG_W-1]}}, cos_reg[lane*TRIG_W+:TRIG_W]
            };
            wire signed [Y_W-1:0] sin_wide = {
                {(Y_W - TRIG_W) {sin_reg[lane*TRIG_W+TRIG_W-1]}}, sin_reg[lane*TRIG_W+:TRIG_W]
            };
            wire signed [Y_W-1:0] cos_i = code_i[0] ? cos_wide + (cos_wide <<< 1) : cos_wide;
            wire signed [Y_W-1:0] sin_i = code_i[0] ? sin_wide + (sin_wide <<< 1) : sin_wide;
            wire signed [Y_W-1:0] cos_q = code_q[0] ? cos_wide + (cos_wide <<< 1) : cos_wide;
            wire signed [Y_W-1:0] sin_q = code_q[0] ? sin_wide + (sin_wide <<< 1) : sin_wide;
            wire signed [Y_W-1:0] i_cos = code_i[1] ? -cos_i : cos_i;
            wire signed [Y_W-1:0] i_sin = code_i[1] ? -sin_i : sin_i;
            wire signed [Y_W-1:0] q_cos = code_q[1] ? -cos_q : cos_q;
            wire signed [Y_W-1:0] q_sin = code_q[1] ? -sin_q : sin_q;

            always @(posedge clk) begin
                lane_carry_reg[lane]             <= low_sum[HALF_W];
                index_reg[lane*INDEX_W+:INDEX_W] <= high_sum[HALF_W-1:HALF_W-INDEX_W];
                cos_reg[lane*TRIG_W+:TRIG_W]     <= cos_value;
                sin_reg[lane*TRIG_W+:TRIG_W]     <= sin_value;
                yi_reg[lane*Y_W+:Y_W]            <= i_cos + q_sin;
                yq_reg[lane*Y_W+:Y_W]            <= q_cos - i_sin;
            end
        end
    endgenerate

    assign prep_done       = prep_done_reg;
    assign look_next_valid = trig_valid_next;
    assign look_next_side  = index_side_reg;
    assign m_valid         = out_valid_reg;
    assign m_side          = out_side_reg;
    assign m_yi            = yi_reg;
    assign m_yq            = yq_reg;

endmodule

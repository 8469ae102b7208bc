// Chain source: block readout in lane order, normalization shift and slot tags
`include "brq_defs.vh"

module brq_fold_out (
    input wire clk,
    input wire rst_n,

    // FIRST GROUP OF THE HEAD BLOCK
    input  wire pre_start,
    input  wire pre_buf,
    input  wire pre_abort,
    output wire pre_busy,
    output wire pre_done,

    // SLOT LAUNCH
    input wire                  launch_valid,
    input wire [`BRQ_TAG_W-1:0] launch_tag,
    input wire                  launch_block,  // block slot with the head block ready
    input wire                  launch_buf,
    input wire [`BRQ_EXP_W-1:0] launch_sf,

    // FOLD BUFFER READS
    // The ports are registered outside, so the reads of the next cycle are given here.
    output wire pre_en_next,
    output wire [`BRQ_FOLD_ROWS_AW-1:0] pre_addr_next,
    output wire out_en_next,
    output wire out_buf_next,
    output wire [`BRQ_FOLD_ROWS_AW-1:0] out_addr_next,
    output wire out_buf,
    output wire out_reading,  // the launched buffer still has reads to come
    input wire [`BRQ_FOLD_ROW_W-1:0] rdata0,
    input wire [`BRQ_FOLD_ROW_W-1:0] rdata1,

    // CHAIN STREAM
    output wire                        m_first,
    output wire                        m_valid,
    output wire [      `BRQ_TAG_W-1:0] m_tag,
    output wire [`BRQ_LANE_DATA_W-1:0] m_data
);

    localparam LANES = `BRQ_LANES;
    localparam F_W = `BRQ_FOLD_W;
    localparam DATA_W = `BRQ_DATA_W;
    localparam GROUP = 4;  // samples of one lane per buffer read
    localparam SAMPLE_W = 2 * F_W;
    localparam GROUP_W = GROUP * SAMPLE_W;
    localparam T_W = 10;
    localparam SHIFT_W = 4;
    localparam [T_W-1:0] SLOT_LEN = `BRQ_SLOT_CYCLES;
    localparam [T_W-1:0] SRC_LAT = `BRQ_SRC_LAT;

    // Readout timing, in cycles T after the launch (launch at T = 0). Lane l of group a
    // (samples 4a to 4a + 3 of the lane) is read at T = 4a - 3 + l for a = 1 to 127; group 0
    // comes from the prefetch. Group a moves to the output registers at the end of
    // T = 2 + 4a, and sample t leaves the shift stage at the end of T = t + 3.
    localparam [T_W-1:0] T_FIRST_READ = 1;
    localparam [T_W-1:0] T_LAST_READ = SLOT_LEN - GROUP;
    localparam [T_W-1:0] T_FIRST_LOAD = SRC_LAT - 2;
    localparam [T_W-1:0] T_FIRST_SHIFT = SRC_LAT - 1;
    localparam [T_W-1:0] T_LAST_MOVE = SLOT_LEN - 2;

    // PREFETCH
    reg pre_busy_reg;
    reg [1:0] pre_lane_reg;
    reg pre_buf_reg;
    reg pre_rsp_reg;
    reg [1:0] pre_rsp_lane_reg;
    reg pre_done_reg;
    reg [LANES*GROUP_W-1:0] first_reg;

    wire [GROUP_W-1:0] pre_rdata = pre_buf_reg ? rdata1[0+:GROUP_W] : rdata0[0+:GROUP_W];

    wire pre_clear = !rst_n || pre_abort;
    wire pre_busy_next = !pre_clear && (pre_start || (pre_busy_reg && pre_lane_reg != 2'd3));
    wire [              1:0] pre_lane_next = (pre_clear || pre_start) ? 2'd0
        : pre_busy_reg ? pre_lane_reg + 1'b1 : pre_lane_reg;

    always @(posedge clk) begin
        pre_busy_reg <= pre_busy_next;
        pre_lane_reg <= pre_lane_next;
        if (pre_clear) begin
            pre_rsp_reg      <= 1'b0;
            pre_rsp_lane_reg <= 2'd0;
            pre_done_reg     <= 1'b0;
            pre_buf_reg      <= 1'b0;
        end else begin
            if (pre_start) begin
                pre_buf_reg <= pre_buf;
            end
            pre_rsp_reg      <= pre_busy_reg;
            pre_rsp_lane_reg <= pre_lane_reg;
            pre_done_reg     <= pre_rsp_reg && pre_rsp_lane_reg == 2'd3;
        end
    end

    always @(posedge clk) begin
        if (pre_rsp_reg) begin
            first_reg[pre_rsp_lane_reg*GROUP_W+:GROUP_W] <= pre_rdata;
        end
    end

    assign pre_en_next = pre_busy_next;
    assign pre_addr_next = {pre_lane_next, 4'd0};
    assign pre_busy = pre_busy_reg || pre_rsp_reg;
    assign pre_done = pre_done_reg;

    // SLOT SEQUENCER
    reg seq_active_reg;
    reg [T_W-1:0] seq_t_reg;
    reg slot_block_reg;
    reg slot_buf_reg;
    reg [SHIFT_W-1:0] slot_shift_reg;
    reg [`BRQ_TAG_W-1:0] slot_tag_reg;

    wire seq_active_next;
    wire [T_W-1:0] seq_t_next;
    wire slot_block_next;
    wire slot_buf_next;

    wire [4:0] read_t = seq_t_reg[4:0] + 5'd3;
    wire [2:0] read_slice = read_t[4:2];
    wire [1:0] read_lane = read_t[1:0];
    wire read_now = seq_active_reg && slot_block_reg && seq_t_reg >= T_FIRST_READ
        && seq_t_reg <= T_LAST_READ;
    wire [8:0] read_t_next = seq_t_next[8:0] + 9'd3;
    wire unused_read_t = ^read_t_next[4:2];
    wire read_next = seq_active_next && slot_block_next && seq_t_next >= T_FIRST_READ
        && seq_t_next <= T_LAST_READ;
    wire move_now = seq_active_reg && seq_t_reg[1:0] == 2'd2 && seq_t_reg > T_FIRST_LOAD
        && seq_t_reg <= T_LAST_MOVE;
    wire first_load = seq_active_reg && seq_t_reg == T_FIRST_LOAD;
    wire shift_start = seq_active_reg && seq_t_reg == T_FIRST_SHIFT;

    // The exponent of a block slot replaces the EXP field of the launched tag.
    reg [`BRQ_TAG_W-1:0] block_tag;

    always @(*) begin
        block_tag               = launch_tag;
        block_tag[`BRQ_TAG_EXP] = launch_sf;
    end

    assign seq_active_next = rst_n && (launch_valid
        || (seq_active_reg && seq_t_reg != T_LAST_MOVE));
    assign seq_t_next = !rst_n ? {T_W{1'b0}} : launch_valid ? {{(T_W - 1) {1'b0}}, 1'b1}
        : seq_active_reg ? seq_t_reg + 1'b1 : seq_t_reg;
    assign slot_block_next = rst_n && (launch_valid ? launch_block : slot_block_reg);
    wire [SHIFT_W-1:0] slot_shift_next = !rst_n ? {SHIFT_W{1'b0}} :
        (launch_valid && launch_block) ? {SHIFT_W{1'b0}} - launch_sf[SHIFT_W-1:0] :
        launch_valid ? {SHIFT_W{1'b0}} : slot_shift_reg;
    assign slot_buf_next = rst_n && (launch_valid ? launch_buf : slot_buf_reg);

    always @(posedge clk) begin
        seq_active_reg <= seq_active_next;
        seq_t_reg      <= seq_t_next;
        slot_block_reg <= slot_block_next;
        slot_buf_reg   <= slot_buf_next;
        slot_shift_reg <= slot_shift_next;
        if (!rst_n) begin
            slot_tag_reg <= {`BRQ_TAG_W{1'b0}};
        end else if (launch_valid) begin
            slot_tag_reg <= launch_block ? block_tag : launch_tag;
        end
    end

    assign out_en_next   = read_next;
    assign out_buf_next  = slot_buf_next;
    assign out_addr_next = {read_t_next[1:0], read_t_next[8:5]};
    assign out_buf       = slot_buf_reg;
    assign out_reading   = seq_active_reg && slot_block_reg && seq_t_reg <= T_LAST_READ;

    // GROUP REGISTERS
    reg                        rsp_valid_reg;
    reg                        rsp_buf_reg;
    reg  [                1:0] rsp_lane_reg;
    reg  [                2:0] rsp_slice_reg;
    reg  [  LANES*GROUP_W-1:0] next_reg;
    reg  [  LANES*GROUP_W-1:0] group_reg;

    wire [`BRQ_FOLD_ROW_W-1:0] rsp_rdata = rsp_buf_reg ? rdata1 : rdata0;

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= read_now;
        end
    end

    always @(posedge clk) begin
        rsp_buf_reg   <= slot_buf_reg;
        rsp_lane_reg  <= read_lane;
        rsp_slice_reg <= read_slice;
        if (rsp_valid_reg) begin
            next_reg[rsp_lane_reg*GROUP_W+:GROUP_W] <= rsp_rdata[rsp_slice_reg*GROUP_W+:GROUP_W];
        end
        if (first_load) begin
            group_reg <= first_reg;
        end else if (move_now) begin
            group_reg <= next_reg;
        end
    end

    // SHIFT STAGE
    // The shift stage keeps its own count and slot fields, because a new launch restarts
    // the sequencer while the last three samples of the previous slot are still to leave.
    reg [T_W-1:0] shift_left_reg;
    reg [1:0] shift_sub_reg;
    reg shift_block_reg;
    reg [SHIFT_W-1:0] shift_amount_reg;
    reg [`BRQ_TAG_W-1:0] shift_tag_reg;
    reg first_out_reg;
    reg valid_out_reg;
    reg [`BRQ_TAG_W-1:0] tag_out_reg;
    reg [`BRQ_LANE_DATA_W-1:0] data_out_reg;

    wire shifting = shift_left_reg != {T_W{1'b0}};
    wire [`BRQ_LANE_DATA_W-1:0] data_next;

    wire [             T_W-1:0] shift_left_next = !rst_n ? {T_W{1'b0}} : shift_start ?
        SLOT_LEN - 1'b1 : shifting ? shift_left_reg - 1'b1 : shift_left_reg;
    wire [                 1:0] shift_sub_next = !rst_n ? 2'd0 : shift_start ? 2'd1 :
        shifting ? shift_sub_reg + 1'b1 : shift_sub_reg;
    wire shift_block_next = rst_n && (shift_start ? slot_block_reg : shift_block_reg);
    wire [SHIFT_W-1:0] shift_amount_next = !rst_n ? {SHIFT_W{1'b0}} :
        shift_start ? slot_shift_reg : shift_amount_reg;

    always @(posedge clk) begin
        shift_left_reg   <= shift_left_next;
        shift_sub_reg    <= shift_sub_next;
        shift_block_reg  <= shift_block_next;
        shift_amount_reg <= shift_amount_next;
        if (!rst_n) begin
            shift_tag_reg <= {`BRQ_TAG_W{1'b0}};
            first_out_reg <= 1'b0;
            valid_out_reg <= 1'b0;
            tag_out_reg   <= {`BRQ_TAG_W{1'b0}};
            data_out_reg  <= {`BRQ_LANE_DATA_W{1'b0}};
        end else begin
            if (shift_start) begin
                shift_tag_reg <= slot_tag_reg;
            end
            first_out_reg <= shift_start;
            valid_out_reg <= shift_start || shifting;
            if (shift_start) begin
                tag_out_reg <= slot_tag_reg;
            end else if (shifting) begin
                tag_out_reg <= shift_tag_reg;
            end
            data_out_reg <= data_next;
        end
    end

    // SAMPLE SELECT
    // The block flag, shift and sample of each lane are registered a cycle ahead, which keeps
    // the sequencer compares off the output registers.
    wire select_start = seq_active_next && seq_t_next == T_FIRST_SHIFT;
    wire select_block = select_start ? slot_block_next :
        shift_left_next != {T_W{1'b0}} && shift_block_next;
    wire [SHIFT_W-1:0] select_amount = select_start ? slot_shift_next : shift_amount_next;
    wire [1:0] select_sub = select_start ? 2'd0 : shift_sub_next;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            reg block_reg;
            reg [SHIFT_W-1:0] amount_reg;
            reg [1:0] sub_reg;

            (* keep *)
            always @(posedge clk) begin
                block_reg  <= select_block;
                amount_reg <= select_amount;
                sub_reg    <= select_sub;
            end

            wire [SAMPLE_W-1:0] sample = group_reg[lane*GROUP_W+sub_reg*SAMPLE_W+:SAMPLE_W];
            wire [  DATA_W-1:0] wide_i = {{(DATA_W - F_W) {sample[F_W-1]}}, sample[0+:F_W]};
            wire [  DATA_W-1:0] wide_q = {{(DATA_W - F_W) {sample[SAMPLE_W-1]}}, sample[F_W+:F_W]};
            wire [  DATA_W-1:0] out_i = block_reg ? wide_i << amount_reg : {DATA_W{1'b0}};
            wire [  DATA_W-1:0] out_q = block_reg ? wide_q << amount_reg : {DATA_W{1'b0}};
            assign data_next[lane*2*DATA_W+:2*DATA_W] = {out_q, out_i};
        end
    endgenerate

    assign m_first = first_out_reg;
    assign m_valid = valid_out_reg;
    assign m_tag   = tag_out_reg;
    assign m_data  = data_out_reg;

endmodule

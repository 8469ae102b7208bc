// Coherent accumulation into a fold buffer and the block exponent
`include "brq_defs.vh"

module brq_fold_acc (
    input wire clk,
    input wire rst_n,
    input wire squash,

    // QUARTER IN THE LAST WIPE STAGE IN THE NEXT CYCLE
    input wire                         look_next_valid,
    input wire [`BRQ_FOLD_ROWS_AW-1:0] look_next_row,
    input wire                         look_next_half,
    input wire                         look_next_first,

    // WIPED SAMPLES
    input wire                                   s_valid,
    input wire [          `BRQ_FOLD_ROWS_AW-1:0] s_row,
    input wire                                   s_half,
    input wire                                   s_first,  // first millisecond of the span
    input wire                                   s_last,   // last millisecond of the span
    input wire                                   s_sigma,  // millisecond is negated
    input wire                                   s_end,    // last quarter of the block
    input wire [`BRQ_WIPE_LANES*`BRQ_WIPE_W-1:0] s_yi,
    input wire [`BRQ_WIPE_LANES*`BRQ_WIPE_W-1:0] s_yq,

    // FOLD BUFFER PORT
    output wire                         ram_en_next,    // port of the next cycle
    output wire                         ram_we_next,
    output wire [`BRQ_FOLD_ROWS_AW-1:0] ram_addr_next,
    output wire [  `BRQ_FOLD_ROW_W-1:0] ram_wdata,
    input  wire [  `BRQ_FOLD_ROW_W-1:0] ram_rdata,

    // BLOCK RESULT
    output wire                  done_valid,
    output wire [`BRQ_EXP_W-1:0] done_sf
);

    localparam LANES = `BRQ_WIPE_LANES;
    localparam Y_W = `BRQ_WIPE_W;
    localparam ROW_W = `BRQ_FOLD_ROWS_AW;
    localparam F_W = `BRQ_FOLD_W;
    localparam CPLX_W = 2 * F_W;
    localparam HALF_ROW_W = LANES * CPLX_W;
    localparam EXP_W = `BRQ_EXP_W;
    localparam BITLEN_W = 4;
    localparam [EXP_W-1:0] FULL_SCALE = `BRQ_DATA_W - 2;  // bit length of a normalized peak

    // A row of 32 samples is read when its first half enters the last wipe stage, summed
    // half by half and written three cycles after the read. Rows start on every other
    // cycle at most, so reads and writes always fall on opposite cycles. The port is
    // registered outside, so its reads and writes are decided a cycle ahead.
    wire                  read_next = look_next_valid && !look_next_half && !look_next_first;

    // SUM STAGE
    reg                   sum_valid_reg;
    reg  [     ROW_W-1:0] sum_row_reg;
    reg                   sum_last_reg;
    reg                   sum_end_reg;
    reg  [HALF_ROW_W-1:0] sum_reg;
    reg  [HALF_ROW_W-1:0] first_half_reg;
    reg  [HALF_ROW_W-1:0] old_high_reg;

    wire [HALF_ROW_W-1:0] old_half = s_half ? old_high_reg : ram_rdata[0+:HALF_ROW_W];
    wire [HALF_ROW_W-1:0] sum_next;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [F_W-1:0] old_i = s_first ? {F_W{1'b0}} : old_half[lane*CPLX_W+:F_W];
            wire [F_W-1:0] old_q = s_first ? {F_W{1'b0}} : old_half[lane*CPLX_W+F_W+:F_W];
            wire [F_W-1:0] y_i = {{(F_W - Y_W) {s_yi[lane*Y_W+Y_W-1]}}, s_yi[lane*Y_W+:Y_W]};
            wire [F_W-1:0] y_q = {{(F_W - Y_W) {s_yq[lane*Y_W+Y_W-1]}}, s_yq[lane*Y_W+:Y_W]};
            assign sum_next[lane*CPLX_W+:F_W]     = s_sigma ? old_i - y_i : old_i + y_i;
            assign sum_next[lane*CPLX_W+F_W+:F_W] = s_sigma ? old_q - y_q : old_q + y_q;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n || squash) begin
            sum_valid_reg <= 1'b0;
            sum_last_reg  <= 1'b0;
            sum_end_reg   <= 1'b0;
        end else begin
            sum_valid_reg <= s_valid;
            sum_last_reg  <= s_valid && s_last;
            sum_end_reg   <= s_valid && s_end;
        end
    end

    always @(posedge clk) begin
        if (s_valid) begin
            sum_reg     <= sum_next;
            sum_row_reg <= s_row;
        end
        if (s_valid && !s_half) begin
            old_high_reg <= ram_rdata[HALF_ROW_W+:HALF_ROW_W];
        end
        if (s_valid && s_half) begin
            first_half_reg <= sum_reg;
        end
    end

    // ROW WRITE
    wire             write_next = rst_n && !squash && s_valid && s_half;
    wire [ROW_W-1:0] sum_row_next = s_valid ? s_row : sum_row_reg;

    assign ram_en_next   = read_next || write_next;
    assign ram_we_next   = write_next;
    assign ram_addr_next = write_next ? sum_row_next : look_next_row;
    assign ram_wdata     = {sum_reg, first_half_reg};

    // PEAK BITS
    // The bit length of the largest magnitude equals the bit length of the OR of all
    // magnitudes, so the normalization needs no compare.
    reg     [  F_W-1:0] part_reg;
    reg                 part_valid_reg;
    reg                 part_end_reg;
    reg     [  F_W-1:0] peak_bits_reg;
    reg                 peak_end_reg;
    reg                 done_reg;
    reg     [EXP_W-1:0] sf_reg;

    reg     [  F_W-1:0] part_next;
    integer             part_index;

    always @(*) begin
        part_next = {F_W{1'b0}};
        for (part_index = 0; part_index < 2 * LANES; part_index = part_index + 1) begin
            part_next = part_next | magnitude(sum_reg[part_index*F_W+:F_W]);
        end
    end

    function [F_W-1:0] magnitude;
        input [F_W-1:0] value;
        begin
            magnitude = value[F_W-1] ? (~value + 1'b1) : value;
        end
    endfunction

    reg     [BITLEN_W-1:0] bit_length;
    integer                bit_index;

    always @(*) begin
        bit_length = {BITLEN_W{1'b0}};
        for (bit_index = 0; bit_index < F_W; bit_index = bit_index + 1) begin
            if (peak_bits_reg[bit_index]) begin
                bit_length = bit_index[BITLEN_W-1:0] + 1'b1;
            end
        end
    end

    wire [EXP_W-1:0] sf_next = (bit_length == {BITLEN_W{1'b0}}) ? {EXP_W{1'b0}}
        : {{(EXP_W - BITLEN_W) {1'b0}}, bit_length} - FULL_SCALE;

    always @(posedge clk) begin
        if (!rst_n || squash) begin
            part_reg       <= {F_W{1'b0}};
            part_valid_reg <= 1'b0;
            part_end_reg   <= 1'b0;
            peak_bits_reg  <= {F_W{1'b0}};
            peak_end_reg   <= 1'b0;
            done_reg       <= 1'b0;
            sf_reg         <= {EXP_W{1'b0}};
        end else begin
            part_reg       <= part_next;
            part_valid_reg <= sum_valid_reg && sum_last_reg;
            part_end_reg   <= sum_end_reg;
            peak_end_reg   <= part_end_reg;
            done_reg       <= peak_end_reg;
            if (peak_end_reg) begin
                sf_reg        <= sf_next;
                peak_bits_reg <= {F_W{1'b0}};
            end else if (part_valid_reg) begin
                peak_bits_reg <= peak_bits_reg | part_reg;
            end
        end
    end

    assign done_valid = done_reg;
    assign done_sf    = sf_reg;

endmodule

// Sign sequences with the fold lookup and the validation range check
`include "brq_defs.vh"

module brq_code_sign (
    input wire clk,
    input wire rst_n,

    // TABLE WRITES FROM THE LOADER
    input wire                   table_base_we,
    input wire                   table_sign_lo_we,
    input wire                   table_sign_hi_we,
    input wire [`BRQ_CODE_W-1:0] table_code,
    input wire [`BRQ_AXI_DW-1:0] table_data,

    // FOLD LOOKUP
    input  wire                    sign_req_valid,
    input  wire [ `BRQ_CODE_W-1:0] sign_req_code,
    input  wire [`BRQ_EPOCH_W-1:0] sign_req_epoch,
    output wire                    sign_rsp_valid,
    output wire                    sign_rsp_bit,

    // VALIDATION RANGE CHECK
    input  wire                      sgn_chk_valid,
    input  wire [   `BRQ_CODE_W-1:0] sgn_chk_code,
    input  wire [  `BRQ_EPOCH_W-1:0] sgn_chk_epoch,
    input  wire [`BRQ_WIN_LEN_W-1:0] sgn_chk_len,
    output wire                      sgn_chk_rsp_valid,
    output wire                      sgn_chk_ok
);

    localparam SIGN_BITS = 2 * `BRQ_AXI_DW;
    localparam OFFSET_W = 7;
    localparam HIGH_W = `BRQ_EPOCH_W - OFFSET_W;
    localparam LEN_W = `BRQ_WIN_LEN_W;
    localparam ROW_GROUPS = 4;
    localparam GROUP_BITS = SIGN_BITS / ROW_GROUPS;
    localparam GROUP_W = $clog2(GROUP_BITS);
    localparam HALF_BITS = GROUP_BITS / 2;
    localparam CODES_PER_EPOCH = 4;  // codes served by each copy of the lookup epoch
    localparam EPOCH_COPIES = `BRQ_NCODE / CODES_PER_EPOCH;

    reg [`BRQ_EPOCH_W-1:0] base_reg            [0:`BRQ_NCODE-1];
    reg [   SIGN_BITS-1:0] sign_reg            [0:`BRQ_NCODE-1];

    reg                    look_valid_reg;
    reg                    sign_valid_reg;
    reg                    sign_bit_reg;

    reg                    check_valid_reg;
    reg [ `BRQ_CODE_W-1:0] check_low_code_reg;
    reg [ `BRQ_CODE_W-1:0] check_high_code_reg;
    reg [    OFFSET_W-1:0] check_low_reg;
    reg [      HIGH_W-1:0] check_high_reg;
    reg [       LEN_W-1:0] check_len_reg;
    reg                    check_rsp_valid_reg;
    reg                    check_ok_reg;

    // TABLE WRITES
    always @(posedge clk) begin
        if (table_base_we) begin
            base_reg[table_code] <= table_data[`BRQ_EPOCH_W-1:0];
        end
        if (table_sign_lo_we) begin
            sign_reg[table_code][`BRQ_AXI_DW-1:0] <= table_data;
        end
        if (table_sign_hi_we) begin
            sign_reg[table_code][SIGN_BITS-1:`BRQ_AXI_DW] <= table_data;
        end
    end

    // REQUEST REGISTERS
    // Both requests are taken into registers as they arrive, in every cycle, and all table
    // reads and arithmetic are done in the second cycle. Only the low offset bits select the
    // sign, so only they are kept of the lookup epoch.
    wire unused_epoch = ^sign_req_epoch[`BRQ_EPOCH_W-1:OFFSET_W];

    always @(posedge clk) begin
        if (!rst_n) begin
            look_valid_reg  <= 1'b0;
            check_valid_reg <= 1'b0;
        end else begin
            look_valid_reg  <= sign_req_valid;
            check_valid_reg <= sgn_chk_valid;
        end
    end

    // The check code has a copy for each part of the base, to keep the select fanout of
    // either register small. The copies are marked keep so that synthesis does not merge them.
    (* keep *)
    always @(posedge clk) begin
        check_low_code_reg  <= sgn_chk_code;
        check_high_code_reg <= sgn_chk_code;
        check_low_reg       <= sgn_chk_epoch[OFFSET_W-1:0];
        check_high_reg      <= sgn_chk_epoch[`BRQ_EPOCH_W-1:OFFSET_W];
        check_len_reg       <= sgn_chk_len;
    end

    // LOOKUP
    // The offset is formed for every code beside the code select, so that no subtraction
    // follows the table read. The row is read in four groups of 32 signs, and each group
    // selects its offset and each half of its signs with a code copy of its own. A group
    // gives its sign only when the offset falls inside it. The epoch and code copies are
    // marked keep so that synthesis does not merge them.
    reg     [OFFSET_W-1:0] look_epoch_reg[0:EPOCH_COPIES-1];
    reg     [OFFSET_W-1:0] look_offset   [  0:`BRQ_NCODE-1];
    integer                copy;
    integer                code;

    (* keep *)
    always @(posedge clk) begin
        for (copy = 0; copy < EPOCH_COPIES; copy = copy + 1) begin
            look_epoch_reg[copy] <= sign_req_epoch[OFFSET_W-1:0];
        end
    end

    always @(*) begin
        for (code = 0; code < `BRQ_NCODE; code = code + 1) begin
            look_offset[code] = look_epoch_reg[code/CODES_PER_EPOCH] - base_reg[code][OFFSET_W-1:0];
        end
    end

    wire [ROW_GROUPS-1:0] group_bit;

    genvar group;
    generate
        for (group = 0; group < ROW_GROUPS; group = group + 1) begin : g_row
            localparam [OFFSET_W-GROUP_W-1:0] GROUP_ID = group;

            reg [`BRQ_CODE_W-1:0] offset_code_reg;
            reg [`BRQ_CODE_W-1:0] low_code_reg;
            reg [`BRQ_CODE_W-1:0] high_code_reg;

            (* keep *)
            always @(posedge clk) begin
                offset_code_reg <= sign_req_code;
                low_code_reg    <= sign_req_code;
                high_code_reg   <= sign_req_code;
            end

            wire [OFFSET_W-1:0] offset = look_offset[offset_code_reg];
            wire [GROUP_BITS-1:0] signs = {
                sign_reg[high_code_reg][GROUP_BITS*group+HALF_BITS+:HALF_BITS],
                sign_reg[low_code_reg][GROUP_BITS*group+:HALF_BITS]
            };

            assign group_bit[group] = offset[OFFSET_W-1:GROUP_W] == GROUP_ID
                && signs[offset[GROUP_W-1:0]];
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            sign_valid_reg <= 1'b0;
            sign_bit_reg   <= 1'b0;
        end else begin
            sign_valid_reg <= look_valid_reg;
            if (look_valid_reg) begin
                sign_bit_reg <= |group_bit;
            end
        end
    end

    // RANGE CHECK
    // The span fits when the offset of its first epoch from the base is below 128 and the
    // offset plus the length is at most 128. Both tests are split at bit 7, so that no
    // subtraction of the base reaches the result. The high epoch bits must equal the high
    // base bits plus the borrow of the low seven bits. With a borrow the span must end by
    // the low base bits, and without one by 128 past them. The high bits less one and the
    // low bits plus the length are formed beside the table read.
    wire [OFFSET_W-1:0] check_base_low = base_reg[check_low_code_reg][OFFSET_W-1:0];
    wire [HIGH_W-1:0] check_base_high = base_reg[check_high_code_reg][`BRQ_EPOCH_W-1:OFFSET_W];
    wire [HIGH_W-1:0] check_high_less = check_high_reg - {{(HIGH_W - 1) {1'b0}}, 1'b1};
    wire [LEN_W:0] check_end = {2'b00, check_low_reg} + {1'b0, check_len_reg};

    wire check_borrow = check_low_reg < check_base_low;
    wire check_first = check_borrow ? check_high_less == check_base_high
        : check_high_reg == check_base_high;
    wire check_fits = check_borrow ? check_end <= {2'b00, check_base_low}
        : check_end <= {2'b01, check_base_low};
    wire check_in_range = check_first && check_fits;

    always @(posedge clk) begin
        if (!rst_n) begin
            check_rsp_valid_reg <= 1'b0;
            check_ok_reg        <= 1'b0;
        end else begin
            check_rsp_valid_reg <= check_valid_reg;
            if (check_valid_reg) begin
                check_ok_reg <= check_in_range;
            end
        end
    end

    assign sign_rsp_valid    = sign_valid_reg;
    assign sign_rsp_bit      = sign_bit_reg;
    assign sgn_chk_rsp_valid = check_rsp_valid_reg;
    assign sgn_chk_ok        = check_ok_reg;

endmodule

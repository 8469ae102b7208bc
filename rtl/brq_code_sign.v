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
    localparam [`BRQ_WIN_LEN_W:0] SIGN_LIMIT = SIGN_BITS;

    reg [  `BRQ_EPOCH_W-1:0] base_reg            [0:`BRQ_NCODE-1];
    reg [     SIGN_BITS-1:0] sign_reg            [0:`BRQ_NCODE-1];

    reg                      look_valid_reg;
    reg [   `BRQ_CODE_W-1:0] look_code_reg;
    reg [      OFFSET_W-1:0] look_epoch_reg;
    reg                      sign_valid_reg;
    reg                      sign_bit_reg;

    reg                      check_valid_reg;
    reg [   `BRQ_CODE_W-1:0] check_code_reg;
    reg [  `BRQ_EPOCH_W-1:0] check_epoch_reg;
    reg [`BRQ_WIN_LEN_W-1:0] check_len_reg;
    reg                      check_rsp_valid_reg;
    reg                      check_ok_reg;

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

    always @(posedge clk) begin
        look_code_reg   <= sign_req_code;
        look_epoch_reg  <= sign_req_epoch[OFFSET_W-1:0];
        check_code_reg  <= sgn_chk_code;
        check_epoch_reg <= sgn_chk_epoch;
        check_len_reg   <= sgn_chk_len;
    end

    // LOOKUP
    wire [ OFFSET_W-1:0] look_base = base_reg[look_code_reg][OFFSET_W-1:0];
    wire [ OFFSET_W-1:0] look_offset = look_epoch_reg - look_base;
    wire [SIGN_BITS-1:0] look_row = sign_reg[look_code_reg];

    always @(posedge clk) begin
        if (!rst_n) begin
            sign_valid_reg <= 1'b0;
            sign_bit_reg   <= 1'b0;
        end else begin
            sign_valid_reg <= look_valid_reg;
            if (look_valid_reg) begin
                sign_bit_reg <= look_row[look_offset];
            end
        end
    end

    // RANGE CHECK
    // The span fits when the offset of its first epoch is below 128 and the
    // offset plus the length is at most 128.
    wire [`BRQ_EPOCH_W-1:0] check_base = base_reg[check_code_reg];
    wire [`BRQ_EPOCH_W-1:0] check_offset = check_epoch_reg - check_base;
    wire [OFFSET_W-1:0] check_low = check_epoch_reg[OFFSET_W-1:0] - check_base[OFFSET_W-1:0];
    wire [`BRQ_WIN_LEN_W:0] check_end = {2'b00, check_low} + {1'b0, check_len_reg};
    wire unused_offset = ^check_offset[OFFSET_W-1:0];
    wire check_first = ~|check_offset[`BRQ_EPOCH_W-1:OFFSET_W];
    wire check_in_range = check_first && (check_end <= SIGN_LIMIT);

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

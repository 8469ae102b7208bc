// One lane of the code NCO with its two-word chip window
`include "brq_defs.vh"

module brq_code_lane (
    input wire clk,
    input wire rst_n,

    // SLOT START
    input wire                          init_phase_valid,
    input wire [       `BRQ_RATE_W/2:0] init_low,           // carry and low half of sample 2
    input wire [       `BRQ_RATE_W/2:0] init_high,          // carry and high half of sample 1
    input wire                          init_first_valid,
    input wire [$clog2(`BRQ_CHIPS)-1:0] init_chip,
    input wire                          init_next_valid,
    input wire [     `BRQ_RATE_W/2-1:0] rate_low,
    input wire [     `BRQ_RATE_W/2-1:0] rate_high,
    input wire                          select_active,
    input wire                          select_active_next,

    // CHIP WORD FETCH
    output wire                                              fetch_request,
    output wire [$clog2(`BRQ_CHIPS)-$clog2(`BRQ_AXI_DW)-1:0] fetch_word,
    input  wire                                              fetch_grant,
    input  wire                                              fetch_data_valid,
    input  wire [                           `BRQ_AXI_DW-1:0] fetch_data,

    output wire chip
);

    localparam HALF_W = `BRQ_RATE_W / 2;
    localparam CHIP_W = $clog2(`BRQ_CHIPS);
    localparam BIT_W = $clog2(`BRQ_AXI_DW);  // chip within a word
    localparam WORD_W = CHIP_W - BIT_W;
    localparam [WORD_W-1:0] WORD_ONE = 1;
    localparam [CHIP_W-1:0] CHIP_ONE = 1;
    localparam [CHIP_W-1:0] LAST_CHIP = `BRQ_CHIPS - 1;

    reg [HALF_W-1:0] low_reg;
    reg low_carry_reg;
    reg [HALF_W-1:0] high_reg;
    reg high_carry_reg;
    reg [CHIP_W-1:0] chip_reg;
    reg [`BRQ_AXI_DW-1:0] current_reg;
    reg [`BRQ_AXI_DW-1:0] next_reg;
    reg [WORD_W-1:0] word_reg;
    reg request_reg;
    reg advance_reg;

    // PHASE ACCUMULATOR
    // The fraction is added in two halves with a registered carry, so the
    // high half trails the low half by one cycle and the chip index by two.
    // At a start both halves are loaded with the chip index, as they stand in
    // the first active cycle.
    wire [HALF_W:0] low_sum = {1'b0, low_reg} + {1'b0, rate_low};
    wire [         HALF_W:0] high_sum = {1'b0, high_reg} + {1'b0, rate_high} + {{HALF_W{1'b0}}, low_carry_reg};
    wire [CHIP_W-1:0] chip_step = (chip_reg == LAST_CHIP) ? {CHIP_W{1'b0}} : chip_reg + CHIP_ONE;

    always @(posedge clk) begin
        if (!rst_n) begin
            low_reg        <= {HALF_W{1'b0}};
            low_carry_reg  <= 1'b0;
            high_reg       <= {HALF_W{1'b0}};
            high_carry_reg <= 1'b0;
            chip_reg       <= {CHIP_W{1'b0}};
        end else begin
            if (init_phase_valid) begin
                low_reg       <= init_low[HALF_W-1:0];
                low_carry_reg <= init_low[HALF_W];
            end else begin
                low_reg       <= low_sum[HALF_W-1:0];
                low_carry_reg <= low_sum[HALF_W];
            end

            if (init_phase_valid) begin
                high_reg       <= init_high[HALF_W-1:0];
                high_carry_reg <= init_high[HALF_W];
            end else begin
                high_reg       <= high_sum[HALF_W-1:0];
                high_carry_reg <= high_sum[HALF_W];
            end

            if (init_first_valid) begin
                chip_reg <= init_chip;
            end else if (high_carry_reg) begin
                chip_reg <= chip_step;
            end
        end
    end

    // CHIP SELECT
    wire in_current = (chip_reg[CHIP_W-1:BIT_W] == word_reg);

    assign chip = in_current ? current_reg[chip_reg[BIT_W-1:0]] : next_reg[chip_reg[BIT_W-1:0]];

    // WINDOW ADVANCE
    // The advance is found a cycle early from the next chip index and word, because
    // it selects the load of all 128 window bits and a compare in front of that
    // select misses the clock. A start loads the chip and the word from the same
    // index, so there is no advance after it and init_chip stays out of the compare.
    wire [WORD_W-1:0] chip_word_next = high_carry_reg ? chip_step[CHIP_W-1:BIT_W]
        : chip_reg[CHIP_W-1:BIT_W];
    wire [WORD_W-1:0] word_next = advance_reg ? word_reg + WORD_ONE : word_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            advance_reg <= 1'b0;
        end else begin
            advance_reg <= select_active_next && !init_first_valid && chip_word_next != word_next;
        end
    end

    // WINDOW
    // The lane holds the word of its current chip and the word after it. When the
    // chip index enters the next word, that word becomes current and the one after
    // it is fetched. At a start the own bank delivers the word of the first chip
    // with the first chip index, and the word after it a cycle later. The chip
    // stays in its first word for that cycle.
    always @(posedge clk) begin
        if (!rst_n) begin
            word_reg    <= {WORD_W{1'b0}};
            request_reg <= 1'b0;
        end else begin
            if (init_first_valid) begin
                word_reg    <= init_chip[CHIP_W-1:BIT_W];
                request_reg <= 1'b0;
            end else if (advance_reg) begin
                word_reg    <= word_reg + WORD_ONE;
                request_reg <= 1'b1;
            end else if (fetch_grant || !select_active) begin
                request_reg <= 1'b0;
            end
        end
    end

    // Window words are data and are not reset
    always @(posedge clk) begin
        if (init_first_valid) begin
            current_reg <= fetch_data;
        end else if (advance_reg) begin
            current_reg <= next_reg;
        end

        if (init_next_valid) begin
            next_reg <= fetch_data;
        end else if (fetch_data_valid && !advance_reg) begin
            next_reg <= fetch_data;
        end
    end

    assign fetch_request = request_reg;
    assign fetch_word    = word_reg + WORD_ONE;

endmodule

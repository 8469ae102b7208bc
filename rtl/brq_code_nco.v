// Code NCO for fill slots with the banked chip memory
`include "brq_defs.vh"

module brq_code_nco (
    input wire clk,
    input wire rst_n,

    // SLOT LAUNCH
    input wire                   launch_valid,
    input wire [ `BRQ_TAG_W-1:0] launch_tag,
    input wire [`BRQ_CODE_W-1:0] launch_code,
    input wire [`BRQ_RATE_W-1:0] launch_rate,

    // CHIP STREAM
    output wire                  m_fill_first,
    output wire                  m_fill_valid,
    output wire [`BRQ_LANES-1:0] m_fill_chips,

    // CHIP WORD WRITES
    input  wire                                              chip_wr_valid,
    output wire                                              chip_wr_ready,
    input  wire [                           `BRQ_CODE_W-1:0] chip_wr_code,
    input  wire [$clog2(`BRQ_CHIPS)-$clog2(`BRQ_AXI_DW)-1:0] chip_wr_word,
    input  wire [                           `BRQ_AXI_DW-1:0] chip_wr_data
);

    localparam LANES = `BRQ_LANES;
    localparam CW = `BRQ_CODE_W;
    localparam DW = `BRQ_AXI_DW;
    localparam RW = `BRQ_RATE_W;
    localparam HALF_W = RW / 2;
    localparam CHIP_W = $clog2(`BRQ_CHIPS);
    localparam BIT_W = $clog2(DW);  // chip within a word
    localparam WORD_W = CHIP_W - BIT_W;  // chip word of a code
    localparam SHIFT = $clog2(`BRQ_NPHASE / LANES);  // lane l starts at sample l << SHIFT
    localparam KEEP = HALF_W - SHIFT;  // rate bits that stay in the low half after the shift
    localparam CHIP_LSB = KEEP + HALF_W;  // bit of l R that holds chip index bit 0
    localparam BANK_W = $clog2(LANES);
    localparam ROW_W = WORD_W - BANK_W;
    localparam BANK_WORDS = 1 << ROW_W;  // chip words of one code in one bank
    localparam BANK_DEPTH = `BRQ_NCODE * BANK_WORDS;
    localparam BANK_AW = CW + ROW_W;
    localparam [WORD_W-1:0] WORD_ONE = 1;
    localparam [ROW_W-1:0] ROW_ONE = 1;
    localparam [ROW_W-1:0] ROW_TWO = 2;
    localparam [`BRQ_SLOT_W-1:0] LAST_CYCLE = {`BRQ_SLOT_W{1'b1}};

    wire unused_tag = ^launch_tag[`BRQ_TAG_W-1:2];

    reg start1_reg;
    reg start2_reg;
    reg start3_reg;
    reg [CW-1:0] launch_code_reg;  // launch port, taken in every cycle
    reg [RW-1:0] launch_rate_reg;
    reg [CW-1:0] code_reg;
    reg [RW-1:0] rate_reg;
    reg active_reg;
    reg [`BRQ_SLOT_W-1:0] cycle_reg;
    reg out_valid_reg;
    reg out_first_reg;
    reg [LANES-1:0] out_chips_reg;

    // LAUNCH REGISTERS
    // The launch port is taken into registers as it arrives, and the slot is set up from
    // them in the two cycles that follow.
    always @(posedge clk) begin
        if (!rst_n) begin
            start1_reg <= 1'b0;
            start2_reg <= 1'b0;
            start3_reg <= 1'b0;
        end else begin
            start1_reg <= launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_FILL;
            start2_reg <= start1_reg;
            start3_reg <= start2_reg;
        end
    end

    always @(posedge clk) begin
        launch_code_reg <= launch_code;
        launch_rate_reg <= launch_rate;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            code_reg <= {CW{1'b0}};
            rate_reg <= {RW{1'b0}};
        end else if (start1_reg) begin
            code_reg <= launch_code_reg;
            rate_reg <= launch_rate_reg;
        end
    end

    // LANE START VALUES
    // Lane l starts at sample 512 l, whose phase is 512 l R: the chip index is bits 32:23
    // of l R and the fraction is bits 22:0 followed by nine zeros. In the rate range that
    // the bank map serves, every start chip is below 1,023 and needs no wrap. The lanes load
    // the state of their first active cycle: the chip index of sample 0, the high half and
    // carry of sample 1 and the low half and carry of sample 2. Sample 1 lies at
    // (512 l + 1) R, and its carry is set when its chip index differs from that of sample 0.
    //
    // Both sums are split for a carry select, because a ripple carry through bits 9 to 32
    // of sample 1 misses the clock. The upper halves for either carry are registered and
    // selected a cycle later, since synthesis merges a carry select into one adder and
    // shares the lane adders with any adder in front of the lane loads. The upper chip bits
    // are added from rate_reg in that cycle, as chip_reg loads only at its end.
    localparam PHASE_SPLIT = 12;  // carry select bits, near the middle of each carry chain
    localparam FIRST_SPLIT = 21;
    localparam PHASE_HIGH_W = CHIP_LSB + 1 - PHASE_SPLIT;
    localparam FIRST_HIGH_W = RW + 1 - FIRST_SPLIT;
    localparam MID_W = FIRST_SPLIT - HALF_W;

    wire [    (HALF_W+1)*LANES-1:0] start_low;
    wire [         MID_W*LANES-1:0] first_mid;
    wire [               LANES-1:0] first_carry;
    wire [2*FIRST_HIGH_W*LANES-1:0] first_upper;
    wire [               LANES-1:0] phase_carry;
    wire [             4*LANES-1:0] phase_upper;
    reg  [    (HALF_W+1)*LANES-1:0] start_low_reg;  // carry and low half of sample 2
    reg  [         MID_W*LANES-1:0] first_mid_reg;  // sample 1 bits 20:16
    reg  [               LANES-1:0] first_carry_reg;  // carry into bit 21 of sample 1
    reg  [2*FIRST_HIGH_W*LANES-1:0] first_upper_reg;  // sample 1 bits 32:21 for either carry
    reg  [               LANES-1:0] phase_carry_reg;  // carry into bit 12 of l R
    reg  [             4*LANES-1:0] phase_upper_reg;  // l R bits 24:23 for either carry
    wire [    (HALF_W+1)*LANES-1:0] start_high;
    wire [        CHIP_W*LANES-1:0] start_chip;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_start
            localparam [BANK_W-1:0] FACTOR = lane;

            // l R as R times bit 0 of l plus 2 R times bit 1
            wire [RW+1:0] launch_one = FACTOR[0] ? {2'b00, launch_rate_reg} : {(RW + 2) {1'b0}};
            wire [RW+1:0] launch_two = FACTOR[1] ? {1'b0, launch_rate_reg, 1'b0} : {(RW + 2) {1'b0}};
            wire [RW+1:0] held_one = FACTOR[0] ? {2'b00, rate_reg} : {(RW + 2) {1'b0}};
            wire [RW+1:0] held_two = FACTOR[1] ? {1'b0, rate_reg, 1'b0} : {(RW + 2) {1'b0}};

            // l R up to the carry into bit 24
            wire [PHASE_SPLIT:0] phase_low = {1'b0, launch_one[PHASE_SPLIT-1:0]}
                + {1'b0, launch_two[PHASE_SPLIT-1:0]};
            wire [PHASE_HIGH_W:0] phase_high_0 = {1'b0, launch_one[CHIP_LSB:PHASE_SPLIT]}
                + {1'b0, launch_two[CHIP_LSB:PHASE_SPLIT]};
            wire [PHASE_HIGH_W:0] phase_high_1 = {1'b0, launch_one[CHIP_LSB:PHASE_SPLIT]}
                + {1'b0, launch_two[CHIP_LSB:PHASE_SPLIT]} + {{PHASE_HIGH_W{1'b0}}, 1'b1};

            assign phase_carry[lane] = phase_low[PHASE_SPLIT];
            assign phase_upper[4*lane+:4] = {
                phase_high_1[PHASE_HIGH_W-:2], phase_high_0[PHASE_HIGH_W-:2]
            };

            // Sample 1, with its three terms reduced to two so that one carry splits the sum
            wire [RW:0] term_rate = {1'b0, launch_rate_reg};
            wire [RW:0] term_one = {launch_one[RW-SHIFT:0], {SHIFT{1'b0}}};
            wire [RW:0] term_two = {launch_two[RW-SHIFT:0], {SHIFT{1'b0}}};
            wire [RW:0] term_sum = term_rate ^ term_one ^ term_two;
            wire [RW:0] term_major = (term_rate & term_one) | (term_rate & term_two)
                | (term_one & term_two);
            wire [RW:0] term_carry = {term_major[RW-1:0], 1'b0};

            wire [FIRST_SPLIT:0] first_low = {1'b0, term_sum[FIRST_SPLIT-1:0]}
                + {1'b0, term_carry[FIRST_SPLIT-1:0]};
            wire [FIRST_HIGH_W-1:0] first_high_0 = term_sum[RW:FIRST_SPLIT]
                + term_carry[RW:FIRST_SPLIT];
            wire [FIRST_HIGH_W-1:0] first_high_1 = term_sum[RW:FIRST_SPLIT]
                + term_carry[RW:FIRST_SPLIT] + {{(FIRST_HIGH_W - 1) {1'b0}}, 1'b1};

            assign start_low[(HALF_W+1)*lane+:HALF_W+1] = {1'b0, first_low[HALF_W-1:0]}
                + {1'b0, launch_rate_reg[HALF_W-1:0]};
            assign first_mid[MID_W*lane+:MID_W] = first_low[FIRST_SPLIT-1:HALF_W];
            assign first_carry[lane] = first_low[FIRST_SPLIT];
            assign first_upper[2*FIRST_HIGH_W*lane+:2*FIRST_HIGH_W] = {first_high_1, first_high_0};

            // Carry selects and the chip index, in the next cycle
            wire [1:0] phase_upper_0 = phase_upper_reg[4*lane+:2];
            wire [1:0] phase_upper_1 = phase_upper_reg[4*lane+2+:2];
            wire [1:0] phase_top = phase_carry_reg[lane] ? phase_upper_1 : phase_upper_0;
            wire [FIRST_HIGH_W-1:0] first_high = first_carry_reg[lane]
                ? first_upper_reg[2*FIRST_HIGH_W*lane+FIRST_HIGH_W+:FIRST_HIGH_W]
                : first_upper_reg[2*FIRST_HIGH_W*lane+:FIRST_HIGH_W];
            wire [CHIP_W-2:0] chip_high = held_one[CHIP_LSB+1+:CHIP_W-1]
                + held_two[CHIP_LSB+1+:CHIP_W-1] + {{(CHIP_W - 2) {1'b0}}, phase_top[1]};

            assign start_high[(HALF_W+1)*lane+:HALF_W+1] = {
                first_high[FIRST_HIGH_W-1] ^ phase_top[0],
                first_high[FIRST_HIGH_W-2:0],
                first_mid_reg[MID_W*lane+:MID_W]
            };
            assign start_chip[CHIP_W*lane+:CHIP_W] = {chip_high, phase_top[0]};

            wire unused_phase = ^{launch_one[RW+1:CHIP_LSB+1], launch_two[RW+1:CHIP_LSB+1],
                phase_low[PHASE_SPLIT-1:0], phase_high_0[PHASE_HIGH_W-2:0],
                phase_high_1[PHASE_HIGH_W-2:0], term_major[RW], held_one[RW+1],
                held_one[CHIP_LSB:0], held_two[RW+1], held_two[CHIP_LSB:0]};
        end
    endgenerate

    // Start values are data and are not reset
    always @(posedge clk) begin
        start_low_reg   <= start_low;
        first_mid_reg   <= first_mid;
        first_carry_reg <= first_carry;
        first_upper_reg <= first_upper;
        phase_carry_reg <= phase_carry;
        phase_upper_reg <= phase_upper;
    end

    // SLOT TIMING
    wire active_next = start2_reg || (active_reg && cycle_reg != LAST_CYCLE);

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
            cycle_reg  <= {`BRQ_SLOT_W{1'b0}};
        end else begin
            if (start2_reg) begin
                active_reg <= 1'b1;
                cycle_reg  <= {`BRQ_SLOT_W{1'b0}};
            end else if (active_reg) begin
                cycle_reg <= cycle_reg + {{(`BRQ_SLOT_W - 1) {1'b0}}, 1'b1};
                if (cycle_reg == LAST_CYCLE) begin
                    active_reg <= 1'b0;
                end
            end
        end
    end

    // LANES
    wire [   LANES-1:0] lane_request;
    wire [WORD_W*LANES-1:0] lane_word;
    wire [   LANES-1:0] lane_grant;
    wire [   LANES-1:0] lane_data_valid;
    wire [DW*LANES-1:0] lane_data;
    wire [   LANES-1:0] lane_chip;
    wire [DW*LANES-1:0] bank_rdata;
    reg  [   LANES-1:0] lane_wait_reg;
    reg  [BANK_W*LANES-1:0] lane_bank_reg;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            localparam [BANK_W-1:0] OWN_BANK = lane;

            // Each lane takes its start read select and its window and phase loads from
            // registers of its own, so that no register drives the word registers of more than
            // one lane. The block is marked keep so that synthesis does not merge the copies.
            reg start_read_reg;  // start read data arrives in this cycle
            reg start_first_reg;  // start2_reg
            reg start_phase_reg;  // start2_reg
            reg start_next_reg;  // start3_reg

            (* keep *)
            always @(posedge clk) begin
                if (!rst_n) begin
                    start_read_reg  <= 1'b0;
                    start_first_reg <= 1'b0;
                    start_phase_reg <= 1'b0;
                    start_next_reg  <= 1'b0;
                end else begin
                    start_read_reg  <= start1_reg | start2_reg;
                    start_first_reg <= start1_reg;
                    start_phase_reg <= start1_reg;
                    start_next_reg  <= start2_reg;
                end
            end

            wire [BANK_W-1:0] data_bank = start_read_reg ? OWN_BANK
                : lane_bank_reg[BANK_W*lane+:BANK_W];

            assign lane_data_valid[lane]  = lane_wait_reg[lane];
            assign lane_data[DW*lane+:DW] = bank_rdata[DW*data_bank+:DW];

            brq_code_lane u_lane (
                .clk               (clk),
                .rst_n             (rst_n),
                .init_phase_valid  (start_phase_reg),
                .init_low          (start_low_reg[(HALF_W+1)*lane+:HALF_W+1]),
                .init_high         (start_high[(HALF_W+1)*lane+:HALF_W+1]),
                .init_first_valid  (start_first_reg),
                .init_chip         (start_chip[CHIP_W*lane+:CHIP_W]),
                .init_next_valid   (start_next_reg),
                .rate_low          (rate_reg[HALF_W-1:0]),
                .rate_high         (rate_reg[RW-1:HALF_W]),
                .select_active     (active_reg),
                .select_active_next(active_next),
                .fetch_request     (lane_request[lane]),
                .fetch_word        (lane_word[WORD_W*lane+:WORD_W]),
                .fetch_grant       (lane_grant[lane]),
                .fetch_data_valid  (lane_data_valid[lane]),
                .fetch_data        (lane_data[DW*lane+:DW]),
                .chip              (lane_chip[lane])
            );
        end
    endgenerate

    // BANK MAP
    // Bank b holds chip words 4b-1 to 4b+2 of every code, at rows 0 to 3. The first chip of
    // lane l lies in word 4l-1 or 4l for rate words from 0x75555556 to 0x8AAAAAAA (nominal
    // 0x7FE00000 plus or minus 8 %), so each lane reads the word of its first chip and the
    // word after it from its own bank in the two cycles after the launch registers.
    wire [WORD_W*LANES-1:0] lane_slot;
    wire [WORD_W-1:0] load_slot = chip_wr_word + WORD_ONE;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slot
            assign lane_slot[WORD_W*lane+:WORD_W] = lane_word[WORD_W*lane+:WORD_W] + WORD_ONE;
        end
    endgenerate

    // START ROWS
    // In that rate range l R lies less than 2^29 from l 2^31, so the first chip of lane l
    // (1 to 3) is in word 4l-1 (row 0) when R[31] is clear and in word 4l (row 1) when it
    // is set. Lane 0 starts at chip 0, in row 1 of bank 0.
    wire [ROW_W*LANES-1:0] first_row;
    wire [ROW_W*LANES-1:0] second_row;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_row
            if (lane == 0) begin : g_origin
                assign first_row[ROW_W*lane+:ROW_W]  = ROW_ONE;
                assign second_row[ROW_W*lane+:ROW_W] = ROW_TWO;
            end else begin : g_rate
                assign first_row[ROW_W*lane+:ROW_W] = {{(ROW_W - 1) {1'b0}}, launch_rate_reg[RW-1]};
                assign second_row[ROW_W*lane+:ROW_W] = {{(ROW_W - 1) {1'b0}}, rate_reg[RW-1]} + ROW_ONE;
            end
        end
    endgenerate

    // BANK ARBITRATION
    // Start reads come first, then lane prefetches by lane order, then load writes.
    // A prefetch is needed at the earliest about 100 cycles after it is asked.
    reg     [        LANES-1:0] bank_en;
    reg     [        LANES-1:0] bank_we;
    reg     [BANK_AW*LANES-1:0] bank_addr;
    reg     [  LANES*LANES-1:0] grant_matrix;
    reg     [        LANES-1:0] load_grant;
    reg                         bank_taken;
    integer                     b;
    integer                     l;
    always @(*) begin
        grant_matrix = {LANES * LANES{1'b0}};
        load_grant = {LANES{1'b0}};
        bank_en = {LANES{1'b0}};
        bank_we = {LANES{1'b0}};
        bank_addr = {BANK_AW * LANES{1'b0}};
        for (b = 0; b < LANES; b = b + 1) begin
            bank_taken = 1'b0;
            if (start1_reg) begin
                bank_taken = 1'b1;
                bank_addr[BANK_AW*b+:BANK_AW] = {launch_code_reg, first_row[ROW_W*b+:ROW_W]};
            end else if (start2_reg) begin
                bank_taken = 1'b1;
                bank_addr[BANK_AW*b+:BANK_AW] = {code_reg, second_row[ROW_W*b+:ROW_W]};
            end
            for (l = 0; l < LANES; l = l + 1) begin
                if (!bank_taken && lane_request[l] && lane_slot[WORD_W*l+ROW_W+:BANK_W] == b[BANK_W-1:0]) begin
                    bank_taken = 1'b1;
                    grant_matrix[LANES*b+l] = 1'b1;
                    bank_addr[BANK_AW*b+:BANK_AW] = {code_reg, lane_slot[WORD_W*l+:ROW_W]};
                end
            end
            if (!bank_taken && chip_wr_valid && load_slot[WORD_W-1:ROW_W] == b[BANK_W-1:0]) begin
                bank_taken = 1'b1;
                load_grant[b] = 1'b1;
                bank_we[b] = 1'b1;
                bank_addr[BANK_AW*b+:BANK_AW] = {chip_wr_code, load_slot[ROW_W-1:0]};
            end
            bank_en[b] = bank_taken;
        end
    end

    reg [LANES-1:0] lane_grant_any;
    reg [BANK_W*LANES-1:0] lane_grant_bank;
    always @(*) begin
        lane_grant_any  = {LANES{1'b0}};
        lane_grant_bank = {BANK_W * LANES{1'b0}};
        for (l = 0; l < LANES; l = l + 1) begin
            for (b = 0; b < LANES; b = b + 1) begin
                if (grant_matrix[LANES*b+l]) begin
                    lane_grant_any[l]                 = 1'b1;
                    lane_grant_bank[BANK_W*l+:BANK_W] = b[BANK_W-1:0];
                end
            end
        end
    end

    assign lane_grant    = lane_grant_any;
    assign chip_wr_ready = |load_grant;

    always @(posedge clk) begin
        if (!rst_n) begin
            lane_wait_reg <= {LANES{1'b0}};
            lane_bank_reg <= {BANK_W * LANES{1'b0}};
        end else begin
            lane_wait_reg <= lane_grant_any;
            lane_bank_reg <= lane_grant_bank;
        end
    end

    // CHIP MEMORY
    genvar bank;
    generate
        for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
            brq_ram_sp #(
                .DEPTH(BANK_DEPTH),
                .WIDTH(DW)
            ) u_chip_ram (
                .clk  (clk),
                .en   (bank_en[bank]),
                .we   (bank_we[bank]),
                .addr (bank_addr[BANK_AW*bank+:BANK_AW]),
                .wdata(chip_wr_data),
                .rdata(bank_rdata[DW*bank+:DW])
            );
        end
    endgenerate

    // OUTPUT
    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg <= 1'b0;
            out_first_reg <= 1'b0;
            out_chips_reg <= {LANES{1'b0}};
        end else begin
            out_valid_reg <= active_reg;
            out_first_reg <= start3_reg;
            out_chips_reg <= active_reg ? lane_chip : {LANES{1'b0}};
        end
    end

    assign m_fill_first = out_first_reg;
    assign m_fill_valid = out_valid_reg;
    assign m_fill_chips = out_chips_reg;

endmodule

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
    reg [CHIP_W*LANES-1:0] start_chip_reg;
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

    // LANE START VALUES
    // Lane l starts at sample 512 l, whose phase is 512 l R: the chip index is bits 32:23
    // of l R, the high half of the fraction bits 22:7 and the low half bits 6:0 followed by
    // nine zeros. In the rate range that the bank map serves, every start chip is below
    // 1,023 and needs no wrap. The low half is loaded a sample later than the high half, so
    // one rate step is added to it here.
    wire [(RW+2)*LANES-1:0] lane_phase = {
        {2'b00, launch_rate_reg} + {1'b0, launch_rate_reg, 1'b0},
        {1'b0, launch_rate_reg, 1'b0},
        {2'b00, launch_rate_reg},
        {(RW + 2) {1'b0}}
    };

    wire [(HALF_W+1)*LANES-1:0] init_low;
    wire [HALF_W*LANES-1:0] init_high;
    wire [CHIP_W*LANES-1:0] start_chip;

    genvar lane;
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_start
            wire [RW+1:0] phase = lane_phase[(RW+2)*lane+:RW+2];

            assign init_low[(HALF_W+1)*lane+:HALF_W+1] = {1'b0, phase[KEEP-1:0], {SHIFT{1'b0}}}
                + {1'b0, launch_rate_reg[HALF_W-1:0]};
            assign init_high[HALF_W*lane+:HALF_W] = phase[KEEP+HALF_W-1:KEEP];
            assign start_chip[CHIP_W*lane+:CHIP_W] = phase[KEEP+HALF_W+CHIP_W-1:KEEP+HALF_W];

            wire unused_phase = ^phase[RW+1:KEEP+HALF_W+CHIP_W];
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            code_reg       <= {CW{1'b0}};
            rate_reg       <= {RW{1'b0}};
            start_chip_reg <= {CHIP_W * LANES{1'b0}};
        end else if (start1_reg) begin
            code_reg       <= launch_code_reg;
            rate_reg       <= launch_rate_reg;
            start_chip_reg <= start_chip;
        end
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

            // Each lane takes its start read select and its window loads from registers of its
            // own, so that no register drives the word registers of more than one lane. The
            // block is marked keep so that synthesis does not merge the copies.
            reg start_read_reg;  // start read data arrives in this cycle
            reg start_first_reg;  // start2_reg
            reg start_next_reg;  // start3_reg

            (* keep *)
            always @(posedge clk) begin
                if (!rst_n) begin
                    start_read_reg  <= 1'b0;
                    start_first_reg <= 1'b0;
                    start_next_reg  <= 1'b0;
                end else begin
                    start_read_reg  <= start1_reg | start2_reg;
                    start_first_reg <= start1_reg;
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
                .init_phase_valid  (start1_reg),
                .init_low          (init_low[(HALF_W+1)*lane+:HALF_W+1]),
                .init_high         (init_high[HALF_W*lane+:HALF_W]),
                .init_first_valid  (start_first_reg),
                .init_chip         (start_chip_reg[CHIP_W*lane+:CHIP_W]),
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
    wire [ROW_W*LANES-1:0] first_row;
    wire [ROW_W*LANES-1:0] second_row;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_row
            wire [CHIP_W-1:0] first_chip = start_chip[CHIP_W*lane+:CHIP_W];
            wire [CHIP_W-1:0] held_chip = start_chip_reg[CHIP_W*lane+:CHIP_W];

            assign first_row[ROW_W*lane+:ROW_W]  = first_chip[BIT_W+:ROW_W] + ROW_ONE;
            assign second_row[ROW_W*lane+:ROW_W] = held_chip[BIT_W+:ROW_W] + ROW_TWO;

            wire unused_chip = ^{first_chip[CHIP_W-1:BIT_W+ROW_W], first_chip[BIT_W-1:0],
                held_chip[CHIP_W-1:BIT_W+ROW_W], held_chip[BIT_W-1:0]};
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

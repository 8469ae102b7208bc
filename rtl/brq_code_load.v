// Code image load from host memory with the in-use check
`include "brq_defs.vh"

module brq_code_load (
    input wire clk,
    input wire rst_n,

    // LOAD COMMAND AND STATUS
    input  wire                   code_load_go,
    input  wire [`BRQ_CODE_W-1:0] code_load_idx,
    input  wire [`BRQ_AXI_AW-1:0] code_load_addr,
    output wire                   code_busy,
    output wire [            2:0] code_status,
    output wire [ `BRQ_NCODE-1:0] code_loaded,
    output wire                   ev_code_done,
    output wire                   ev_code_refused,
    output wire                   ev_code_error,
    input  wire [ `BRQ_NCODE-1:0] code_in_use,

    // MEMORY READ CLIENT
    output wire                   rd_req_valid,
    input  wire                   rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] rd_req_addr,
    output wire [            3:0] rd_req_len,
    input  wire                   rd_valid,
    output wire                   rd_ready,
    input  wire [`BRQ_AXI_DW-1:0] rd_data,
    input  wire                   rd_last,
    input  wire                   rd_err,

    // SPECTRUM INVALIDATION
    output wire                   inval_valid,
    output wire [`BRQ_CODE_W-1:0] inval_code,

    // BASE EPOCH AND SIGN WRITES
    output wire                   table_base_we,
    output wire                   table_sign_lo_we,
    output wire                   table_sign_hi_we,
    output wire [`BRQ_CODE_W-1:0] table_code,
    output wire [`BRQ_AXI_DW-1:0] table_data,

    // CHIP WORD WRITES
    output wire                                              chip_wr_valid,
    input  wire                                              chip_wr_ready,
    output wire [                           `BRQ_CODE_W-1:0] chip_wr_code,
    output wire [$clog2(`BRQ_CHIPS)-$clog2(`BRQ_AXI_DW)-1:0] chip_wr_word,
    output wire [                           `BRQ_AXI_DW-1:0] chip_wr_data
);

    localparam IMAGE_WORDS = 19;
    localparam FIRST_CHIP_WORD = 3;
    localparam BURST_MAX = 16;
    localparam AW = `BRQ_AXI_AW;
    localparam ALIGN_W = $clog2(`BRQ_AXI_DW / 8);
    localparam PAGE_W = 12;  // bursts stay inside a 4 KB page
    localparam BEAT_W = PAGE_W - ALIGN_W;
    localparam WORD_W = $clog2(`BRQ_CHIPS) - $clog2(`BRQ_AXI_DW);  // chip word of a code
    localparam [BEAT_W:0] PAGE_BEATS = 1 << BEAT_W;
    localparam [BEAT_W:0] BEAT_ONE = 1;
    localparam HOLD_COPIES = 4;
    localparam HOLD_BITS = `BRQ_AXI_DW / HOLD_COPIES;

    localparam [2:0] LOAD_IDLE = 3'd0;
    localparam [2:0] LOAD_WAIT = 3'd1;
    localparam [2:0] LOAD_CHECK = 3'd2;
    localparam [2:0] LOAD_REQ = 3'd4;
    localparam [2:0] LOAD_DATA = 3'd5;
    localparam [2:0] LOAD_END = 3'd6;

    // STATUS BITS
    localparam STATUS_DONE = 0;
    localparam STATUS_REFUSED = 1;
    localparam STATUS_ERROR = 2;

    reg [2:0] state_reg;
    reg [2:0] state_next;
    reg wait_reg;
    reg wait_next;
    reg [`BRQ_CODE_W-1:0] code_reg;
    reg [`BRQ_CODE_W-1:0] code_next;
    reg [`BRQ_CODE_W-1:0] table_code_reg;  // copy of code_reg for the sign tables
    reg go_reg;
    reg [`BRQ_CODE_W-1:0] idx_reg;
    reg [AW-1:0] load_addr_reg;
    reg [`BRQ_NCODE-1:0] in_use_reg;
    reg [AW-PAGE_W-1:0] addr_page_reg;
    reg [AW-PAGE_W-1:0] addr_page_next;
    reg [BEAT_W-1:0] addr_beat_reg;
    reg [BEAT_W-1:0] addr_beat_next;
    reg page_carry_reg;
    reg page_carry_next;
    reg [AW-PAGE_W-1:0] page_up_reg;  // next page, a cycle behind addr_page_reg
    reg req_sent_reg;
    reg [3:0] len_reg;
    reg [3:0] len_next;
    reg [4:0] issued_reg;
    reg [4:0] issued_next;
    reg [4:0] word_reg;
    reg [4:0] word_next;
    reg word_image_reg;  // word_reg is a word of the image
    reg word_chip_reg;  // word_reg is a chip word of the image
    reg error_reg;
    reg error_next;
    reg was_loaded_reg;
    reg was_loaded_next;
    reg [`BRQ_NCODE-1:0] loaded_reg;
    reg [`BRQ_NCODE-1:0] loaded_next;
    reg [2:0] status_reg;
    reg [2:0] status_next;
    reg ev_done_reg;
    reg ev_done_next;
    reg ev_refused_reg;
    reg ev_refused_next;
    reg ev_error_reg;
    reg ev_error_next;
    reg inval_reg;
    reg inval_next;
    reg chip_valid_reg;
    reg chip_valid_next;
    reg [WORD_W-1:0] chip_word_reg;
    reg [WORD_W-1:0] chip_word_next;
    reg [`BRQ_AXI_DW-1:0] chip_data_reg;
    reg [HOLD_COPIES-1:0] chip_hold_reg;  // copies of chip_valid_reg for the data select
    reg [`BRQ_AXI_DW-1:0] chip_data;
    reg beat_reg;
    reg beat_last_reg;
    reg beat_err_reg;
    reg [`BRQ_AXI_DW-1:0] beat_data_reg;

    // BURST SIZE
    wire [4:0] words_left = IMAGE_WORDS[4:0] - issued_reg;
    wire [BEAT_W:0] beats_to_page = PAGE_BEATS - {1'b0, addr_beat_reg};
    wire [4:0] burst_by_count = (words_left < BURST_MAX[4:0]) ? words_left : BURST_MAX[4:0];
    wire page_short = beats_to_page < {{(BEAT_W - 4) {1'b0}}, burst_by_count};
    wire [4:0] burst_beats = page_short ? beats_to_page[4:0] : burst_by_count;
    wire [BEAT_W:0] beat_sum = {1'b0, addr_beat_reg} + {{(BEAT_W - 3) {1'b0}}, len_reg} + BEAT_ONE;

    wire unused_bits = ^{load_addr_reg[ALIGN_W-1:0], burst_beats[4]};
    wire req_fire = rd_req_valid & rd_req_ready;
    wire [AW-PAGE_W-1:0] plan_page = page_carry_reg ? page_up_reg : addr_page_reg;
    wire [3:0] plan_len = burst_beats[3:0] - 4'd1;

    wire beat_good = beat_reg & ~beat_err_reg & ~error_reg & word_image_reg;
    wire beat_chip = beat_reg & ~beat_err_reg & ~error_reg & word_chip_reg;
    wire chip_fire = chip_wr_valid & chip_wr_ready;

    always @(*) begin
        state_next      = state_reg;
        wait_next       = wait_reg;
        code_next       = code_reg;
        addr_page_next  = addr_page_reg;
        addr_beat_next  = addr_beat_reg;
        page_carry_next = page_carry_reg;
        len_next        = len_reg;
        issued_next     = issued_reg;
        word_next       = word_reg;
        error_next      = error_reg;
        was_loaded_next = was_loaded_reg;
        loaded_next     = loaded_reg;
        status_next     = status_reg;
        ev_done_next    = 1'b0;
        ev_refused_next = 1'b0;
        ev_error_next   = 1'b0;
        inval_next      = 1'b0;
        chip_valid_next = chip_wr_valid & ~chip_fire;
        chip_word_next  = chip_wr_word;

        case (state_reg)
            LOAD_IDLE: begin
                if (go_reg) begin
                    code_next            = idx_reg;
                    addr_page_next       = load_addr_reg[AW-1:PAGE_W];
                    addr_beat_next       = load_addr_reg[PAGE_W-1:ALIGN_W];
                    page_carry_next      = 1'b0;
                    issued_next          = 5'd0;
                    word_next            = 5'd0;
                    error_next           = 1'b0;
                    was_loaded_next      = loaded_reg[idx_reg];
                    loaded_next[idx_reg] = 1'b0;
                    status_next          = 3'b000;
                    wait_next            = 1'b0;
                    state_next           = LOAD_WAIT;
                end
            end

            // The loaded bit is seen low from the cycle of go_reg on. code_in_use of the second
            // cycle after that is the one that reaches in_use_reg for the check.
            LOAD_WAIT: begin
                wait_next = 1'b1;
                if (wait_reg) begin
                    state_next = LOAD_CHECK;
                end
            end

            LOAD_CHECK: begin
                if (in_use_reg[code_reg]) begin
                    loaded_next[code_reg]       = was_loaded_reg;
                    status_next[STATUS_REFUSED] = 1'b1;
                    ev_refused_next             = 1'b1;
                    state_next                  = LOAD_IDLE;
                end else begin
                    inval_next = 1'b1;
                    len_next   = plan_len;
                    state_next = LOAD_REQ;
                end
            end

            LOAD_REQ: begin
                if (req_sent_reg) begin
                    issued_next     = issued_reg + {1'b0, len_reg} + 5'd1;
                    addr_beat_next  = beat_sum[BEAT_W-1:0];
                    page_carry_next = beat_sum[BEAT_W];
                    state_next      = LOAD_DATA;
                end
            end

            LOAD_DATA: begin
                if (beat_reg) begin
                    word_next = word_reg + 5'd1;
                    if (beat_err_reg) begin
                        error_next = 1'b1;
                    end
                    if (beat_last_reg) begin
                        if (error_reg || beat_err_reg || issued_reg == IMAGE_WORDS[4:0]) begin
                            state_next = LOAD_END;
                        end else begin
                            addr_page_next  = plan_page;
                            page_carry_next = 1'b0;
                            len_next        = plan_len;
                            state_next      = LOAD_REQ;
                        end
                    end
                end
            end

            LOAD_END: begin
                if (!chip_wr_valid) begin
                    if (error_reg) begin
                        status_next[STATUS_ERROR] = 1'b1;
                        ev_error_next             = 1'b1;
                    end else begin
                        loaded_next[code_reg]    = 1'b1;
                        status_next[STATUS_DONE] = 1'b1;
                        ev_done_next             = 1'b1;
                    end
                    state_next = LOAD_IDLE;
                end
            end

            default: begin
                state_next = LOAD_IDLE;
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= LOAD_IDLE;
            wait_reg       <= 1'b0;
            code_reg       <= {`BRQ_CODE_W{1'b0}};
            addr_page_reg  <= {AW - PAGE_W{1'b0}};
            addr_beat_reg  <= {BEAT_W{1'b0}};
            page_carry_reg <= 1'b0;
            len_reg        <= 4'd0;
            issued_reg     <= 5'd0;
            word_reg       <= 5'd0;
            word_image_reg <= 1'b1;
            word_chip_reg  <= 1'b0;
            error_reg      <= 1'b0;
            was_loaded_reg <= 1'b0;
            loaded_reg     <= {`BRQ_NCODE{1'b0}};
            status_reg     <= 3'b000;
            ev_done_reg    <= 1'b0;
            ev_refused_reg <= 1'b0;
            ev_error_reg   <= 1'b0;
            inval_reg      <= 1'b0;
            chip_valid_reg <= 1'b0;
            chip_word_reg  <= {WORD_W{1'b0}};
        end else begin
            state_reg      <= state_next;
            wait_reg       <= wait_next;
            code_reg       <= code_next;
            addr_page_reg  <= addr_page_next;
            addr_beat_reg  <= addr_beat_next;
            page_carry_reg <= page_carry_next;
            len_reg        <= len_next;
            issued_reg     <= issued_next;
            word_reg       <= word_next;
            word_image_reg <= word_next < IMAGE_WORDS[4:0];
            word_chip_reg  <= word_next >= FIRST_CHIP_WORD[4:0] && word_next < IMAGE_WORDS[4:0];
            error_reg      <= error_next;
            was_loaded_reg <= was_loaded_next;
            loaded_reg     <= loaded_next;
            status_reg     <= status_next;
            ev_done_reg    <= ev_done_next;
            ev_refused_reg <= ev_refused_next;
            ev_error_reg   <= ev_error_next;
            inval_reg      <= inval_next;
            chip_valid_reg <= chip_valid_next;
            chip_word_reg  <= chip_word_next;
        end
    end

    // TABLE CODE
    // The sign tables decode their write enables from a copy of code_reg, which has a large
    // fanout of its own. The copy is marked keep so that synthesis does not merge it.
    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            table_code_reg <= {`BRQ_CODE_W{1'b0}};
        end else begin
            table_code_reg <= code_next;
        end
    end

    // COMMAND REGISTERS
    // The load command and code_in_use are taken into registers as they arrive. The
    // command is started from them a cycle later, but the busy flag, the cleared status and
    // the dropped loaded bit are shown from go_reg, so they are seen as early as before.
    always @(posedge clk) begin
        if (!rst_n) begin
            go_reg <= 1'b0;
        end else begin
            go_reg <= code_load_go;
        end
    end

    always @(posedge clk) begin
        idx_reg       <= code_load_idx;
        load_addr_reg <= code_load_addr;
        in_use_reg    <= code_in_use;
    end

    // NEXT PAGE
    // The page after the current one is formed a cycle ahead, so that the plan of a burst
    // only selects it. The page changes only as a request is planned, and a request takes
    // two cycles at least, so the next page is always in place when the plan reads it.
    always @(posedge clk) begin
        page_up_reg <= addr_page_reg + {{(AW - PAGE_W - 1) {1'b0}}, 1'b1};
    end

    // REQUEST HANDSHAKE
    // The transfer of the request is taken into a register, which ends rd_req_valid and moves
    // the address on in the next cycle.
    always @(posedge clk) begin
        if (!rst_n) begin
            req_sent_reg <= 1'b0;
        end else begin
            req_sent_reg <= req_fire;
        end
    end

    // BEAT REGISTERS
    // Each beat is taken into registers as it arrives and counted in the next cycle. A chip
    // beat is offered to the chip memory from these registers in that cycle, and held in
    // chip_valid_reg and chip_data_reg while it waits, so beats are taken in the same cycles
    // as if they were decoded on arrival. The data is taken in every cycle, so that rd_ready
    // drives no enable of the 64 data bits. The kind of each word is decoded as it is
    // counted, to keep the count compares off rd_ready.
    always @(posedge clk) begin
        if (!rst_n) begin
            beat_reg <= 1'b0;
        end else begin
            beat_reg <= rd_valid && rd_ready;
        end
    end

    always @(posedge clk) begin
        beat_last_reg <= rd_last;
        beat_err_reg  <= rd_err;
        beat_data_reg <= rd_data;
        chip_data_reg <= chip_wr_data;
    end

    // CHIP BEAT HOLD
    // The data select of a waiting chip beat takes copies of chip_valid_reg, one for each 16
    // bits, so that the register behind rd_ready drives no data bit. The copies are marked
    // keep so that synthesis does not merge them.
    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            chip_hold_reg <= {HOLD_COPIES{1'b0}};
        end else begin
            chip_hold_reg <= {HOLD_COPIES{chip_valid_next}};
        end
    end

    integer part;

    always @(*) begin
        for (part = 0; part < HOLD_COPIES; part = part + 1) begin
            chip_data[HOLD_BITS*part+:HOLD_BITS] = chip_hold_reg[part]
                ? chip_data_reg[HOLD_BITS*part+:HOLD_BITS]
                : beat_data_reg[HOLD_BITS*part+:HOLD_BITS];
        end
    end

    // TABLE WRITES
    // The sign table words are written from the beat registers, so that the read channel
    // drives only registers and not the enables of the whole table.
    wire [2:0] table_we = {3{beat_good}} & {word_reg == 5'd2, word_reg == 5'd1, word_reg == 5'd0};

    // OUTPUTS
    reg [`BRQ_NCODE-1:0] drop_mask;
    integer code;

    always @(*) begin
        for (code = 0; code < `BRQ_NCODE; code = code + 1) begin
            drop_mask[code] = go_reg && idx_reg == code[`BRQ_CODE_W-1:0];
        end
    end

    assign code_busy = go_reg || (state_reg != LOAD_IDLE);
    assign code_status = go_reg ? 3'b000 : status_reg;
    assign code_loaded = loaded_reg & ~drop_mask;
    assign ev_code_done = ev_done_reg;
    assign ev_code_refused = ev_refused_reg;
    assign ev_code_error = ev_error_reg;

    assign rd_req_valid = (state_reg == LOAD_REQ) & ~req_sent_reg;
    assign rd_req_addr = {addr_page_reg, addr_beat_reg, {ALIGN_W{1'b0}}};
    assign rd_req_len = len_reg;
    assign rd_ready = (state_reg == LOAD_DATA) & ~chip_wr_valid & ~(beat_reg & beat_last_reg);

    assign inval_valid = inval_reg;
    assign inval_code = code_reg;

    assign table_base_we = table_we[0];
    assign table_sign_lo_we = table_we[1];
    assign table_sign_hi_we = table_we[2];
    assign table_code = table_code_reg;
    assign table_data = beat_data_reg;

    assign chip_wr_valid = chip_valid_reg | beat_chip;
    assign chip_wr_code = code_reg;
    assign chip_wr_word     = chip_valid_reg ? chip_word_reg
        : word_reg[WORD_W-1:0] - FIRST_CHIP_WORD[WORD_W-1:0];
    assign chip_wr_data = chip_data;

endmodule

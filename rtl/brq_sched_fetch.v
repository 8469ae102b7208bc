// Descriptor fetch for all contexts, one descriptor at a time
`include "brq_defs.vh"

module brq_sched_fetch #(
    parameter CD_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // CONTEXTS
    input wire [            `BRQ_NCTX-1:0] fetch_want,
    input wire [            `BRQ_NCTX-1:0] alloc_job,
    input wire [`BRQ_NCTX*`BRQ_AXI_AW-1:0] dring_base,
    input wire [          `BRQ_NCTX*4-1:0] dring_log2,
    input wire [         `BRQ_NCTX*16-1:0] dring_tail,
    input wire                             check_busy,

    // EVENTS
    output wire                   alloc_valid,
    output wire [ `BRQ_CTX_W-1:0] fetch_ctx,
    output wire                   fetch_job,
    output wire                   head_valid,
    output wire                   head_index,
    output wire                   word_valid,
    output wire [            5:0] word_index,
    output wire [`BRQ_AXI_DW-1:0] word_data,
    output wire                   fetch_done_valid,
    output wire                   fetch_err_valid,

    // DESCRIPTOR STORE
    output wire                   st_valid,
    output wire [            9:0] st_addr,
    output wire [`BRQ_AXI_DW-1:0] st_data,
    input  wire                   st_ready,

    // MEMORY CLIENT
    output wire                   desc_rd_req_valid,
    input  wire                   desc_rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] desc_rd_req_addr,
    output wire [            3:0] desc_rd_req_len,
    input  wire                   desc_rd_valid,
    output wire                   desc_rd_ready,
    input  wire [`BRQ_AXI_DW-1:0] desc_rd_data,
    input  wire                   desc_rd_last,
    input  wire                   desc_rd_err
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;

    // The first burst takes the head words and the first satellite and cell word, so a job of
    // one satellite and one cell is read in one burst.
    localparam [5:0] HEAD_WORDS = 6'd4;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_ALLOC = 3'd1;
    localparam [2:0] ST_ADDR = 3'd2;
    localparam [2:0] ST_REQ = 3'd3;
    localparam [2:0] ST_DATA = 3'd4;
    localparam [2:0] ST_DONE = 3'd5;
    localparam [2:0] ST_ERR = 3'd6;
    localparam [2:0] ST_GAP = 3'd7;

    reg     [   2:0] state_reg;
    reg     [   2:0] state_next;
    reg     [CW-1:0] ctx_reg;
    reg     [CW-1:0] ctx_next;
    reg              job_reg;
    reg     [   6:0] addr_mid_reg;  // address bits 15 to 9
    reg              addr_carry_reg;
    reg     [  15:0] addr_hi_reg;
    reg     [   5:0] word_reg;  // next word to request
    reg     [   5:0] beat_reg;  // index of the next beat to arrive
    reg     [   5:0] left_reg;  // words still to request
    reg              first_reg;
    reg              err_reg;
    reg     [   1:0] gap_reg;

    // ROUND ROBIN PICK
    reg     [CW-1:0] last_ctx_reg;
    reg     [CW-1:0] pick;
    reg              pick_any;
    integer          i;
    always @(*) begin
        pick     = last_ctx_reg;
        pick_any = 1'b0;
        for (i = NCTX; i >= 1; i = i - 1) begin
            if (fetch_want[(last_ctx_reg+i[CW-1:0])%NCTX]) begin
                pick     = last_ctx_reg + i[CW-1:0];
                pick_any = 1'b1;
            end
        end
    end

    // SLOT ADDRESS
    // The ring base is 512-byte aligned, so its low nine bits are not read
    wire [22:0] base = dring_base[ctx_reg*`BRQ_AXI_AW+9+:23];
    wire [3:0] log2 = dring_log2[ctx_reg*4+:4];
    wire [7:0] tail = dring_tail[ctx_reg*16+:8];
    wire [7:0] slot_mask = (log2 >= 4'd8) ? 8'hFF : ((8'd1 << log2) - 8'd1);
    wire [7:0] slot = tail & slot_mask;
    wire [7:0] slot_lo = {1'b0, base[6:0]} + {1'b0, slot[6:0]};

    // BURST LENGTH
    wire [5:0] burst_words = (left_reg > 6'd16) ? 6'd16 : left_reg;

    // HEAD DECODE
    wire [5:0] head_nsat = {1'b0, desc_rd_data[`BRQ_D0_NSAT]};
    wire [5:0] head_ncell = desc_rd_data[`BRQ_D0_NCELL];
    wire head_counts_ok = (head_nsat != 6'd0) && (head_nsat <= 6'd16) && (head_ncell != 6'd0)
        && (head_ncell <= 6'd32);
    // In the CD build a CD job has three grid words behind its cell words
    wire [5:0] head_grid = (CD_BUILD != 0) && desc_rd_data[`BRQ_D0_CD] ? 6'd3 : 6'd0;

    wire beat = desc_rd_valid & desc_rd_ready;

    // WORD 0 COUNTS
    // Validation decides its count check three cycles after word 0, and a satellite word
    // needs that result to issue its sign check, so word 2 is taken no earlier.
    reg counts_ok_reg;
    reg [5:0] total_reg;
    reg [1:0] settle_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            counts_ok_reg <= 1'b0;
            total_reg     <= 6'd0;
            settle_reg    <= 2'd0;
        end else begin
            if (beat && beat_reg == 6'd0) begin
                counts_ok_reg <= head_counts_ok;
                total_reg     <= head_nsat + head_ncell + head_grid;
                settle_reg    <= 2'd2;
            end else if (settle_reg != 2'd0) begin
                settle_reg <= settle_reg - 2'd1;
            end
        end
    end

    always @(*) begin
        state_next = state_reg;
        ctx_next   = ctx_reg;
        case (state_reg)
            ST_IDLE: begin
                if (pick_any && !check_busy) begin
                    ctx_next   = pick;
                    state_next = ST_ALLOC;
                end
            end
            // A pick whose context no longer wants a fetch is dropped
            ST_ALLOC: state_next = fetch_want[ctx_reg] ? ST_ADDR : ST_IDLE;
            ST_ADDR:  state_next = ST_REQ;
            ST_REQ: begin
                if (desc_rd_req_ready) begin
                    state_next = ST_DATA;
                end
            end
            ST_DATA: begin
                if (beat && desc_rd_last) begin
                    if (err_reg || desc_rd_err) begin
                        state_next = ST_ERR;
                    end else if (first_reg) begin
                        state_next = (counts_ok_reg && total_reg > 6'd2) ? ST_REQ : ST_DONE;
                    end else begin
                        state_next = (left_reg == 6'd0) ? ST_DONE : ST_REQ;
                    end
                end
            end
            ST_DONE:  state_next = ST_GAP;
            ST_ERR:   state_next = ST_GAP;
            default: begin
                if (gap_reg == 2'd0) begin
                    state_next = ST_IDLE;
                end
            end
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= ST_IDLE;
            ctx_reg        <= {CW{1'b0}};
            job_reg        <= 1'b0;
            last_ctx_reg   <= {CW{1'b1}};
            addr_mid_reg   <= 7'd0;
            addr_carry_reg <= 1'b0;
            addr_hi_reg    <= 16'd0;
            word_reg       <= 6'd0;
            beat_reg       <= 6'd0;
            left_reg       <= 6'd0;
            first_reg      <= 1'b0;
            err_reg        <= 1'b0;
            gap_reg        <= 2'd0;
        end else begin
            state_reg <= state_next;
            ctx_reg   <= ctx_next;

            if (state_reg == ST_IDLE && pick_any && !check_busy) begin
                last_ctx_reg <= pick;
            end

            // Slot address, upper half a cycle later with the carry
            if (alloc_valid) begin
                job_reg        <= alloc_job[ctx_reg];
                addr_mid_reg   <= slot_lo[6:0];
                addr_carry_reg <= slot_lo[7];
                word_reg       <= 6'd0;
                beat_reg       <= 6'd0;
                left_reg       <= HEAD_WORDS;
                first_reg      <= 1'b1;
                err_reg        <= 1'b0;
            end
            if (state_reg == ST_ADDR) begin
                addr_hi_reg <= base[22:7] + {15'd0, addr_carry_reg} + {15'd0, slot[7]};
            end

            if (state_reg == ST_REQ && desc_rd_req_ready) begin
                word_reg <= word_reg + burst_words;
                left_reg <= left_reg - burst_words;
            end

            if (beat) begin
                beat_reg <= beat_reg + 6'd1;
                err_reg  <= err_reg | desc_rd_err;
                if (desc_rd_last) begin
                    first_reg <= 1'b0;
                    if (first_reg) begin
                        left_reg <= total_reg - 6'd2;
                    end
                end
            end

            if (state_reg == ST_DONE || state_reg == ST_ERR) begin
                gap_reg <= 2'd2;
            end else if (gap_reg != 2'd0) begin
                gap_reg <= gap_reg - 2'd1;
            end
        end
    end

    // OUTPUTS
    // Words 2 and 3 of a descriptor whose counts are out of range are read and dropped
    wire data_word = (beat_reg >= 6'd2);
    wire data_kept = data_word & (counts_ok_reg | ~first_reg);
    wire data_hold = data_word & (settle_reg != 2'd0);

    assign alloc_valid       = (state_reg == ST_ALLOC) & fetch_want[ctx_reg];
    assign fetch_ctx         = ctx_reg;
    assign fetch_job         = (state_reg == ST_ALLOC) ? alloc_job[ctx_reg] : job_reg;
    assign head_valid        = beat & ~data_word;
    assign head_index        = beat_reg[0];
    assign word_valid        = beat & (~data_word | data_kept);
    assign word_index        = beat_reg;
    assign word_data         = desc_rd_data;
    assign fetch_done_valid  = (state_reg == ST_DONE);
    assign fetch_err_valid   = (state_reg == ST_ERR);

    assign st_valid          = (state_reg == ST_DATA) & desc_rd_valid & data_kept & ~data_hold;
    assign st_addr           = {ctx_reg, job_reg, beat_reg - 6'd2};
    assign st_data           = desc_rd_data;

    assign desc_rd_req_valid = (state_reg == ST_REQ);
    assign desc_rd_req_addr  = {addr_hi_reg, addr_mid_reg, word_reg, 3'd0};
    assign desc_rd_req_len   = burst_words[3:0] - 4'd1;
    assign desc_rd_ready     = (state_reg == ST_DATA) & ~data_hold & (~data_kept | st_ready);

endmodule

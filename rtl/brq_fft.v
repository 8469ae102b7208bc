// Forward transform, spectrum multiply or fill, normalization and inverse transform
`include "brq_defs.vh"

module brq_fft (
    input wire clk,
    input wire rst_n,

    // CHAIN INPUT
    input wire                        s_first,
    input wire                        s_valid,
    input wire [      `BRQ_TAG_W-1:0] s_tag,
    input wire [`BRQ_LANE_DATA_W-1:0] s_data,
    input wire                        s_fill_first,  // checked by the bound checker only
    input wire                        s_fill_valid,
    input wire [      `BRQ_LANES-1:0] s_fill_chips,

    // SPECTRUM CACHE
    output wire                        spec_en,
    output wire                        spec_we,
    output wire [    `BRQ_SPEC_AW-1:0] spec_addr,
    output wire [`BRQ_SPEC_WORD_W-1:0] spec_wdata,
    input  wire [`BRQ_SPEC_WORD_W-1:0] spec_rdata,
    output wire                        fill_done_valid,
    output wire [    `BRQ_ENTRY_W-1:0] fill_done_entry,
    output wire                        rel_mul_valid,
    output wire [    `BRQ_ENTRY_W-1:0] rel_mul_entry,

    // CHAIN OUTPUT
    output wire                        m_first,
    output wire                        m_valid,
    output wire [      `BRQ_TAG_W-1:0] m_tag,
    output wire [`BRQ_LANE_DATA_W-1:0] m_data
);

    localparam DATA_W = `BRQ_LANE_DATA_W;
    localparam SLOT = `BRQ_SLOT_CYCLES;
    localparam PHASE_W = `BRQ_SLOT_W;
    localparam [PHASE_W-1:0] PHASE_ONE = 1;
    localparam NPAIR = 5;

    // PIPELINE OFFSETS
    // Offsets count cycles from the input register to the first element of a block at each
    // point of the chain. Forward pair i has size 2^(11 - 2i), inverse pair i 2^(3 + 2i).
    function integer fwd_latency;
        input integer position;
        integer log2l;
        begin
            log2l       = 11 - 2 * position;
            fwd_latency = 5 + (position == 0 ? 0 : (1 << (log2l - 1)) + (1 << (log2l - 2)));
        end
    endfunction

    function integer inv_latency;
        input integer position;
        integer log2l;
        begin
            log2l       = 3 + 2 * position;
            inv_latency = 6 + (position == 0 ? 1 : (1 << (log2l - 4)) + (1 << (log2l - 3)));
        end
    endfunction

    function integer fwd_offset;
        input integer position;
        integer step;
        begin
            fwd_offset = 0;
            for (step = 0; step < position; step = step + 1) begin
                fwd_offset = fwd_offset + fwd_latency(step);
            end
        end
    endfunction

    localparam RADIX2_LAT = 2;  // forward radix-2 stage
    localparam SPEC_LAT = 8;  // forward output to product
    localparam NORM_LAT = 516;  // product to normalized block
    localparam OFF_RADIX2 = fwd_offset(NPAIR);
    localparam OFF_Y = OFF_RADIX2 + RADIX2_LAT;
    localparam OFF_P = OFF_Y + SPEC_LAT;
    localparam OFF_X = OFF_P + NORM_LAT;

    function integer inv_offset;
        input integer position;
        integer step;
        begin
            inv_offset = OFF_X + 1;
            for (step = 0; step < position; step = step + 1) begin
                inv_offset = inv_offset + inv_latency(step);
            end
        end
    endfunction

    localparam OFF_OUT = inv_offset(NPAIR);

    // Fixed latency from s_first to m_first: 1,604 cycles. The first spectrum cache access of
    // a slot, read or write, comes 540 cycles after its s_first. The bound checker reads both.
    localparam LATENCY = OFF_OUT + 1;
    localparam SPEC_PHASE = OFF_Y + 3;

    // Tag records hand a slot on at these offsets, never more than one slot apart.
    localparam OFF_MID = SLOT / 2;
    localparam OFF_NORM_READ = OFF_P + SLOT;
    localparam OFF_INV_MID = (OFF_X + OFF_OUT) / 2;

    // Phase of a point at an offset, and whether a block starts there; offsets wrap at a slot
    function [PHASE_W-1:0] phase_at;
        input [PHASE_W-1:0] phase;
        input integer offset;
        begin
            phase_at = phase - offset[PHASE_W-1:0];
        end
    endfunction

    function at_offset;
        input [PHASE_W-1:0] phase;
        input integer offset;
        begin
            at_offset = phase_at(phase, offset) == {PHASE_W{1'b0}};
        end
    endfunction

    // INPUT AND PHASE
    wire               s_start = s_first & s_valid;
    reg  [PHASE_W-1:0] phase_reg;  // local phase of the input register
    wire [PHASE_W-1:0] phase_step = phase_reg + PHASE_ONE;
    wire [PHASE_W-1:0] phase_next = s_start ? {PHASE_W{1'b0}} : phase_step;

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= {PHASE_W{1'b0}};
        end else begin
            phase_reg <= phase_next;
        end
    end

    reg rec_in_valid_reg;
    reg [`BRQ_TAG_W-1:0] rec_in_tag_reg;
    wire [1:0] in_kind = s_start ? s_tag[`BRQ_TAG_KIND] : rec_in_tag_reg[`BRQ_TAG_KIND];
    wire in_fill = (s_start | rec_in_valid_reg) & (in_kind == `BRQ_KIND_FILL) & s_fill_valid;
    reg [DATA_W-1:0] in_data_reg;
    integer lane;

    // Fill slots take the chips as +-16383 with zero Q.
    always @(posedge clk) begin
        for (lane = 0; lane < `BRQ_LANES; lane = lane + 1) begin
            if (in_fill) begin
                in_data_reg[32*lane+:32] <= {16'h0000, s_fill_chips[lane] ? 16'hc001 : 16'h3fff};
            end else begin
                in_data_reg[32*lane+:32] <= s_data[32*lane+:32];
            end
        end
    end

    // STAGE PHASES
    // The pairs take the phase of the next cycle and register what they need of it.
    reg [PHASE_W-1:0] spec_phase_reg;
    reg [PHASE_W-1:0] norm_phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            spec_phase_reg <= {PHASE_W{1'b0}};
            norm_phase_reg <= {PHASE_W{1'b0}};
        end else begin
            spec_phase_reg <= phase_at(phase_next, OFF_Y);
            norm_phase_reg <= phase_at(phase_next, OFF_P);
        end
    end

    // FORWARD TRANSFORM
    // The output, and so the spectrum cache, carries element {c[8:1], l1, c[0], l0} in lane
    // l = 2 l1 + l0 at cycle c, where element p holds bin bitrev11(p).
    wire [DATA_W-1:0] fwd_data[0:NPAIR];
    wire [DATA_W-1:0] y_data;

    assign fwd_data[0] = in_data_reg;

    genvar g;
    generate
        for (g = 0; g < NPAIR; g = g + 1) begin : g_fwd
            // Only the first pair sees a new block in the cycle after a start, so the others take
            // the phase from the count alone, which keeps s_start off their registers. After
            // the first start the starts keep the count.
            wire [PHASE_W-1:0] pair_phase_next = g == 0 ? phase_next : phase_at(
                phase_step, fwd_offset(g)
            );

            brq_fft_pair #(
                .LOG2L  (11 - 2 * g),
                .INVERSE(0)
            ) u_pair (
                .clk       (clk),
                .rst_n     (rst_n),
                .phase_next(pair_phase_next),
                .din       (fwd_data[g]),
                .dout      (fwd_data[g+1])
            );
        end
    endgenerate

    brq_fft_radix2 #(
        .INVERSE(0)
    ) u_fwd_radix2 (
        .clk(clk),
        .rst_n(rst_n),
        .phase0_next(phase_next[0] ^ OFF_RADIX2[0]),
        .din(fwd_data[NPAIR]),
        .dout(y_data)
    );

    // TAG RECORDS
    reg                   rec_mid_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_mid_tag_reg;
    reg                   rec_spec_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_spec_tag_reg;
    reg                   rec_nw_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_nw_tag_reg;
    reg                   rec_nr_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_nr_tag_reg;
    reg                   rec_inv_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_inv_tag_reg;
    reg                   rec_imid_valid_reg;
    reg  [`BRQ_TAG_W-1:0] rec_imid_tag_reg;
    reg                   m_first_reg;
    reg                   m_valid_reg;
    reg  [`BRQ_TAG_W-1:0] m_tag_reg;
    wire                  sn_valid;
    wire [           4:0] sn;
    wire [`BRQ_EXP_W-1:0] nr_exp = rec_nr_tag_reg[`BRQ_TAG_EXP];

    // HAND-ON ENABLES
    // The phase compares are registered a cycle ahead and s_start is applied last, so that the
    // input ports reach the enables of the wide tag records through one gate. A start clears
    // every enable but the input record's, whose offset is the only one at phase 0.
    localparam HAND_IN = 0;
    localparam HAND_MID = 1;
    localparam HAND_Y = 2;
    localparam HAND_P = 3;
    localparam HAND_NORM_READ = 4;
    localparam HAND_X = 5;
    localparam HAND_INV_MID = 6;
    localparam HAND_OUT = 7;
    localparam HANDS = 8;

    function [HANDS-1:0] hand_compare;
        input [PHASE_W-1:0] phase;
        begin
            hand_compare[HAND_IN]        = at_offset(phase, -1);
            hand_compare[HAND_MID]       = at_offset(phase, OFF_MID - 1);
            hand_compare[HAND_Y]         = at_offset(phase, OFF_Y - 1);
            hand_compare[HAND_P]         = at_offset(phase, OFF_P - 1);
            hand_compare[HAND_NORM_READ] = at_offset(phase, OFF_NORM_READ - 1);
            hand_compare[HAND_X]         = at_offset(phase, OFF_X - 1);
            hand_compare[HAND_INV_MID]   = at_offset(phase, OFF_INV_MID - 1);
            hand_compare[HAND_OUT]       = at_offset(phase, OFF_OUT - 1);
        end
    endfunction

    reg [HANDS-1:0] hand_reg;  // hand_compare of the current phase
    wire [HANDS-1:0] hand = {
        hand_reg[HANDS-1:1] & {(HANDS - 1) {~s_start}}, hand_reg[HAND_IN] | s_start
    };

    always @(posedge clk) begin
        if (!rst_n) begin
            hand_reg <= hand_compare({PHASE_W{1'b0}});
        end else begin
            hand_reg <= s_start ? hand_compare({PHASE_W{1'b0}}) : hand_compare(phase_step);
        end
    end

    // A block slot leaves with EXP = sf + sn + 22; every other kind keeps its tag.
    always @(posedge clk) begin
        if (hand[HAND_IN]) begin
            rec_in_tag_reg <= s_tag;
        end
        if (hand[HAND_MID]) begin
            rec_mid_tag_reg <= rec_in_tag_reg;
        end
        if (hand[HAND_Y]) begin
            rec_spec_tag_reg <= rec_mid_tag_reg;
        end
        if (hand[HAND_P]) begin
            rec_nw_tag_reg <= rec_spec_tag_reg;
        end
        if (hand[HAND_NORM_READ]) begin
            rec_nr_tag_reg <= rec_nw_tag_reg;
        end else if (sn_valid && rec_nr_tag_reg[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK) begin
            rec_nr_tag_reg[`BRQ_TAG_EXP] <= nr_exp + {{(`BRQ_EXP_W - 5) {sn[4]}}, sn} +
                `BRQ_EXP_W'd22;
        end
        if (hand[HAND_X]) begin
            rec_inv_tag_reg <= rec_nr_tag_reg;
        end
        if (hand[HAND_INV_MID]) begin
            rec_imid_tag_reg <= rec_inv_tag_reg;
        end
        if (hand[HAND_OUT]) begin
            m_tag_reg <= rec_imid_tag_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            rec_in_valid_reg   <= 1'b0;
            rec_mid_valid_reg  <= 1'b0;
            rec_spec_valid_reg <= 1'b0;
            rec_nw_valid_reg   <= 1'b0;
            rec_nr_valid_reg   <= 1'b0;
            rec_inv_valid_reg  <= 1'b0;
            rec_imid_valid_reg <= 1'b0;
            m_valid_reg        <= 1'b0;
            m_first_reg        <= 1'b0;
        end else begin
            if (hand[HAND_IN]) begin
                rec_in_valid_reg <= s_start;
            end
            if (hand[HAND_MID]) begin
                rec_mid_valid_reg <= rec_in_valid_reg;
            end
            if (hand[HAND_Y]) begin
                rec_spec_valid_reg <= rec_mid_valid_reg;
            end
            if (hand[HAND_P]) begin
                rec_nw_valid_reg <= rec_spec_valid_reg;
            end
            if (hand[HAND_NORM_READ]) begin
                rec_nr_valid_reg <= rec_nw_valid_reg;
            end
            if (hand[HAND_X]) begin
                rec_inv_valid_reg <= rec_nr_valid_reg;
            end
            if (hand[HAND_INV_MID]) begin
                rec_imid_valid_reg <= rec_inv_valid_reg;
            end
            if (hand[HAND_OUT]) begin
                m_valid_reg <= rec_imid_valid_reg;
            end
            m_first_reg <= hand[HAND_OUT] & rec_imid_valid_reg;
        end
    end

    // SPECTRUM
    wire [`BRQ_LANES*48-1:0] product;
    wire [              1:0] spec_kind = rec_spec_tag_reg[`BRQ_TAG_KIND];

    brq_fft_spec u_spec (
        .clk            (clk),
        .rst_n          (rst_n),
        .phase          (spec_phase_reg),
        .y              (y_data),
        .slot_read      (rec_spec_valid_reg && spec_kind == `BRQ_KIND_BLOCK),
        .slot_write     (rec_spec_valid_reg && spec_kind == `BRQ_KIND_FILL),
        .slot_entry     (rec_spec_tag_reg[`BRQ_TAG_ENTRY]),
        .slot_release   (rec_spec_tag_reg[`BRQ_TAG_DHI] && rec_spec_tag_reg[`BRQ_TAG_CLAST]),
        .spec_en        (spec_en),
        .spec_we        (spec_we),
        .spec_addr      (spec_addr),
        .spec_wdata     (spec_wdata),
        .spec_rdata     (spec_rdata),
        .fill_done_valid(fill_done_valid),
        .fill_done_entry(fill_done_entry),
        .rel_mul_valid  (rel_mul_valid),
        .rel_mul_entry  (rel_mul_entry),
        .product        (product)
    );

    // NORMALIZATION
    wire [DATA_W-1:0] x_data;

    brq_fft_norm u_norm (
        .clk     (clk),
        .rst_n   (rst_n),
        .phase   (norm_phase_reg),
        .product (product),
        .x       (x_data),
        .sn_valid(sn_valid),
        .sn      (sn)
    );

    // INVERSE TRANSFORM
    // The output carries code phase 512 l + t in lane l at cycle t.
    wire [DATA_W-1:0] inv_data[0:NPAIR];

    brq_fft_radix2 #(
        .INVERSE(1)
    ) u_inv_radix2 (
        .clk(clk),
        .rst_n(rst_n),
        .phase0_next(1'b0),
        .din(x_data),
        .dout(inv_data[0])
    );

    generate
        for (g = 0; g < NPAIR; g = g + 1) begin : g_inv
            wire [PHASE_W-1:0] pair_phase_next = phase_at(phase_step, inv_offset(g));

            brq_fft_pair #(
                .LOG2L  (3 + 2 * g),
                .INVERSE(1)
            ) u_pair (
                .clk       (clk),
                .rst_n     (rst_n),
                .phase_next(pair_phase_next),
                .din       (inv_data[g]),
                .dout      (inv_data[g+1])
            );
        end
    endgenerate

    // OUTPUT
    assign m_first = m_first_reg;
    assign m_valid = m_valid_reg;
    assign m_tag   = m_tag_reg;
    assign m_data  = inv_data[NPAIR];

endmodule

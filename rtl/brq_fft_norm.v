// Normalization buffer: holds one block, finds its bit length and releases it shifted by sn
`include "brq_defs.vh"

module brq_fft_norm (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 8:0] phase,     // local phase of product
    input  wire [   `BRQ_LANES*48-1:0] product,   // lane l: {Q[23:0], I[23:0]}
    output wire [`BRQ_LANE_DATA_W-1:0] x,         // normalized block, 516 cycles later
    output wire                        sn_valid,  // sn of the block now being released
    output wire [                 4:0] sn
);

    localparam LANES = `BRQ_LANES;
    localparam COMPS = 2 * LANES;
    localparam WORD_W = LANES * 48;
    localparam PROD_W = 24;
    localparam SLOT = `BRQ_SLOT_CYCLES;
    localparam LAST = SLOT - 1;
    localparam [8:0] LAST_PHASE = LAST[8:0];

    // PING-PONG HALVES
    // Each half takes a whole block in product order and gives it back in the same order
    // during the next block, while the other half is written.
    reg               bank_reg;  // half being written
    reg               read_bank_reg;  // half read in the previous cycle
    wire [WORD_W-1:0] rdata0;
    wire [WORD_W-1:0] rdata1;

    always @(posedge clk) begin
        if (!rst_n) begin
            bank_reg      <= 1'b0;
            read_bank_reg <= 1'b1;
        end else begin
            if (phase == LAST_PHASE) begin
                bank_reg <= ~bank_reg;
            end
            read_bank_reg <= ~bank_reg;
        end
    end

    brq_ram_sp #(
        .DEPTH(SLOT),
        .WIDTH(WORD_W)
    ) u_half0 (
        .clk  (clk),
        .en   (1'b1),
        .we   (~bank_reg),
        .addr (phase),
        .wdata(product),
        .rdata(rdata0)
    );

    brq_ram_sp #(
        .DEPTH(SLOT),
        .WIDTH(WORD_W)
    ) u_half1 (
        .clk  (clk),
        .en   (1'b1),
        .we   (bank_reg),
        .addr (phase),
        .wdata(product),
        .rdata(rdata1)
    );

    reg [WORD_W-1:0] stored_reg;

    always @(posedge clk) begin
        stored_reg <= read_bank_reg ? rdata1 : rdata0;
    end

    // MAGNITUDES
    // The OR of all magnitudes has the bit length of their maximum, so no compare chain
    // is needed. Negation is split at bit 12 with a registered carry.
    reg     [      11:0] low_mag_reg  [0:COMPS-1];
    reg                  low_carry_reg[0:COMPS-1];
    reg     [      11:0] high_src_reg [0:COMPS-1];
    reg     [      12:0] low_abs      [0:COMPS-1];
    reg     [      11:0] high_src     [0:COMPS-1];
    reg                  first1_reg;
    reg                  last1_reg;
    reg                  last2_reg;
    reg     [PROD_W-1:0] or_reg;
    reg     [PROD_W-1:0] or_next;
    reg     [      11:0] high_abs;
    integer              comp;

    always @(*) begin
        for (comp = 0; comp < COMPS; comp = comp + 1) begin
            if (product[PROD_W*comp+PROD_W-1]) begin
                low_abs[comp]  = {1'b0, ~product[PROD_W*comp+:12]} + 13'd1;
                high_src[comp] = ~product[PROD_W*comp+12+:12];
            end else begin
                low_abs[comp]  = {1'b0, product[PROD_W*comp+:12]};
                high_src[comp] = product[PROD_W*comp+12+:12];
            end
        end
    end

    always @(posedge clk) begin
        for (comp = 0; comp < COMPS; comp = comp + 1) begin
            low_mag_reg[comp]   <= low_abs[comp][11:0];
            low_carry_reg[comp] <= low_abs[comp][12];
            high_src_reg[comp]  <= high_src[comp];
        end
        first1_reg <= phase == 9'd0;
        last1_reg  <= phase == LAST_PHASE;
        last2_reg  <= last1_reg;
    end

    always @(*) begin
        or_next = first1_reg ? {PROD_W{1'b0}} : or_reg;
        for (comp = 0; comp < COMPS; comp = comp + 1) begin
            high_abs = high_src_reg[comp] + {11'd0, low_carry_reg[comp]};
            or_next  = or_next | {high_abs, low_mag_reg[comp]};
        end
    end

    always @(posedge clk) begin
        or_reg <= or_next;
    end

    // SHIFT OF THE BLOCK
    // sn = bitlen - 14; the release shifts right by sn - 1 and rounds with a halving add,
    // or shifts left by -sn.
    reg           sn_valid_reg;
    reg     [4:0] sn_reg;
    reg           right_reg;
    reg     [3:0] amount_reg;
    reg     [4:0] length;
    integer       bit_index;

    always @(*) begin
        length = 5'd0;
        for (bit_index = 0; bit_index < PROD_W; bit_index = bit_index + 1) begin
            if (or_reg[bit_index]) begin
                length = bit_index[4:0] + 5'd1;
            end
        end
    end

    always @(posedge clk) begin
        if (last2_reg) begin
            if (length == 5'd0) begin
                sn_reg     <= 5'd0;
                right_reg  <= 1'b0;
                amount_reg <= 4'd0;
            end else if (length > 5'd14) begin
                sn_reg     <= length - 5'd14;
                right_reg  <= 1'b1;
                amount_reg <= length[3:0] - 4'd15;
            end else begin
                sn_reg     <= length - 5'd14;
                right_reg  <= 1'b0;
                amount_reg <= 4'd14 - length[3:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sn_valid_reg <= 1'b0;
        end else begin
            sn_valid_reg <= last2_reg;
        end
    end

    assign sn_valid = sn_valid_reg;
    assign sn       = sn_reg;

    // RELEASE
    reg [PROD_W-1:0] shifted_full      [0:COMPS-1];
    reg [      16:0] shifted_reg       [0:COMPS-1];
    reg              shifted_right_reg;
    reg [      16:0] rounded           [0:COMPS-1];
    reg [      15:0] x_reg             [0:COMPS-1];

    always @(*) begin
        for (comp = 0; comp < COMPS; comp = comp + 1) begin
            if (right_reg) begin
                shifted_full[comp] = $signed(stored_reg[PROD_W*comp+:PROD_W]) >>> amount_reg;
            end else begin
                shifted_full[comp] = stored_reg[PROD_W*comp+:PROD_W] << amount_reg;
            end
            rounded[comp] = shifted_reg[comp] + 17'd1;
        end
    end

    always @(posedge clk) begin
        shifted_right_reg <= right_reg;
        for (comp = 0; comp < COMPS; comp = comp + 1) begin
            shifted_reg[comp] <= shifted_full[comp][16:0];
            x_reg[comp]       <= shifted_right_reg ? rounded[comp][16:1] : shifted_reg[comp][15:0];
        end
    end

    genvar g;
    generate
        for (g = 0; g < COMPS; g = g + 1) begin : g_out
            assign x[16*g+:16] = x_reg[g];

            // The shifted value fits 17 bits, and the halving add drops bit 0.
            wire unused_bits = ^{shifted_full[g][PROD_W-1:17], rounded[g][0]};
        end
    endgenerate

endmodule

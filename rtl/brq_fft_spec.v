// Spectrum stage: quantized cache writes for fill slots, product with conj(C) for block slots
`include "brq_defs.vh"

module brq_fft_spec (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 8:0] phase,            // local phase of y
    input  wire [`BRQ_LANE_DATA_W-1:0] y,                // forward output
    input  wire                        slot_read,        // block slot
    input  wire                        slot_write,       // fill slot
    input  wire [    `BRQ_ENTRY_W-1:0] slot_entry,
    input  wire                        slot_release,     // block slot with JLAST
    input  wire [      `BRQ_CTX_W-1:0] slot_ctx,
    input  wire                        slot_job,
    output wire                        spec_en,
    output wire                        spec_we,
    output wire [    `BRQ_SPEC_AW-1:0] spec_addr,
    output wire [`BRQ_SPEC_WORD_W-1:0] spec_wdata,
    input  wire [`BRQ_SPEC_WORD_W-1:0] spec_rdata,
    output wire                        fill_done_valid,
    output wire [    `BRQ_ENTRY_W-1:0] fill_done_entry,
    output wire                        rel_mul_valid,
    output wire [      `BRQ_CTX_W-1:0] rel_mul_ctx,
    output wire                        rel_mul_job,
    output wire [   `BRQ_LANES*48-1:0] product           // lane l: {Q[23:0], I[23:0]}
);

    localparam LANES = `BRQ_LANES;
    localparam Y_DELAY = 5;  // cycles from y to the registered cache read data

    // STAGE 1: ROUNDING ADD
    reg     [            12:0] round_reg    [0:2*LANES-1];  // (y + 8) >> 4 per component
    reg                        read1_reg;
    reg                        write1_reg;
    reg                        last1_reg;
    reg                        release1_reg;
    reg     [`BRQ_SPEC_AW-1:0] addr1_reg;
    reg     [`BRQ_ENTRY_W-1:0] entry1_reg;
    reg     [  `BRQ_CTX_W-1:0] ctx1_reg;
    reg                        job1_reg;
    reg     [            16:0] rounded      [0:2*LANES-1];
    integer                    comp;

    always @(*) begin
        for (comp = 0; comp < 2 * LANES; comp = comp + 1) begin
            rounded[comp] = {y[16*comp+15], y[16*comp+:16]} + 17'd8;
        end
    end

    always @(posedge clk) begin
        for (comp = 0; comp < 2 * LANES; comp = comp + 1) begin
            round_reg[comp] <= rounded[comp][16:4];
        end
        addr1_reg    <= {slot_entry, phase};
        entry1_reg   <= slot_entry;
        last1_reg    <= phase == 9'd511;
        release1_reg <= slot_release;
        ctx1_reg     <= slot_ctx;
        job1_reg     <= slot_job;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            read1_reg  <= 1'b0;
            write1_reg <= 1'b0;
        end else begin
            read1_reg  <= slot_read;
            write1_reg <= slot_write;
        end
    end

    // STAGE 2: CLAMP AND CACHE PORT
    function [7:0] clamp;
        input [12:0] value;
        begin
            if ($signed(value) > 13'sd127) begin
                clamp = 8'sd127;
            end else if ($signed(value) < -13'sd127) begin
                clamp = -8'sd127;
            end else begin
                clamp = value[7:0];
            end
        end
    endfunction

    reg                            spec_en_reg;
    reg                            spec_we_reg;
    reg     [    `BRQ_SPEC_AW-1:0] spec_addr_reg;
    reg     [`BRQ_SPEC_WORD_W-1:0] spec_wdata_reg;
    reg                            fill_last_reg;
    reg     [    `BRQ_ENTRY_W-1:0] fill_entry_reg;
    reg                            fill_done_reg;
    reg     [    `BRQ_ENTRY_W-1:0] fill_done_entry_reg;
    reg     [                 4:2] read_pipe_reg;  // a block read in flight, by stage
    reg     [                 5:2] release_pipe_reg;  // its last read, with JLAST
    reg     [      `BRQ_CTX_W-1:0] release_ctx_reg;
    reg                            release_job_reg;
    integer                        lane;

    always @(posedge clk) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            spec_wdata_reg[16*lane+:8]   <= clamp(round_reg[2*lane]);
            spec_wdata_reg[16*lane+8+:8] <= clamp(round_reg[2*lane+1]);
        end
        spec_addr_reg  <= addr1_reg;
        fill_entry_reg <= entry1_reg;
        if (read1_reg && last1_reg && release1_reg) begin
            release_ctx_reg <= ctx1_reg;
            release_job_reg <= job1_reg;
        end
        if (fill_last_reg) begin
            fill_done_entry_reg <= fill_entry_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            spec_en_reg      <= 1'b0;
            spec_we_reg      <= 1'b0;
            fill_last_reg    <= 1'b0;
            fill_done_reg    <= 1'b0;
            read_pipe_reg    <= 3'b000;
            release_pipe_reg <= 4'b0000;
        end else begin
            spec_en_reg      <= read1_reg | write1_reg;
            spec_we_reg      <= write1_reg;
            fill_last_reg    <= write1_reg & last1_reg;
            fill_done_reg    <= fill_last_reg;
            read_pipe_reg    <= {read_pipe_reg[3:2], read1_reg};
            release_pipe_reg <= {release_pipe_reg[4:2], read1_reg & last1_reg & release1_reg};
        end
    end

    assign spec_en         = spec_en_reg;
    assign spec_we         = spec_we_reg;
    assign spec_addr       = spec_addr_reg;
    assign spec_wdata      = spec_wdata_reg;
    assign fill_done_valid = fill_done_reg;
    assign fill_done_entry = fill_done_entry_reg;
    assign rel_mul_valid   = release_pipe_reg[5];
    assign rel_mul_ctx     = release_ctx_reg;
    assign rel_mul_job     = release_job_reg;

    // The rounding add keeps only its top 13 bits.
    genvar g;
    generate
        for (g = 0; g < 2 * LANES; g = g + 1) begin : g_unused
            wire unused_bits = ^rounded[g][3:0];
        end
    endgenerate

    // ALIGN Y WITH THE READ DATA
    // Slots other than block slots multiply by zero, so the inverse sees a zero block.
    reg     [`BRQ_LANE_DATA_W-1:0] y_delay_reg  [1:Y_DELAY];
    reg     [`BRQ_SPEC_WORD_W-1:0] spectrum_reg;
    integer                        step;

    always @(posedge clk) begin
        y_delay_reg[1] <= y;
        for (step = 2; step <= Y_DELAY; step = step + 1) begin
            y_delay_reg[step] <= y_delay_reg[step-1];
        end
        spectrum_reg <= read_pipe_reg[4] ? spec_rdata : {`BRQ_SPEC_WORD_W{1'b0}};
    end

    // PRODUCT Y conj(C) IN THREE STAGES
    // C is cut into a signed high nibble and an unsigned low one, so a stage holds a 16x4
    // product. PI = y_re c_re + y_im c_im and PQ = y_im c_re - y_re c_im. Fills clamp C to
    // +-127, so |P| < 2 * 32767 * 127 < 2^23 and 24 bits hold every product.
    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_lane
            wire signed [15:0] y_re = y_delay_reg[Y_DELAY][32*g+:16];
            wire signed [15:0] y_im = y_delay_reg[Y_DELAY][32*g+16+:16];
            wire signed [ 4:0] c_re_high = {spectrum_reg[16*g+7], spectrum_reg[16*g+4+:4]};
            wire signed [ 4:0] c_re_low = {1'b0, spectrum_reg[16*g+:4]};
            wire signed [ 4:0] c_im_high = {spectrum_reg[16*g+15], spectrum_reg[16*g+12+:4]};
            wire signed [ 4:0] c_im_low = {1'b0, spectrum_reg[16*g+8+:4]};

            // sliced products
            reg signed  [19:0] re_re_high_reg;
            reg signed  [19:0] re_re_low_reg;
            reg signed  [19:0] im_im_high_reg;
            reg signed  [19:0] im_im_low_reg;
            reg signed  [19:0] im_re_high_reg;
            reg signed  [19:0] im_re_low_reg;
            reg signed  [19:0] re_im_high_reg;
            reg signed  [19:0] re_im_low_reg;

            always @(posedge clk) begin
                re_re_high_reg <= y_re * c_re_high;
                re_re_low_reg  <= y_re * c_re_low;
                im_im_high_reg <= y_im * c_im_high;
                im_im_low_reg  <= y_im * c_im_low;
                im_re_high_reg <= y_im * c_re_high;
                im_re_low_reg  <= y_im * c_re_low;
                re_im_high_reg <= y_re * c_im_high;
                re_im_low_reg  <= y_re * c_im_low;
            end

            // terms on 24 bits; the subtracted ones enter inverted with +1 each
            wire [23:0] pi_t0 = {re_re_high_reg, 4'd0};
            wire [23:0] pi_t1 = {{4{re_re_low_reg[19]}}, re_re_low_reg};
            wire [23:0] pi_t2 = {im_im_high_reg, 4'd0};
            wire [23:0] pi_t3 = {{4{im_im_low_reg[19]}}, im_im_low_reg};
            wire [23:0] pq_t0 = {im_re_high_reg, 4'd0};
            wire [23:0] pq_t1 = {{4{im_re_low_reg[19]}}, im_re_low_reg};
            wire [23:0] pq_t2 = ~{re_im_high_reg, 4'd0};
            wire [23:0] pq_t3 = ~{{4{re_im_low_reg[19]}}, re_im_low_reg};

            // low halves
            wire [13:0] pi_low = {2'd0, pi_t0[11:0]} + {2'd0, pi_t1[11:0]} + {2'd0, pi_t2[11:0]} +
                {2'd0, pi_t3[11:0]};
            wire [13:0] pq_low = {2'd0, pq_t0[11:0]} + {2'd0, pq_t1[11:0]} + {2'd0, pq_t2[11:0]} +
                {2'd0, pq_t3[11:0]} + 14'd2;

            reg [11:0] pi_low_reg;
            reg [1:0] pi_carry_reg;
            reg [47:0] pi_high_reg;  // four high halves
            reg [11:0] pq_low_reg;
            reg [1:0] pq_carry_reg;
            reg [47:0] pq_high_reg;

            always @(posedge clk) begin
                pi_low_reg   <= pi_low[11:0];
                pi_carry_reg <= pi_low[13:12];
                pi_high_reg  <= {pi_t3[23:12], pi_t2[23:12], pi_t1[23:12], pi_t0[23:12]};
                pq_low_reg   <= pq_low[11:0];
                pq_carry_reg <= pq_low[13:12];
                pq_high_reg  <= {pq_t3[23:12], pq_t2[23:12], pq_t1[23:12], pq_t0[23:12]};
            end

            // high halves
            reg [23:0] pi_reg;
            reg [23:0] pq_reg;

            always @(posedge clk) begin
                pi_reg <= {
                    pi_high_reg[11:0] + pi_high_reg[23:12] + pi_high_reg[35:24] +
                           pi_high_reg[47:36] + {10'd0, pi_carry_reg},
                    pi_low_reg
                };
                pq_reg <= {
                    pq_high_reg[11:0] + pq_high_reg[23:12] + pq_high_reg[35:24] +
                           pq_high_reg[47:36] + {10'd0, pq_carry_reg},
                    pq_low_reg
                };
            end

            assign product[48*g+:48] = {pq_reg, pi_reg};
        end
    endgenerate

endmodule

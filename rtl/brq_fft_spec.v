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
    input  wire                        slot_release,     // last block of its satellite
    output wire                        spec_en,
    output wire                        spec_we,
    output wire [    `BRQ_SPEC_AW-1:0] spec_addr,
    output wire [`BRQ_SPEC_WORD_W-1:0] spec_wdata,
    input  wire [`BRQ_SPEC_WORD_W-1:0] spec_rdata,
    output wire                        fill_done_valid,
    output wire [    `BRQ_ENTRY_W-1:0] fill_done_entry,
    output wire                        rel_mul_valid,
    output wire [    `BRQ_ENTRY_W-1:0] rel_mul_entry,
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

    reg spec_en_reg;
    reg spec_we_reg;
    reg [`BRQ_SPEC_AW-1:0] spec_addr_reg;
    reg [`BRQ_SPEC_WORD_W-1:0] spec_wdata_reg;
    reg fill_last_reg;
    reg [`BRQ_ENTRY_W-1:0] fill_entry_reg;
    reg fill_done_reg;
    reg [`BRQ_ENTRY_W-1:0] fill_done_entry_reg;
    reg [4:2] read_pipe_reg;  // a block read in flight, by stage
    reg [5:2] release_pipe_reg;  // its last read, on the satellite's last block
    reg [`BRQ_ENTRY_W-1:0] release_entry_reg;
    integer lane;

    always @(posedge clk) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            spec_wdata_reg[16*lane+:8]   <= clamp(round_reg[2*lane]);
            spec_wdata_reg[16*lane+8+:8] <= clamp(round_reg[2*lane+1]);
        end
        spec_addr_reg  <= addr1_reg;
        fill_entry_reg <= entry1_reg;
        if (read1_reg && last1_reg && release1_reg) begin
            release_entry_reg <= entry1_reg;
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
    assign rel_mul_entry   = release_entry_reg;

    // The rounding add keeps only its top 13 bits.
    genvar g;
    generate
        for (g = 0; g < 2 * LANES; g = g + 1) begin : g_unused
            wire unused_bits = ^rounded[g][3:0];
        end
    endgenerate

    // ALIGN Y WITH THE READ DATA
    // Slots other than block slots multiply by zero, so the inverse sees a zero block.
    reg     [`BRQ_LANE_DATA_W-1:0] y_delay_reg                                      [1:Y_DELAY];
    reg     [`BRQ_SPEC_WORD_W-1:0] spectrum_reg;  // for the products with y_re
    reg     [`BRQ_SPEC_WORD_W-1:0] spectrum_copy_reg;  // for the products with y_im
    integer                        step;

    always @(posedge clk) begin
        y_delay_reg[1] <= y;
        for (step = 2; step <= Y_DELAY; step = step + 1) begin
            y_delay_reg[step] <= y_delay_reg[step-1];
        end
        spectrum_reg <= read_pipe_reg[4] ? spec_rdata : {`BRQ_SPEC_WORD_W{1'b0}};
    end

    // The copy halves the load of each bit of C. Its block is marked keep so that synthesis
    // does not merge it with spectrum_reg.
    (* keep *)
    always @(posedge clk) begin
        spectrum_copy_reg <= read_pipe_reg[4] ? spec_rdata : {`BRQ_SPEC_WORD_W{1'b0}};
    end

    // PRODUCT Y conj(C) IN THREE STAGES
    // C is cut into a signed high nibble and an unsigned low one, and y into an unsigned low
    // byte and a signed high one, so a stage holds an 8x5 product and no carry runs past 13
    // bits. PI = y_re c_re + y_im c_im and PQ = y_im c_re - y_re c_im. Fills clamp C to
    // +-127, so |P| < 2 * 32767 * 127 < 2^23 and 24 bits hold every product.
    localparam SUM_W = 24;
    localparam HALF_W = 12;
    localparam TERMS = 8;
    localparam WORDS = 3 * (TERMS + 1) - 4;  // the constant and one sum and carry per compressor

    // product p of nibble n and byte b is entry 2 n + b, worth p 2^(4 n + 8 b)
    function integer term_shift;
        input integer entry;
        begin
            term_shift = 4 * (entry >> 1) + 8 * (entry & 1);
        end
    endfunction

    function signed [8:0] y_byte;
        input [15:0] value;
        input integer entry;
        begin
            y_byte = ((entry & 1) != 0) ? {value[15], value[15:8]} : {1'b0, value[7:0]};
        end
    endfunction

    function signed [4:0] c_nibble;
        input [7:0] value;
        input integer entry;
        begin
            c_nibble = (entry >= 2) ? {value[7], value[7:4]} : {1'b0, value[3:0]};
        end
    endfunction

    // A product p enters as p with its sign bit flipped, which is p + 2^12, and a subtracted
    // one as ~p with its sign bit flipped, which is 2^12 - 1 - p. The constant takes back the
    // 2^12 of every term and the +1 of every subtracted one.
    function [SUM_W-1:0] term;
        input [12:0] value;
        input integer entry;
        input integer negate;
        reg [12:0] flipped;
        begin
            flipped = ((negate != 0) ? ~value : value) ^ 13'h1000;
            term    = {{(SUM_W - 13) {1'b0}}, flipped} << term_shift(entry);
        end
    endfunction

    // what the four terms of one product add beyond their value
    function [SUM_W-1:0] term_offset;
        input integer negate;
        integer entry;
        reg [SUM_W-1:0] excess;
        begin
            term_offset = {SUM_W{1'b0}};
            for (entry = 0; entry < 4; entry = entry + 1) begin
                excess      = (negate != 0) ? 24'h0fff : 24'h1000;
                term_offset = term_offset + (excess << term_shift(entry));
            end
        end
    endfunction

    localparam [SUM_W-1:0] PI_CONST = {SUM_W{1'b0}} - term_offset(0) - term_offset(0);
    localparam [SUM_W-1:0] PQ_CONST = {SUM_W{1'b0}} - term_offset(0) - term_offset(1);

    // The low halves of the terms and the constant stay below 7 * 2^12, so three carry bits
    // hold their sum.
    function [14:0] low_sum;
        input [TERMS*SUM_W-1:0] terms;
        input [HALF_W-1:0] constant;
        integer count;
        begin
            low_sum = {3'd0, constant};
            for (count = 0; count < TERMS; count = count + 1) begin
                low_sum = low_sum + {3'd0, terms[SUM_W*count+:HALF_W]};
            end
        end
    endfunction

    // 3:2 compressor on the high halves
    function [2*HALF_W-1:0] csa;
        input [HALF_W-1:0] a;
        input [HALF_W-1:0] b;
        input [HALF_W-1:0] c;
        reg [HALF_W-1:0] carry;
        begin
            carry = ((a & b) | (a & c) | (b & c)) << 1;
            csa   = {carry, a ^ b ^ c};
        end
    endfunction

    // The high halves are taken three at a time, oldest first, and each sum and carry join
    // the end of the queue until two words are left.
    function [2*HALF_W-1:0] compress;
        input [TERMS*SUM_W-1:0] terms;
        input [HALF_W-1:0] constant;
        reg [HALF_W-1:0] queue[0:WORDS-1];
        reg [2*HALF_W-1:0] pair;
        integer head;
        integer tail;
        begin
            for (tail = 0; tail < TERMS; tail = tail + 1) begin
                queue[tail] = terms[SUM_W*tail+HALF_W+:HALF_W];
            end
            queue[TERMS] = constant;
            head = 0;
            for (tail = TERMS + 1; tail < WORDS; tail = tail + 2) begin
                pair          = csa(queue[head], queue[head+1], queue[head+2]);
                queue[tail]   = pair[HALF_W-1:0];
                queue[tail+1] = pair[2*HALF_W-1:HALF_W];
                head          = head + 3;
            end
            compress = {queue[WORDS-1], queue[WORDS-2]};
        end
    endfunction

    generate
        for (g = 0; g < LANES; g = g + 1) begin : g_lane
            wire       [15:0] y_re = y_delay_reg[Y_DELAY][32*g+:16];
            wire       [15:0] y_im = y_delay_reg[Y_DELAY][32*g+16+:16];
            wire       [ 7:0] c_re = spectrum_reg[16*g+:8];
            wire       [ 7:0] c_im = spectrum_reg[16*g+8+:8];
            wire       [ 7:0] c_re_copy = spectrum_copy_reg[16*g+:8];
            wire       [ 7:0] c_im_copy = spectrum_copy_reg[16*g+8+:8];

            // sliced products
            reg signed [12:0] re_re_reg                                [0:3];  // y_re c_re
            reg signed [12:0] im_im_reg                                [0:3];  // y_im c_im
            reg signed [12:0] im_re_reg                                [0:3];  // y_im c_re
            reg signed [12:0] re_im_reg                                [0:3];  // y_re c_im
            integer           entry;

            always @(posedge clk) begin
                for (entry = 0; entry < 4; entry = entry + 1) begin
                    re_re_reg[entry] <= y_byte(y_re, entry) * c_nibble(c_re, entry);
                    im_im_reg[entry] <= y_byte(y_im, entry) * c_nibble(c_im_copy, entry);
                    im_re_reg[entry] <= y_byte(y_im, entry) * c_nibble(c_re_copy, entry);
                    re_im_reg[entry] <= y_byte(y_re, entry) * c_nibble(c_im, entry);
                end
            end

            reg [TERMS*SUM_W-1:0] pi_terms;
            reg [TERMS*SUM_W-1:0] pq_terms;

            always @(*) begin
                for (entry = 0; entry < 4; entry = entry + 1) begin
                    pi_terms[SUM_W*entry+:SUM_W]     = term(re_re_reg[entry], entry, 0);
                    pi_terms[SUM_W*(entry+4)+:SUM_W] = term(im_im_reg[entry], entry, 0);
                    pq_terms[SUM_W*entry+:SUM_W]     = term(im_re_reg[entry], entry, 0);
                    pq_terms[SUM_W*(entry+4)+:SUM_W] = term(re_im_reg[entry], entry, 1);
                end
            end

            // low halves and high carry-save
            wire [        14:0] pi_low = low_sum(pi_terms, PI_CONST[HALF_W-1:0]);
            wire [        14:0] pq_low = low_sum(pq_terms, PQ_CONST[HALF_W-1:0]);

            reg  [  HALF_W-1:0] pi_low_reg;
            reg  [         2:0] pi_carry_reg;
            reg  [2*HALF_W-1:0] pi_save_reg;
            reg  [  HALF_W-1:0] pq_low_reg;
            reg  [         2:0] pq_carry_reg;
            reg  [2*HALF_W-1:0] pq_save_reg;

            always @(posedge clk) begin
                pi_low_reg   <= pi_low[HALF_W-1:0];
                pi_carry_reg <= pi_low[14:12];
                pi_save_reg  <= compress(pi_terms, PI_CONST[SUM_W-1:HALF_W]);
                pq_low_reg   <= pq_low[HALF_W-1:0];
                pq_carry_reg <= pq_low[14:12];
                pq_save_reg  <= compress(pq_terms, PQ_CONST[SUM_W-1:HALF_W]);
            end

            // high halves
            reg [23:0] pi_reg;
            reg [23:0] pq_reg;

            always @(posedge clk) begin
                pi_reg <= {
                    pi_save_reg[HALF_W-1:0] + pi_save_reg[2*HALF_W-1:HALF_W] + {9'd0, pi_carry_reg},
                    pi_low_reg
                };
                pq_reg <= {
                    pq_save_reg[HALF_W-1:0] + pq_save_reg[2*HALF_W-1:HALF_W] + {9'd0, pq_carry_reg},
                    pq_low_reg
                };
            end

            assign product[48*g+:48] = {pq_reg, pi_reg};
        end
    endgenerate

endmodule

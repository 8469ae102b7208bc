// Bound checkers of brq_fft: slot timing, tag order, cache port use and the scaling schedule
`include "brq_defs.vh"

module brq_fft_sva #(
    parameter LATENCY    = 1604,
    parameter SPEC_PHASE = 540
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_first,
    input logic                         s_valid,
    input logic [       `BRQ_TAG_W-1:0] s_tag,
    input logic [`BRQ_LANE_DATA_W-1:0]  s_data,
    input logic                         s_fill_first,
    input logic                         s_fill_valid,
    input logic                         spec_en,
    input logic                         spec_we,
    input logic [     `BRQ_SPEC_AW-1:0] spec_addr,
    input logic                         fill_done_valid,
    input logic [     `BRQ_ENTRY_W-1:0] fill_done_entry,
    input logic                         rel_mul_valid,
    input logic [     `BRQ_ENTRY_W-1:0] rel_mul_entry,
    input logic                         m_first,
    input logic                         m_valid,
    input logic [       `BRQ_TAG_W-1:0] m_tag,
    input logic                         x_valid,  // a slot is at the inverse input
    input logic [`BRQ_LANE_DATA_W-1:0]  x_data
);

    localparam SLOT = `BRQ_SLOT_CYCLES;
    localparam DEPTH = 8;

    wire s_start = s_first && s_valid;

    function automatic logic in_range(input logic [15:0] value, input int limit);
        return $signed(value) >= -limit && $signed(value) <= limit;
    endfunction

    function automatic logic lanes_in_range(input logic [`BRQ_LANE_DATA_W-1:0] data,
                                            input int limit);
        for (int comp = 0; comp < 2 * `BRQ_LANES; comp++) begin
            if (!in_range(data[16*comp+:16], limit)) return 1'b0;
        end
        return 1'b1;
    endfunction

    // ONE BLOCK PER 512 CYCLES
    a_first_valid :
    assert property (@(posedge clk) disable iff (!rst_n) s_first |-> s_valid);

    a_one_block_in :
    assert property (@(posedge clk) disable iff (!rst_n) s_start |=> (!s_first) [* SLOT - 1]);

    a_slot_period :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_start ##SLOT s_valid |-> s_first);

    a_valid_through_slot :
    assert property (@(posedge clk) disable iff (!rst_n) s_start |=> s_valid [* SLOT - 1]);

    a_fill_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_fill_first |-> s_start && s_tag[`BRQ_TAG_KIND] == `BRQ_KIND_FILL && s_fill_valid);

    a_one_block_out :
    assert property (@(posedge clk) disable iff (!rst_n) m_first |=> (!m_first) [* SLOT - 1]);

    a_valid_out :
    assert property (@(posedge clk) disable iff (!rst_n) m_first |-> m_valid [* SLOT]);

    a_fixed_latency :
    assert property (@(posedge clk) disable iff (!rst_n) s_start |-> ##LATENCY m_first);

    a_no_spurious_out :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_first |-> $past(s_start, LATENCY));

    // TAG ORDER
    logic [`BRQ_TAG_W-1:0] tag_queue[DEPTH];
    logic [$clog2(DEPTH):0] head_reg;
    logic [$clog2(DEPTH):0] tail_reg;
    wire                    queue_empty = head_reg == tail_reg;
    wire [`BRQ_TAG_W-1:0]   expected_tag = tag_queue[head_reg[$clog2(DEPTH)-1:0]];

    function automatic logic tag_matches(input logic [`BRQ_TAG_W-1:0] seen,
                                         input logic [`BRQ_TAG_W-1:0] sent);
        logic [`BRQ_TAG_W-1:0] mask;
        mask = '1;
        if (sent[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK) mask[`BRQ_TAG_EXP] = '0;
        return (seen & mask) == (sent & mask);
    endfunction

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            head_reg <= '0;
            tail_reg <= '0;
        end else begin
            if (s_start) begin
                tag_queue[tail_reg[$clog2(DEPTH)-1:0]] <= s_tag;
                tail_reg <= tail_reg + 1'b1;
            end
            if (m_first && !queue_empty) head_reg <= head_reg + 1'b1;
        end
    end

    a_tag_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_first |-> !queue_empty && tag_matches(m_tag, expected_tag));

    a_tag_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_valid && !m_first |-> $stable(m_tag));

    // SPECTRUM CACHE PORT
    // The single port serves runs of 512 accesses, each all reads (block) or all writes
    // (fill), starting at word 0 exactly SPEC_PHASE cycles after the slot's s_first.
    logic [9:0]              run_count_reg;  // accesses of the current run
    logic                    run_write_reg;
    logic [`BRQ_SPEC_AW-1:0] run_addr_reg;
    wire                     run_open = run_count_reg != 10'd0 && run_count_reg != SLOT;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            run_count_reg <= '0;
        end else if (spec_en) begin
            run_count_reg <= run_open ? run_count_reg + 1'b1 : 10'd1;
            run_write_reg <= spec_we;
            run_addr_reg  <= spec_addr;
        end else begin
            run_count_reg <= '0;
        end
    end

    a_write_enabled :
    assert property (@(posedge clk) disable iff (!rst_n) spec_we |-> spec_en);

    a_run_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        spec_en && !run_open |-> spec_addr[8:0] == 9'd0 && $past(s_start, SPEC_PHASE));

    a_run_one_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        spec_en && run_open |-> spec_we == run_write_reg && spec_addr == run_addr_reg + 1'b1);

    a_run_unbroken :
    assert property (@(posedge clk) disable iff (!rst_n) run_open |-> spec_en);

    a_fill_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_done_valid |-> $past(spec_en && spec_we && spec_addr[8:0] == 9'd511) &&
        fill_done_entry == $past(spec_addr[`BRQ_SPEC_AW-1:9]));

    a_fill_done_after_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
        spec_en && spec_we && spec_addr[8:0] == 9'd511 |=> fill_done_valid);

    a_release_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_mul_valid |-> $past(spec_en && !spec_we && spec_addr[8:0] == 9'd511, 3));

    a_release_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_mul_valid |-> rel_mul_entry == $past(spec_addr[`BRQ_SPEC_AW-1:9], 3));

    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rel_mul_valid |=> (!rel_mul_valid) [* SLOT - 1]);

    // SCALING SCHEDULE
    a_input_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_valid && !s_fill_valid |-> lanes_in_range(s_data, 16384));

    a_normalized_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        x_valid |-> lanes_in_range(x_data, 16384));

endmodule


// Twiddle multiply: the rounded sum never leaves 16 bits for inputs within the schedule
module brq_fft_cmul_sva (
    input logic        clk,
    input logic [31:0] z,
    input logic [16:0] w_re,  // {high, low}
    input logic [16:0] w_im,
    input logic [33:0] re_save,
    input logic [ 3:0] re_carry,
    input logic [33:0] im_save,
    input logic [ 3:0] im_carry
);

    // Every element stays within 2^14 sqrt(2) plus the rounding of the stages before it.
    localparam longint MAG_SQ_MAX = 64'd23300 * 64'd23300;

    function automatic logic [16:0] high_sum(input logic [33:0] save, input logic [3:0] carry);
        return save[16:0] + save[33:17] + {13'd0, carry};
    endfunction

    function automatic logic within_schedule(input logic [31:0] value);
        longint re;
        longint im;
        re = $signed(value[15:0]);
        im = $signed(value[31:16]);
        return !$isunknown(value) && re * re + im * im <= MAG_SQ_MAX;
    endfunction

    // A factor of the table, or the unit factor 2^15
    function automatic logic unit_bound(input logic [16:0] re, input logic [16:0] im);
        longint wr;
        longint wi;
        wr = $signed(re);
        wi = $signed(im);
        return !$isunknown({re, im}) && wr * wr + wi * wi <= 64'd1073741824;
    endfunction

    wire [16:0] re_high = high_sum(re_save, re_carry);
    wire [16:0] im_high = high_sum(im_save, im_carry);

    // The sum of z w is in the carry-save registers two cycles after z and w. Every attempt
    // looks one tick ahead, so the edge at time zero, where the sampled values precede a
    // random start state, is never used.
    a_no_overflow :
    assert property (@(posedge clk)
        1'b1 ##1 within_schedule(z) && unit_bound(w_re, w_im) ##2 1'b1 |->
        (re_high[16:14] == 3'b000 || re_high[16:14] == 3'b111) &&
        (im_high[16:14] == 3'b000 || im_high[16:14] == 3'b111));

endmodule


// Spectrum product: Y conj(C) fits the 24-bit buffer word
module brq_fft_spec_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic [`BRQ_LANE_DATA_W-1:0]  y,
    input logic [`BRQ_SPEC_WORD_W-1:0]  spectrum
);

    function automatic logic fits(input logic [`BRQ_LANE_DATA_W-1:0] y_word,
                                  input logic [`BRQ_SPEC_WORD_W-1:0] c_word);
        for (int lane = 0; lane < `BRQ_LANES; lane++) begin
            longint yr = $signed(y_word[32*lane+:16]);
            longint yi = $signed(y_word[32*lane+16+:16]);
            longint cr = $signed(c_word[16*lane+:8]);
            longint ci = $signed(c_word[16*lane+8+:8]);
            longint pr = yr * cr + yi * ci;
            longint pi = yi * cr - yr * ci;
            if (pr >= 64'sd8388608 || pr < -64'sd8388608) return 1'b0;
            if (pi >= 64'sd8388608 || pi < -64'sd8388608) return 1'b0;
        end
        return 1'b1;
    endfunction

    a_product_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        spectrum != '0 && !$isunknown(y) |-> fits(y, spectrum));

endmodule


bind brq_fft brq_fft_sva #(
    .LATENCY   (LATENCY),
    .SPEC_PHASE(SPEC_PHASE)
) u_brq_fft_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_first        (s_first),
    .s_valid        (s_valid),
    .s_tag          (s_tag),
    .s_data         (s_data),
    .s_fill_first   (s_fill_first),
    .s_fill_valid   (s_fill_valid),
    .spec_en        (spec_en),
    .spec_we        (spec_we),
    .spec_addr      (spec_addr),
    .fill_done_valid(fill_done_valid),
    .fill_done_entry(fill_done_entry),
    .rel_mul_valid  (rel_mul_valid),
    .rel_mul_entry  (rel_mul_entry),
    .m_first        (m_first),
    .m_valid        (m_valid),
    .m_tag          (m_tag),
    .x_valid        (rec_inv_valid_reg),
    .x_data         (x_data)
);

bind brq_fft_cmul brq_fft_cmul_sva u_brq_fft_cmul_sva (
    .clk     (clk),
    .z       (z),
    .w_re    ({w_re_high, w_re_low}),
    .w_im    ({w_im_high, w_im_low}),
    .re_save (re_save_reg),
    .re_carry(re_carry_reg),
    .im_save (im_save_reg),
    .im_carry(im_carry_reg)
);

bind brq_fft_spec brq_fft_spec_sva u_brq_fft_spec_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .y       (y_delay_reg[5]),
    .spectrum(spectrum_reg)
);

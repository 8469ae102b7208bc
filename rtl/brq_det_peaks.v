// Code peaks of a final pass and the four largest of them.
`include "brq_defs.vh"

module brq_det_peaks (
    input wire clk,
    input wire rst_n,

    // FINAL PASS
    input wire                         s_valid,
    input wire                         s_discard,  // drop a pass that a kill has cut
    input wire                         s_first,
    input wire                         s_last,
    input wire [  `BRQ_LANE_ACC_W-1:0] s_data,
    input wire [`BRQ_LANE_PHASE_W-1:0] s_phase,

    // KEPT PEAKS, NINE CYCLES AFTER s_last
    output wire                                     m_valid,
    output wire [4*(1+`BRQ_ACC_W+`BRQ_PHASE_W)-1:0] m_key,    // {present, value, ~index}
    output wire [               4*2*`BRQ_ACC_W-1:0] m_data    // {value at index + 1, at index - 1}
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam LANES = `BRQ_LANES;
    localparam HALF_W = ACC_W / 2;
    localparam KEY_W = 1 + ACC_W + PHASE_W;
    localparam DATA_W = 2 * ACC_W;

    genvar lane;

    // SLOT TIME
    reg [`BRQ_SLOT_W-1:0] time_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            time_reg <= {`BRQ_SLOT_W{1'b0}};
        end else if (s_valid) begin
            time_reg <= s_first ? {{(`BRQ_SLOT_W - 1) {1'b0}}, 1'b1} : time_reg + 1'b1;
        end
    end

    // Centres 1 to 510 of a lane are judged in the stream. Centres 0 and 511 need the
    // neighbouring lane's end and start, so they are judged once the pass is complete.
    wire center_ok = s_valid && !s_first && time_reg >= 9'd2;

    reg [2:0] ends_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ends_reg <= 3'b000;
        end else begin
            ends_reg <= {ends_reg[1:0], s_valid && s_last};
        end
    end

    // Split compare of two words: greater and equal per half.
    function [3:0] halves;
        input [ACC_W-1:0] a;
        input [ACC_W-1:0] b;
        begin
            halves = {
                a[ACC_W-1:HALF_W] > b[ACC_W-1:HALF_W],
                a[ACC_W-1:HALF_W] == b[ACC_W-1:HALF_W],
                a[HALF_W-1:0] > b[HALF_W-1:0],
                a[HALF_W-1:0] == b[HALF_W-1:0]
            };
        end
    endfunction

    function wins;
        input [3:0] part;
        input tie;
        begin
            wins = part[3] || (part[2] && (part[1] || (tie && part[0])));
        end
    endfunction

    // LANES
    wire [LANES*ACC_W-1:0] last_value;
    wire [LANES*ACC_W-1:0] first_value;
    wire [LANES*ACC_W-1:0] second_value;
    wire [LANES*ACC_W-1:0] before_last;
    wire [LANES*PHASE_W-1:0] first_phase;
    wire [LANES*PHASE_W-1:0] last_phase;
    wire [LANES*4*KEY_W-1:0] lists_key;
    wire [LANES*4*DATA_W-1:0] lists_data;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            wire [  ACC_W-1:0] value = s_data[lane*ACC_W+:ACC_W];
            wire [PHASE_W-1:0] phase = s_phase[lane*PHASE_W+:PHASE_W];

            reg  [  ACC_W-1:0] prev_reg;
            reg  [  ACC_W-1:0] prev2_reg;
            reg  [PHASE_W-1:0] prev_phase_reg;
            reg  [  ACC_W-1:0] first_reg;
            reg  [  ACC_W-1:0] second_reg;
            reg  [PHASE_W-1:0] first_phase_reg;
            reg  [  ACC_W-1:0] last_reg;
            reg  [PHASE_W-1:0] last_phase_reg;
            reg  [  ACC_W-1:0] before_last_reg;

            always @(posedge clk) begin
                if (s_valid) begin
                    prev_reg       <= value;
                    prev2_reg      <= prev_reg;
                    prev_phase_reg <= phase;
                end
                if (s_valid && s_first) begin
                    first_reg       <= value;
                    first_phase_reg <= phase;
                end
                if (s_valid && time_reg == 9'd1) begin
                    second_reg <= value;
                end
                if (s_valid && s_last) begin
                    last_reg        <= value;
                    last_phase_reg  <= phase;
                    before_last_reg <= prev_reg;
                end
            end

            // REGULAR CENTRES
            reg               judge_reg;
            reg [        3:0] left_reg;
            reg [        3:0] right_reg;
            reg [  ACC_W-1:0] center_reg;
            reg [  ACC_W-1:0] below_reg;
            reg [  ACC_W-1:0] after_reg;
            reg [PHASE_W-1:0] center_phase_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    judge_reg <= 1'b0;
                end else begin
                    judge_reg <= center_ok;
                end
            end

            always @(posedge clk) begin
                left_reg         <= halves(prev_reg, prev2_reg);
                right_reg        <= halves(prev_reg, value);
                center_reg       <= prev_reg;
                below_reg        <= prev2_reg;
                after_reg        <= value;
                center_phase_reg <= prev_phase_reg;
            end

            wire peak = judge_reg && wins(left_reg, 1'b0) && wins(right_reg, 1'b1);

            // Each lane's list clear has its own copy of the pass end, marked keep so that
            // synthesis does not join the copies into one register of a very large load.
            reg  end_copy_reg;

            (* keep *)
            always @(posedge clk) begin
                if (!rst_n) begin
                    end_copy_reg <= 1'b0;
                end else begin
                    end_copy_reg <= ends_reg[1];
                end
            end

            brq_det_list #(
                .KEY_W (KEY_W),
                .DATA_W(DATA_W)
            ) u_list (
                .clk    (clk),
                .rst_n  (rst_n),
                .clear  (end_copy_reg || s_discard),
                .s_valid(peak),
                .s_key  ({1'b1, center_reg, ~center_phase_reg}),
                .s_data ({after_reg, below_reg}),
                .m_key  (lists_key[lane*4*KEY_W+:4*KEY_W]),
                .m_data (lists_data[lane*4*DATA_W+:4*DATA_W])
            );

            assign last_value[lane*ACC_W+:ACC_W]      = last_reg;
            assign first_value[lane*ACC_W+:ACC_W]     = first_reg;
            assign second_value[lane*ACC_W+:ACC_W]    = second_reg;
            assign before_last[lane*ACC_W+:ACC_W]     = before_last_reg;
            assign first_phase[lane*PHASE_W+:PHASE_W] = first_phase_reg;
            assign last_phase[lane*PHASE_W+:PHASE_W]  = last_phase_reg;
        end
    endgenerate

    // LANE BOUNDARIES
    // Boundary l joins the end of lane l to the start of lane l + 1, which wraps from lane 3 to
    // lane 0 at index 2,047. At most one of its two centres can be a peak.
    wire [ LANES*KEY_W-1:0] extra_key;
    wire [LANES*DATA_W-1:0] extra_data;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_edge
            localparam NEXT = (lane + 1) % LANES;

            wire [  ACC_W-1:0] end_value = last_value[lane*ACC_W+:ACC_W];
            wire [  ACC_W-1:0] end_before = before_last[lane*ACC_W+:ACC_W];
            wire [  ACC_W-1:0] start_value = first_value[NEXT*ACC_W+:ACC_W];
            wire [  ACC_W-1:0] start_after = second_value[NEXT*ACC_W+:ACC_W];

            reg  [        3:0] end_left_reg;
            reg  [        3:0] end_right_reg;
            reg  [        3:0] start_left_reg;
            reg  [        3:0] start_right_reg;
            // The next pass may already overwrite the start values, so they are held here.
            reg  [  ACC_W-1:0] end_value_reg;
            reg  [  ACC_W-1:0] end_before_reg;
            reg  [  ACC_W-1:0] start_value_reg;
            reg  [  ACC_W-1:0] start_after_reg;
            reg  [PHASE_W-1:0] end_phase_reg;
            reg  [PHASE_W-1:0] start_phase_reg;

            always @(posedge clk) begin
                if (ends_reg[0]) begin
                    end_left_reg    <= halves(end_value, end_before);
                    end_right_reg   <= halves(end_value, start_value);
                    start_left_reg  <= halves(start_value, end_value);
                    start_right_reg <= halves(start_value, start_after);
                    end_value_reg   <= end_value;
                    end_before_reg  <= end_before;
                    start_value_reg <= start_value;
                    start_after_reg <= start_after;
                    end_phase_reg   <= last_phase[lane*PHASE_W+:PHASE_W];
                    start_phase_reg <= first_phase[NEXT*PHASE_W+:PHASE_W];
                end
            end

            wire end_peak = wins(end_left_reg, 1'b0) && wins(end_right_reg, 1'b1);
            wire start_peak = wins(start_left_reg, 1'b0) && wins(start_right_reg, 1'b1);

            reg [KEY_W-1:0] key_reg;
            reg [DATA_W-1:0] data_reg;

            always @(posedge clk) begin
                if (ends_reg[1]) begin
                    if (end_peak) begin
                        key_reg  <= {1'b1, end_value_reg, ~end_phase_reg};
                        data_reg <= {start_value_reg, end_before_reg};
                    end else if (start_peak) begin
                        key_reg  <= {1'b1, start_value_reg, ~start_phase_reg};
                        data_reg <= {start_after_reg, end_value_reg};
                    end else begin
                        key_reg  <= {KEY_W{1'b0}};
                        data_reg <= {DATA_W{1'b0}};
                    end
                end
            end

            assign extra_key[lane*KEY_W+:KEY_W]    = key_reg;
            assign extra_data[lane*DATA_W+:DATA_W] = data_reg;
        end
    endgenerate

    // MERGE
    // Lane lists meet in pairs, then together, then with the four boundary peaks.
    wire [ 4*KEY_W-1:0] low_key;
    wire [4*DATA_W-1:0] low_data;
    wire [ 4*KEY_W-1:0] high_key;
    wire [4*DATA_W-1:0] high_data;
    wire [ 4*KEY_W-1:0] lanes_key;
    wire [4*DATA_W-1:0] lanes_data;
    wire [ 4*KEY_W-1:0] kept_key;
    wire [4*DATA_W-1:0] kept_data;

    brq_det_top4 #(
        .KEY_W (KEY_W),
        .DATA_W(DATA_W)
    ) u_low (
        .clk   (clk),
        .s_key (lists_key[0+:8*KEY_W]),
        .s_data(lists_data[0+:8*DATA_W]),
        .m_key (low_key),
        .m_data(low_data)
    );

    brq_det_top4 #(
        .KEY_W (KEY_W),
        .DATA_W(DATA_W)
    ) u_high (
        .clk   (clk),
        .s_key (lists_key[8*KEY_W+:8*KEY_W]),
        .s_data(lists_data[8*DATA_W+:8*DATA_W]),
        .m_key (high_key),
        .m_data(high_data)
    );

    brq_det_top4 #(
        .KEY_W (KEY_W),
        .DATA_W(DATA_W)
    ) u_lanes (
        .clk   (clk),
        .s_key ({high_key, low_key}),
        .s_data({high_data, low_data}),
        .m_key (lanes_key),
        .m_data(lanes_data)
    );

    brq_det_top4 #(
        .KEY_W (KEY_W),
        .DATA_W(DATA_W)
    ) u_kept (
        .clk   (clk),
        .s_key ({extra_key, lanes_key}),
        .s_data({extra_data, lanes_data}),
        .m_key (kept_key),
        .m_data(kept_data)
    );

    // The lists are final three cycles after the last word and are cleared in that cycle, while
    // the first merge stage takes them.
    reg [5:0] merge_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            merge_reg <= 6'd0;
        end else begin
            merge_reg <= {merge_reg[4:0], ends_reg[2]};
        end
    end

    assign m_valid = merge_reg[5];
    assign m_key   = kept_key;
    assign m_data  = kept_data;

endmodule

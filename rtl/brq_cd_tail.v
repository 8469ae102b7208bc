// Sum, candidate lists and satellite words of the scan, with their store in the result memory.
`include "brq_defs.vh"

module brq_cd_tail (
    input wire clk,
    input wire rst_n,

    // ISSUE FROM THE SEQUENCER
    input wire                       issue_valid,
    input wire                       issue_replay,
    input wire                       issue_first,
    input wire                       issue_last,
    input wire [                1:0] issue_q,
    input wire                       issue_fine,
    input wire                       issue_discard,
    input wire [`BRQ_CD_THETA_W-1:0] issue_theta,
    input wire [  `BRQ_CD_RHO_W-1:0] issue_rho,         // one cycle after the issue
    input wire [ `BRQ_CD_BIAS_W-1:0] issue_bias_first,
    input wire [ `BRQ_CD_BIAS_W-1:0] issue_bias_second,

    // LANE OUTPUTS
    input wire [2*`BRQ_LANES*`BRQ_CD_CONTRIB_W-1:0] lane_contrib,  // lane l, candidate c at (2 l + c)
    input wire [2*`BRQ_LANES*19-1:0] lane_phase,
    input wire [2*`BRQ_LANES*`BRQ_ACC_W-1:0] lane_value,

    // STATE HAND-OVER
    input  wire                   budget,
    input  wire                   load,            // the sequencer restored a state
    input  wire [            3:0] load_state,
    input  wire [            3:0] load_ntop,
    input  wire [   `BRQ_SAT_W:0] load_k,
    input  wire [`BRQ_CELL_W-1:0] load_cell,
    input  wire [           15:0] state_killed,    // occupant killed in this cycle
    input  wire [           15:0] clear_states,    // states taken by new jobs
    input  wire [           15:0] done_states,
    output wire                   finished_valid,
    output wire [            3:0] finished_state,

    // BEST COARSE CANDIDATE
    output wire [`BRQ_CD_THETA_W-1:0] best_theta,
    output wire [  `BRQ_CD_RHO_W-1:0] best_rho,
    output wire [ `BRQ_CD_BIAS_W-1:0] best_bias,

    // RESULT MEMORY
    output wire         mem_busy,
    output wire         mem_en,
    output wire         mem_we,
    output wire [  7:0] mem_addr,
    output wire [255:0] mem_wdata,
    input  wire [255:0] mem_rdata
);

    localparam TW = `BRQ_CD_THETA_W;
    localparam RW = `BRQ_CD_RHO_W;
    localparam BW = `BRQ_CD_BIAS_W;
    localparam MW = `BRQ_CD_METRIC_W;
    localparam CW = `BRQ_CD_CONTRIB_W;
    localparam ACC_W = `BRQ_ACC_W;
    localparam LANE_LAT = 20;  // issue to lane outputs
    localparam SUM_LAT = 5;  // last lane outputs of a pair to its metrics
    localparam TAP_MAX = 12;  // lane outputs to the rank-zero flag, longest

    localparam [5:0] STORE_AFTER = 6'd40;  // budget end to the store, after the pipeline drains
    localparam WORDS = 12;
    localparam BUNDLE_W = 2 * (19 + CW + ACC_W);  // {values, contributions, phases} of a lane

    integer index;
    genvar lane;
    genvar sat;

    // LANE OUTPUT FLAGS
    wire out_valid;
    wire out_replay;
    wire out_first;
    wire out_last;
    wire [1:0] out_q;

    brq_cd_delay #(
        .WIDTH (6),
        .CYCLES(LANE_LAT)
    ) u_flags (
        .clk(clk),
        .in_data({
            issue_valid || issue_replay,
            issue_replay,
            issue_first,
            issue_valid && issue_last,
            issue_q
        }),
        .out_data({out_valid, out_replay, out_first, out_last, out_q})
    );

    // CARRY READ
    // The lane outputs of a pair left open at a budget end are read back ahead of its
    // replay, and registered where the lane outputs would stand. The memory port is driven
    // from registers, set a cycle before the read or write.
    wire [4*BUNDLE_W-1:0] kept_bundles;
    wire carry_write;
    wire carry_read;
    wire [1:0] carry_read_q;
    wire [4*BUNDLE_W-1:0] carry_rdata;
    reg carry_en_reg;
    reg carry_we_reg;
    reg [1:0] carry_q_reg;
    reg carry_read_reg;
    reg carry_data_reg;
    reg [4*BUNDLE_W-1:0] carried_reg;

    brq_cd_delay #(
        .WIDTH (3),
        .CYCLES(LANE_LAT - 3)
    ) u_carry_read (
        .clk     (clk),
        .in_data ({issue_replay, issue_q}),
        .out_data({carry_read, carry_read_q})
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            carry_en_reg   <= 1'b0;
            carry_we_reg   <= 1'b0;
            carry_read_reg <= 1'b0;
            carry_data_reg <= 1'b0;
        end else begin
            carry_en_reg   <= carry_write || carry_read;
            carry_we_reg   <= carry_write;
            carry_read_reg <= carry_read && !carry_write;
            carry_data_reg <= carry_read_reg;
        end
    end

    always @(posedge clk) begin
        carry_q_reg <= carry_write ? out_q : carry_read_q;
    end

    // Zero outside a replay, because the sum takes the replayed contributions by an OR with the
    // lanes, which are idle then.
    always @(posedge clk) begin
        carried_reg <= carry_data_reg ? carry_rdata : {4 * BUNDLE_W{1'b0}};
    end

    // SUM
    wire [2*`BRQ_LANES*CW-1:0] sum_contrib;
    wire metric_valid;
    wire [2*MW-1:0] metric;

    brq_cd_sum u_sum (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (out_valid),
        .in_first  (out_first),
        .in_last   (out_last),
        .in_contrib(sum_contrib),
        .out_valid (metric_valid),
        .out_metric(metric)
    );

    // PAIR DETAILS
    reg pair_fine_reg;
    reg pair_discard_reg;
    reg [TW-1:0] pair_theta_reg;
    reg [2*BW-1:0] pair_bias_reg;

    always @(posedge clk) begin
        pair_fine_reg    <= issue_fine;
        pair_discard_reg <= issue_discard;
        pair_theta_reg   <= issue_theta;
        pair_bias_reg    <= {issue_bias_second, issue_bias_first};
    end

    wire enter_first = !pair_fine_reg || !issue_rho[RW-1];
    wire [1:0] pair_enter = {enter_first && !(pair_fine_reg && pair_discard_reg), enter_first};

    wire pair_fine;
    wire [1:0] enter;
    wire [TW-1:0] theta;
    wire [RW-1:0] rho;
    wire [2*BW-1:0] bias;

    brq_cd_delay #(
        .WIDTH (1 + 2 + TW + RW + 2 * BW),
        .CYCLES(LANE_LAT + SUM_LAT - 1)
    ) u_pair (
        .clk     (clk),
        .in_data ({pair_fine_reg, pair_enter, pair_theta_reg, issue_rho, pair_bias_reg}),
        .out_data({pair_fine, enter, theta, rho, bias})
    );

    // LISTS
    reg [3:0] ntop_reg;
    reg [`BRQ_SAT_W:0] k_reg;
    reg [`BRQ_CELL_W-1:0] cell_reg;
    reg list_clear_reg;
    reg list_load_reg;
    reg [3:0] list_word_reg;

    wire [1023:0] fine_entries;
    wire [1023:0] coarse_entries;
    wire rank0_valid;
    wire rank0_second;
    wire coarse_rank0_valid;
    wire coarse_rank0_second;

    brq_cd_list u_fine (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (list_clear_reg),
        .ntop        (ntop_reg),
        .in_valid    (metric_valid && pair_fine),
        .in_enter    (enter),
        .in_metric   (metric),
        .in_theta    (theta),
        .in_rho      (rho),
        .in_bias     (bias),
        .load_valid  (list_load_reg && list_word_reg[3:2] == 2'd0),
        .load_index  (list_word_reg[1:0]),
        .load_data   (mem_rdata),
        .entries     (fine_entries),
        .rank0_valid (rank0_valid),
        .rank0_second(rank0_second)
    );

    brq_cd_list u_coarse (
        .clk         (clk),
        .rst_n       (rst_n),
        .clear       (list_clear_reg),
        .ntop        (ntop_reg),
        .in_valid    (metric_valid && !pair_fine),
        .in_enter    (enter),
        .in_metric   (metric),
        .in_theta    (theta),
        .in_rho      (rho),
        .in_bias     (bias),
        .load_valid  (list_load_reg && list_word_reg[3:2] == 2'd1),
        .load_index  (list_word_reg[1:0]),
        .load_data   (mem_rdata),
        .entries     (coarse_entries),
        .rank0_valid (coarse_rank0_valid),
        .rank0_second(coarse_rank0_second)
    );

    wire unused_coarse_rank0 = coarse_rank0_valid ^ coarse_rank0_second ^ (^cell_reg[4:2]);

    assign best_theta = coarse_entries[29:20];
    assign best_rho   = coarse_entries[55:32];
    assign best_bias  = coarse_entries[79:64];

    // SATELLITE WORDS
    // Each lane keeps its outputs until the pair's rank is known. Satellite k was served in
    // cycle k / 4 of the pair, which is Q - 1 - k / 4 cycles ahead of the pair's last cycle.
    reg [BUNDLE_W-1:0] keep_reg[0:3][1:TAP_MAX];
    reg [63:0] word_reg[0:`BRQ_NSAT-1];

    generate
        for (lane = 0; lane < 4; lane = lane + 1) begin : g_keep
            wire [BUNDLE_W-1:0] bundle = {
                lane_value[(2*lane)*ACC_W+:2*ACC_W],
                lane_contrib[(2*lane)*CW+:2*CW],
                lane_phase[(2*lane)*19+:2*19]
            };
            wire [BUNDLE_W-1:0] carried = carried_reg[lane*BUNDLE_W+:BUNDLE_W];

            assign kept_bundles[lane*BUNDLE_W+:BUNDLE_W] = keep_reg[lane][1];
            assign sum_contrib[(2*lane)*CW+:2*CW] =
                lane_contrib[(2*lane)*CW+:2*CW] | carried[38+:2*CW];

            always @(posedge clk) begin
                keep_reg[lane][1] <= out_replay ? carried : bundle;
                for (index = 2; index <= TAP_MAX; index = index + 1) begin
                    keep_reg[lane][index] <= keep_reg[lane][index-1];
                end
            end
        end
    endgenerate

    wire [1:0] q_last = k_reg[3:2] - {1'b0, ~|k_reg[1:0]};

    // STORE AND LOAD
    reg [5:0] drain_reg;
    reg draining_reg;
    reg budget_reg;
    reg held_reg;  // the tail holds the lists of state_reg
    reg dropped_reg;  // their job was killed
    reg [3:0] state_reg;
    reg [15:0] state_hot_reg;  // state_reg decoded
    reg storing_reg;
    reg loading_reg;
    reg load_pending_reg;
    reg [3:0] load_state_reg;
    reg [3:0] word_index_reg;
    reg [15:0] stored_reg;
    reg [15:0] reported_reg;  // finished scans already queued for hand-off
    reg finished_reg;

    wire store_start = draining_reg && drain_reg == STORE_AFTER;
    wire store_last = storing_reg && word_index_reg == WORDS - 1;

    // The flags of the held state are set from its decoded bit and its own kill bit, which
    // keeps the state's 16:1 select off the kill inputs.
    wire kill = |(state_killed & state_hot_reg);
    wire [15:0] store_done = {16{store_last}} & state_hot_reg & ~state_killed;

    wire load_go = load_pending_reg && !draining_reg && !storing_reg && !loading_reg;
    wire load_last = loading_reg && word_index_reg == WORDS - 1;

    always @(posedge clk) begin
        if (!rst_n) begin
            budget_reg       <= 1'b0;
            draining_reg     <= 1'b0;
            held_reg         <= 1'b0;
            dropped_reg      <= 1'b0;
            storing_reg      <= 1'b0;
            loading_reg      <= 1'b0;
            load_pending_reg <= 1'b0;
            state_hot_reg    <= 16'd0;
            stored_reg       <= 16'd0;
            reported_reg     <= 16'd0;
            finished_reg     <= 1'b0;
            list_clear_reg   <= 1'b0;
            list_load_reg    <= 1'b0;
        end else begin
            budget_reg     <= budget;
            list_clear_reg <= 1'b0;
            list_load_reg  <= loading_reg;
            stored_reg     <= stored_reg & ~clear_states | store_done;
            reported_reg   <= reported_reg & ~clear_states & ~store_done | done_states & store_done;
            finished_reg   <= |(store_done & done_states & ~reported_reg);
            // A killed job's pairs still leave the pipeline after the kill, so the drain
            // runs its full length and only the store is dropped. Otherwise the next state's
            // lists would be cleared or loaded while those pairs still enter them.
            if (budget_reg && !budget && held_reg) begin
                draining_reg <= 1'b1;
            end else if (store_start) begin
                draining_reg <= 1'b0;
            end
            if (kill) begin
                dropped_reg <= 1'b1;
            end
            if (store_start && !kill && !dropped_reg) begin
                storing_reg <= 1'b1;
            end else if (store_last || kill) begin
                storing_reg <= 1'b0;
            end
            if (store_last && !kill) begin
                held_reg <= 1'b0;
            end else if (store_start && (kill || dropped_reg) || storing_reg && kill) begin
                held_reg <= 1'b0;
            end
            if (load) begin
                load_pending_reg <= 1'b1;
            end else if (load_go) begin
                load_pending_reg <= 1'b0;
            end
            if (load_go) begin
                held_reg      <= 1'b1;
                dropped_reg   <= 1'b0;
                state_hot_reg <= 16'd1 << load_state_reg;
                if (stored_reg[load_state_reg]) begin
                    loading_reg <= 1'b1;
                end else begin
                    list_clear_reg <= 1'b1;
                end
            end else if (load_last) begin
                loading_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (budget_reg && !budget) begin
            drain_reg <= 6'd0;
        end else if (draining_reg) begin
            drain_reg <= drain_reg + 6'd1;
        end
        if (load) begin
            load_state_reg <= load_state;
        end
        if (load_go) begin
            state_reg <= load_state_reg;
            ntop_reg  <= load_ntop;
            k_reg     <= load_k;
            cell_reg  <= load_cell;
        end
        if (store_start || load_go) begin
            word_index_reg <= 4'd0;
        end else if (storing_reg || loading_reg) begin
            word_index_reg <= word_index_reg + 4'd1;
        end
        list_word_reg <= word_index_reg;
    end

    // CARRY MEMORY
    // The last three issue cycles of a budget reach the lane outputs 16 to 18 cycles into the
    // drain. Their outputs are written from the first keep stage at {state, pair cycle}, so
    // the cycles of a pair left open at the budget end are the last ones written at their
    // addresses.
    assign carry_write = draining_reg && out_valid && !out_replay &&
        drain_reg >= LANE_LAT - 4 && drain_reg <= LANE_LAT - 2;

    brq_ram_sp #(
        .DEPTH(64),
        .WIDTH(4 * BUNDLE_W)
    ) u_carry_mem (
        .clk  (clk),
        .en   (carry_en_reg),
        .we   (carry_we_reg),
        .addr ({state_reg, carry_q_reg}),
        .wdata(kept_bundles),
        .rdata(carry_rdata)
    );

    // SATELLITE WORD UPDATE
    generate
        for (sat = 0; sat < `BRQ_NSAT; sat = sat + 1) begin : g_word
            wire [1:0] word_lane = sat[1:0] + cell_reg[1:0];
            wire [1:0] word_cycle = sat[3:2];
            wire [1:0] ahead = q_last - word_cycle;
            wire [BUNDLE_W-1:0] kept = ahead == 2'd0 ? keep_reg[word_lane][9] :
                ahead == 2'd1 ? keep_reg[word_lane][10] :
                ahead == 2'd2 ? keep_reg[word_lane][11] : keep_reg[word_lane][12];
            wire [18:0] phase = rank0_second ? kept[19+:19] : kept[0+:19];
            wire [CW-1:0] contrib = rank0_second ? kept[38+CW+:CW] : kept[38+:CW];
            wire [ACC_W-1:0] value = rank0_second ? kept[38+2*CW+ACC_W+:ACC_W] :
                kept[38+2*CW+:ACC_W];

            always @(posedge clk) begin
                if (list_clear_reg) begin
                    word_reg[sat] <= 64'd0;
                end else if (list_load_reg && list_word_reg[3:2] == 2'd2 &&
                             list_word_reg[1:0] == sat[3:2]) begin
                    word_reg[sat] <= mem_rdata[sat[1:0]*64+:64];
                end else if (rank0_valid && {1'b0, sat[3:0]} < k_reg) begin
                    word_reg[sat] <= {value, 4'd0, contrib, 1'b0, phase};
                end
            end
        end
    endgenerate

    // MEMORY PORT
    reg [255:0] store_word;

    always @(*) begin
        case (word_index_reg[3:2])
            2'd0: store_word = fine_entries[word_index_reg[1:0]*256+:256];
            2'd1: store_word = coarse_entries[word_index_reg[1:0]*256+:256];
            default: begin
                for (index = 0; index < 4; index = index + 1) begin
                    store_word[index*64+:64] = word_reg[{word_index_reg[1:0], index[1:0]}];
                end
            end
        endcase
    end

    assign mem_busy       = storing_reg || loading_reg || load_go || store_start;
    assign mem_en         = storing_reg || loading_reg;
    assign mem_we         = storing_reg;
    assign mem_addr       = {storing_reg ? state_reg : load_state_reg, word_index_reg};
    assign mem_wdata      = store_word;
    assign finished_valid = finished_reg;
    assign finished_state = state_reg;

endmodule

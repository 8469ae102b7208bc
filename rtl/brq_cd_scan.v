// Scan sequencer of the active state: grid position, projections, tau bases and weights.
`include "brq_defs.vh"

module brq_cd_scan (
    input wire clk,
    input wire rst_n,

    // SLOT CONTROL
    input  wire                   start,         // cycle 0 of an accepted scan slot
    input  wire [            3:0] start_state,
    input  wire [`BRQ_SLOT_W-1:0] slot_cycle,
    input  wire [`BRQ_SLOT_W-1:0] slot_count,    // slot cycle without this cycle's scan_first
    input  wire                   budget,
    input  wire                   halt,          // the active state's job was killed
    input  wire                   halt_load,     // the job of the slot being loaded was killed
    input  wire [           15:0] clear_states,  // states taken by new jobs
    output wire [            3:0] active_state,
    output wire [           15:0] done_states,
    output wire                   restored,

    // JOB OF THE ACTIVE STATE
    input wire [     `BRQ_SAT_W:0] job_k,
    input wire [  `BRQ_CELL_W-1:0] job_cell,
    input wire [3*`BRQ_AXI_DW-1:0] job_grid,

    // BEST COARSE CANDIDATE
    input wire [`BRQ_CD_THETA_W-1:0] best_theta,
    input wire [  `BRQ_CD_RHO_W-1:0] best_rho,
    input wire [ `BRQ_CD_BIAS_W-1:0] best_bias,

    // GEOMETRY AND WEIGHT MEMORY READS
    output wire                                      geo_rd_en,
    output wire [                    `BRQ_SAT_W-1:0] geo_rd_sat,
    input  wire [                   `BRQ_AXI_DW-1:0] geo_rd_word,
    output wire                                      weight_busy,
    output wire                                      weight_rd_en,
    output wire [                    `BRQ_SAT_W-1:0] weight_rd_sat,
    input  wire [`BRQ_CD_RECIP_W+`BRQ_CD_MEXP_W-1:0] weight_rd_word,  // {R, e}
    input  wire                                      patch_valid,
    input  wire [                    `BRQ_SAT_W-1:0] patch_sat,
    input  wire [`BRQ_CD_RECIP_W+`BRQ_CD_MEXP_W-1:0] patch_word,

    // ISSUE TO THE LANES
    output wire issue_valid,
    output wire issue_replay,  // a cycle of the open pair, replayed from the tail's carry memory
    output wire issue_first,
    output wire issue_last,
    output wire [1:0] issue_q,
    output wire [`BRQ_CD_BIAS_W-1:0] issue_bias_first,
    output wire [`BRQ_CD_BIAS_W-1:0] issue_bias_second,
    output wire issue_fine,
    output wire issue_discard,  // second candidate of the row's last pair
    output wire [`BRQ_CD_THETA_W-1:0] issue_theta,
    output wire [`BRQ_CD_RHO_W-1:0] issue_rho,  // one cycle after the issue
    output wire [15:0] lane_active,
    output wire [16*`BRQ_CELL_W-1:0] lane_cell,
    output wire [16*`BRQ_CD_TAU_W-1:0] lane_base,  // one cycle after the issue
    output wire [16*`BRQ_CD_W_W-1:0] lane_weight,
    output wire [16*`BRQ_CD_MEXP_W-1:0] lane_shift
);

    localparam NSAT = `BRQ_NSAT;
    localparam SAT_W = `BRQ_SAT_W;
    localparam TW = `BRQ_CD_THETA_W;
    localparam RW = `BRQ_CD_RHO_W;
    localparam BW = `BRQ_CD_BIAS_W;
    localparam TAU_W = `BRQ_CD_TAU_W;
    localparam WORD_W = `BRQ_CD_RECIP_W + `BRQ_CD_MEXP_W;

    localparam [1:0] COARSE = 2'd0;
    localparam [1:0] GAP = 2'd1;
    localparam [1:0] FINE = 2'd2;
    localparam [1:0] DONE = 2'd3;

    // Load steps in slot cycles. The gap reads the best coarse candidate once its last
    // insertion has settled, which leaves the fine projections time before the gap ends.
    localparam [`BRQ_SLOT_W-1:0] SAVE_AT = 9'd2;
    localparam [`BRQ_SLOT_W-1:0] RESTORE_AT = 9'd3;
    localparam [`BRQ_SLOT_W-1:0] GEO_FROM = 9'd4;
    localparam [`BRQ_SLOT_W-1:0] CURRENT_AT = 9'd22;
    localparam [`BRQ_SLOT_W-1:0] WEIGHT_FROM = 9'd40;
    localparam [`BRQ_SLOT_W-1:0] NEXT_AT = 9'd40;
    localparam [`BRQ_SLOT_W-1:0] VECTORS_FROM = 9'd24;
    localparam [`BRQ_SLOT_W-1:0] ISSUE_FIRST = `BRQ_CD_BUDGET_START - 2;
    localparam [6:0] GAP_LATCH = 7'd30;
    localparam [6:0] GAP_LAST = `BRQ_CD_GRID_GAP - 1;
    localparam [5:0] BEARING_LAST = `BRQ_CD_BEARING_MIN - 1;

    localparam POS_W = 2 + 8 + 7 + 7 + 2 + 7 + 1 + 1 + 2 * TW + 2 * RW + 2 * BW;
    localparam POS_CENTER_RHO = BW;
    localparam POS_CENTER_THETA = BW + RW;
    localparam POS_BIAS = BW + RW + TW;
    localparam POS_RHO = 2 * BW + RW + TW;
    localparam POS_LATCHED = POS_W - 35;

    integer index;

    // GRID FIELDS
    wire [63:0] g0 = job_grid[63:0];
    wire [63:0] g1 = job_grid[127:64];
    wire [63:0] g2 = job_grid[191:128];
    wire [3:0] thlog = g0[`BRQ_G0_THLOG];
    wire [7:0] nrho = g0[`BRQ_G0_NRHO];
    wire [15:0] rstep = g1[`BRQ_G1_RSTEP];
    wire [7:0] bstep = g1[`BRQ_G1_BSTEP];
    wire [8:0] nbias = g1[`BRQ_G1_NBIAS];
    wire [15:0] frstep = g2[`BRQ_G2_FRSTEP];
    wire [2:0] frn = g2[`BRQ_G2_FRN];
    wire [7:0] ftstep = g2[`BRQ_G2_FTSTEP];
    wire [2:0] ftn = g2[`BRQ_G2_FTN];
    wire [5:0] fbstep = g2[`BRQ_G2_FBSTEP];
    wire [2:0] fbn = g2[`BRQ_G2_FBN];

    wire [`BRQ_SAT_W:0] k_less = job_k - 5'd1;
    wire [1:0] q_last = k_less[3:2];
    wire [10:0] theta_span = 11'd1024 >> thlog;
    wire [TW-1:0] coarse_theta_step = theta_span[TW-1:0];
    wire [8:0] coarse_bearings_last = (9'd1 << thlog) - 9'd1;
    wire [7:0] fine_count_last = {4'd0, ftn, 1'b0};  // 2 FTN, also for rho
    wire [7:0] coarse_pairs_less = nbias[8:1] - 8'd1;
    wire [6:0] coarse_pair_last = coarse_pairs_less[6:0];
    wire [BW-1:0] coarse_second = {5'd0, bstep[7:0], 3'd0};
    wire [BW-1:0] coarse_pair_step = {4'd0, bstep[7:0], 4'd0};
    wire [BW-1:0] fine_second = {10'd0, fbstep};
    wire [BW-1:0] fine_pair_step = {9'd0, fbstep, 1'b0};

    // POSITION
    reg [1:0] phase_reg;
    reg fine_reg;  // phase_reg == FINE, for the grid muxes and the issue
    wire fine_next;
    reg [7:0] bearing_reg;
    reg [6:0] row_reg;
    reg [6:0] pair_reg;
    reg [1:0] q_reg;
    reg [6:0] count_reg;
    reg issue_done_reg;
    reg latched_reg;
    reg [TW-1:0] theta_reg;
    reg [BW-1:0] bias_reg;
    reg [TW-1:0] center_theta_reg;
    reg [RW-1:0] center_rho_reg;
    reg [BW-1:0] center_bias_reg;
    reg [TW-1:0] fine_theta_reg;
    reg [RW-1:0] start_rho_reg;
    reg [BW-1:0] start_bias_reg;
    reg [7:0] bearing_last_reg;  // last positions of the phase
    reg [6:0] row_last_reg;
    reg [6:0] pair_last_reg;
    wire [RW-1:0] rho_now;

    wire fine = fine_reg;
    wire [BW-1:0] pair_step = fine ? fine_pair_step : coarse_pair_step;
    wire [BW-1:0] second_step = fine ? fine_second : coarse_second;
    wire [BW-1:0] row_bias = fine ? start_bias_reg : {BW{1'b0}};
    wire [15:0] rho_step = fine ? frstep : rstep;
    wire [RW-1:0] rho_start = fine ? start_rho_reg : {RW{1'b0}};
    wire [TW-1:0] theta_step = fine ? {2'b00, ftstep} : coarse_theta_step;

    // POSITION TABLE
    reg [POS_W-1:0] table_reg[0:15];

    wire [POS_W-1:0] position = {
        phase_reg,
        bearing_reg,
        row_reg,
        pair_reg,
        q_reg,
        count_reg,
        issue_done_reg,
        latched_reg,
        theta_reg,
        rho_now,
        bias_reg,
        center_theta_reg,
        center_rho_reg,
        center_bias_reg
    };

    // SLOT LOAD
    // The active state's position is saved a few cycles after its budget ends, once the
    // skewed rho sum has settled, and a state that has a scan slot is restored just after.
    reg [3:0] state_reg;
    reg [3:0] load_state_reg;
    reg loading_reg;
    reg owner_reg;
    reg running_reg;
    reg [15:0] done_reg;

    wire restore = loading_reg && slot_cycle == RESTORE_AT;
    wire save = owner_reg && slot_cycle == SAVE_AT;
    wire [POS_W-1:0] stored = table_reg[load_state_reg];

    always @(posedge clk) begin
        if (!rst_n) begin
            loading_reg <= 1'b0;
            owner_reg   <= 1'b0;
            running_reg <= 1'b0;
            done_reg    <= 16'd0;
            for (index = 0; index < 16; index = index + 1) begin
                table_reg[index] <= {POS_W{1'b0}};
            end
        end else begin
            if (start) begin
                loading_reg <= 1'b1;
            end else if (halt_load || slot_cycle == `BRQ_CD_BUDGET_START - 3) begin
                loading_reg <= 1'b0;
            end
            if (save) begin
                table_reg[state_reg] <= position;
                done_reg[state_reg]  <= phase_reg == DONE;
            end
            for (index = 0; index < 16; index = index + 1) begin
                if (clear_states[index]) begin
                    table_reg[index] <= {POS_W{1'b0}};
                    done_reg[index]  <= 1'b0;
                end
            end
            // Until the restore, halt names the state of the slot before.
            if (restore) begin
                owner_reg   <= !halt_load;
                running_reg <= !halt_load;
            end else if (halt || save) begin
                owner_reg   <= 1'b0;
                running_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            load_state_reg <= start_state;
        end
        if (restore) begin
            state_reg <= load_state_reg;
        end
    end

    assign done_states  = done_reg;
    assign active_state = state_reg;
    assign restored     = restore;

    // LOAD WINDOWS
    // The windows and load steps are compared a cycle ahead, which keeps scan_first out of the
    // memory ports and the projection requests.
    // Loading ends in cycle 93 and scan_first pulses are at least 512 cycles apart, so no
    // window is open in a cycle of scan_first.
    reg geo_window_reg;
    reg weight_window_reg;
    reg weight_busy_window_reg;
    reg current_at_reg;
    reg next_at_reg;

    always @(posedge clk) begin
        current_at_reg <= slot_cycle == CURRENT_AT - 9'd1;
        next_at_reg <= slot_cycle == NEXT_AT - 9'd1;
        geo_window_reg <= slot_cycle >= GEO_FROM - 9'd1 && slot_cycle < GEO_FROM + NSAT - 1;
        weight_window_reg <= slot_cycle >= WEIGHT_FROM - 9'd1 &&
            slot_cycle < WEIGHT_FROM + NSAT - 1;
        weight_busy_window_reg <= slot_cycle >= WEIGHT_FROM - 9'd2 &&
            slot_cycle <= WEIGHT_FROM + NSAT;
    end

    // GEOMETRY OF THE ACTIVE STATE
    wire geo_read = loading_reg && geo_window_reg;
    wire [`BRQ_SLOT_W-1:0] geo_offset = slot_cycle - GEO_FROM;
    reg geo_read_reg;
    reg [SAT_W-1:0] geo_sat_reg;
    reg [NSAT*`BRQ_CD_PROJ_W-1:0] tauref_reg;
    reg [NSAT*16-1:0] hn_reg;
    reg [NSAT*16-1:0] he_reg;
    reg [NSAT*8-1:0] wgt_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            geo_read_reg <= 1'b0;
        end else begin
            geo_read_reg <= geo_read;
        end
    end

    always @(posedge clk) begin
        geo_sat_reg <= geo_offset[SAT_W-1:0];
        if (geo_read_reg) begin
            tauref_reg[geo_sat_reg*`BRQ_CD_PROJ_W+:`BRQ_CD_PROJ_W] <= geo_rd_word[`BRQ_GEO_TAUREF];
            hn_reg[geo_sat_reg*16+:16] <= geo_rd_word[`BRQ_GEO_HN];
            he_reg[geo_sat_reg*16+:16] <= geo_rd_word[`BRQ_GEO_HE];
            wgt_reg[geo_sat_reg*8+:8] <= geo_rd_word[`BRQ_GEO_WGT];
        end
    end

    assign geo_rd_en  = geo_read;
    assign geo_rd_sat = geo_offset[SAT_W-1:0];

    // WEIGHTS
    // A mean that arrives after the load reaches the registers as a patch.
    wire weight_read = loading_reg && weight_window_reg;
    wire [`BRQ_SLOT_W-1:0] weight_offset = slot_cycle - WEIGHT_FROM;
    reg weight_read_reg;
    reg [SAT_W-1:0] weight_sat_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            weight_read_reg <= 1'b0;
        end else begin
            weight_read_reg <= weight_read;
        end
    end

    always @(posedge clk) begin
        weight_sat_reg <= weight_offset[SAT_W-1:0];
    end

    wire weight_in_valid = weight_read_reg || patch_valid;
    wire [SAT_W-1:0] weight_in_sat = weight_read_reg ? weight_sat_reg : patch_sat;
    wire [WORD_W-1:0] weight_in_word = weight_read_reg ? weight_rd_word : patch_word;
    wire [`BRQ_CD_RECIP_W-1:0] weight_in_recip = weight_in_word[WORD_W-1:`BRQ_CD_MEXP_W];
    wire [`BRQ_CD_MEXP_W-1:0] weight_in_exp = weight_in_word[`BRQ_CD_MEXP_W-1:0];

    // The operands are registered ahead of the product. The product is formed from four 8x4
    // products, which are summed into the two byte products in the next stage, and those are
    // summed with the rounding in the last. WGT takes a copy for each 8x4 product, marked keep
    // so that synthesis does not merge them.
    reg weight_op_valid_reg;
    reg [SAT_W-1:0] weight_op_sat_reg;
    reg [31:0] weight_op_wgt_reg;  // for R[3:0], R[7:4], R[11:8], R[15:12]
    reg [`BRQ_CD_RECIP_W-1:0] weight_op_recip_reg;
    reg [`BRQ_CD_MEXP_W-1:0] weight_op_exp_reg;
    reg weight_part_valid_reg;
    reg [SAT_W-1:0] weight_part_sat_reg;
    reg [11:0] weight_part_reg[0:3];  // WGT R[4 j + 3:4 j]
    reg [`BRQ_CD_MEXP_W-1:0] weight_part_exp_reg;
    reg weight_prod_valid_reg;
    reg [SAT_W-1:0] weight_prod_sat_reg;
    reg [15:0] weight_low_reg;
    reg [15:0] weight_high_reg;
    reg [`BRQ_CD_MEXP_W-1:0] weight_exp_reg;
    reg [NSAT*`BRQ_CD_W_W-1:0] weight_reg;
    reg [NSAT*`BRQ_CD_MEXP_W-1:0] shift_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            weight_op_valid_reg   <= 1'b0;
            weight_part_valid_reg <= 1'b0;
            weight_prod_valid_reg <= 1'b0;
        end else begin
            weight_op_valid_reg   <= weight_in_valid;
            weight_part_valid_reg <= weight_op_valid_reg;
            weight_prod_valid_reg <= weight_part_valid_reg;
        end
    end

    (* keep *)
    always @(posedge clk) begin
        weight_op_wgt_reg <= {4{wgt_reg[weight_in_sat*8+:8]}};
    end

    always @(posedge clk) begin
        weight_op_sat_reg <= weight_in_sat;
        weight_op_recip_reg <= weight_in_recip;
        weight_op_exp_reg <= weight_in_exp;
        weight_part_sat_reg <= weight_op_sat_reg;
        weight_part_reg[0] <= weight_op_wgt_reg[7:0] * weight_op_recip_reg[3:0];
        weight_part_reg[1] <= weight_op_wgt_reg[15:8] * weight_op_recip_reg[7:4];
        weight_part_reg[2] <= weight_op_wgt_reg[23:16] * weight_op_recip_reg[11:8];
        weight_part_reg[3] <= weight_op_wgt_reg[31:24] * weight_op_recip_reg[15:12];
        weight_part_exp_reg <= weight_op_exp_reg;
        weight_prod_sat_reg <= weight_part_sat_reg;
        weight_low_reg <= {4'd0, weight_part_reg[0]} + {weight_part_reg[1], 4'd0};
        weight_high_reg <= {4'd0, weight_part_reg[2]} + {weight_part_reg[3], 4'd0};
        weight_exp_reg <= weight_part_exp_reg;
        if (weight_prod_valid_reg) begin
            weight_reg[weight_prod_sat_reg*`BRQ_CD_W_W+:`BRQ_CD_W_W] <=
                weight_high_reg + {8'd0, weight_low_reg[15:8]} + {15'd0, weight_low_reg[7]};
            shift_reg[weight_prod_sat_reg*`BRQ_CD_MEXP_W+:`BRQ_CD_MEXP_W] <= weight_exp_reg + 5'd7;
        end
    end

    assign weight_busy   = loading_reg && weight_busy_window_reg;
    assign weight_rd_en  = weight_read;
    assign weight_rd_sat = weight_offset[SAT_W-1:0];

    wire unused_bits = ^{
        g0[63:56],
        g0[47:44],
        g0[39:0],
        g1[63:41],
        g1[31:24],
        g2[63:51],
        g2[47:46],
        g2[39:35],
        g2[23:19],
        nrho[7],
        nbias[0],
        coarse_pairs_less[7],
        k_less[4],
        theta_span[10],
        coarse_bearings_last[8],
        geo_offset[8:4],
        weight_offset[8:4],
        weight_low_reg[6:0]
    };

    // SEQUENCER
    // The steps are decoded from registers and gated by budget last, because budget comes late
    // from scan_first and reaches the whole position and every tau base.
    wire scanning = phase_reg == COARSE || phase_reg == FINE;
    wire last_q = q_reg == q_last;
    wire last_pair = pair_reg == pair_last_reg;
    wire last_row = row_reg == row_last_reg;
    wire last_bearing = bearing_reg == bearing_last_reg;
    wire issue_due = running_reg && scanning && !issue_done_reg;
    wire pair_due = issue_due && last_q;
    wire row_due = pair_due && last_pair;
    wire seq = budget && running_reg && scanning;
    wire gap_tick = budget && running_reg && phase_reg == GAP;
    wire issuing = budget && issue_due;
    wire pair_end = budget && pair_due;
    wire row_end = budget && row_due;
    wire bearing_issued = row_end && last_row;
    wire bearing_end = seq && (bearing_issued || issue_done_reg) && count_reg >= {1'b0, BEARING_LAST};
    wire gap_end = gap_tick && count_reg == GAP_LAST;
    wire step_due = running_reg && scanning && !issue_done_reg && last_q && last_pair && !last_row;
    wire next_due = running_reg && (scanning && (issue_done_reg || last_q && last_pair && last_row) &&
        count_reg >= {1'b0, BEARING_LAST} && !last_bearing || phase_reg == GAP &&
        count_reg == GAP_LAST);
    wire op_step = budget && step_due;
    wire op_next = budget && next_due;

    // FINE PHASE AND LAST POSITIONS
    // The last positions are registered with the phase, which keeps the phase mux and the grid
    // field sums off the step enables. They follow the job fields a cycle late, which no compare
    // sees, because the fields settle in cycle 2 of a slot and the restore comes in cycle 3.
    assign fine_next = restore ? stored[POS_W-1-:2] == FINE :
        !(bearing_end && last_bearing) && (gap_end || fine_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            fine_reg <= 1'b0;
        end else begin
            fine_reg <= fine_next;
        end
    end

    always @(posedge clk) begin
        bearing_last_reg <= fine_next ? fine_count_last : coarse_bearings_last[7:0];
        row_last_reg     <= fine_next ? {3'd0, frn, 1'b0} : nrho[6:0] - 7'd1;
        pair_last_reg    <= fine_next ? {4'd0, fbn} : coarse_pair_last;
    end

    // FINE GRID START
    // The rho extent FRN FRSTEP is summed in two stages, which the grid fields leave room for
    // because they settle long before the first use of the starts.
    reg [17:0] rho_low_extent_reg;  // FRN[1:0] FRSTEP
    reg [15:0] rho_high_extent_reg;  // FRN[2] FRSTEP
    reg [18:0] rho_extent_reg;
    reg [ 8:0] bias_extent_reg;
    reg [10:0] theta_extent_reg;
    reg [16:0] start_rho_low_reg;
    reg [ 1:0] starts_delay_reg;

    always @(posedge clk) begin
        rho_low_extent_reg <= (frn[0] ? {2'b00, frstep} : 18'd0) +
            (frn[1] ? {1'b0, frstep, 1'b0} : 18'd0);
        rho_high_extent_reg <= frn[2] ? frstep : 16'd0;
        rho_extent_reg <= {1'b0, rho_low_extent_reg} + {1'b0, rho_high_extent_reg, 2'b00};
        bias_extent_reg <= fbn * fbstep;
        theta_extent_reg <= ftn * ftstep;
        start_rho_low_reg <= {1'b0, center_rho_reg[15:0]} - {1'b0, rho_extent_reg[15:0]};
        start_rho_reg <= {
            center_rho_reg[23:16] - {5'd0, rho_extent_reg[18:16]} - {7'd0, start_rho_low_reg[16]},
            start_rho_low_reg[15:0]
        };
        start_bias_reg <= center_bias_reg - {7'd0, bias_extent_reg};
        fine_theta_reg <= center_theta_reg - theta_extent_reg[TW-1:0];
    end

    // The fine starts settle two cycles after the latch. The gap projection starts in that
    // cycle, because with 16 satellites its last base arrives just in time for the gap end.
    always @(posedge clk) begin
        if (!rst_n || restore) begin
            starts_delay_reg <= 2'd0;
        end else begin
            starts_delay_reg <= {starts_delay_reg[0], latched_reg};
        end
    end

    wire starts_ready = starts_delay_reg[1] && latched_reg;
    wire unused_theta_extent = theta_extent_reg[10];

    // POSITION SEQUENCE
    // Only the phase and its two flags are reset. The position registers take no reset and
    // are restored before every scan slot, so their enables stay off rst_n, whose input delay
    // and load leave no room ahead of the step logic.
    wire [1:0] stored_phase;
    wire [7:0] stored_bearing;
    wire [6:0] stored_row;
    wire [6:0] stored_pair;
    wire [1:0] stored_q;
    wire [6:0] stored_count;
    wire stored_issue_done;
    wire stored_latched;
    wire [TW-1:0] stored_theta;

    assign {stored_phase, stored_bearing, stored_row, stored_pair, stored_q, stored_count,
            stored_issue_done, stored_latched, stored_theta} =
        stored[POS_W-1-:2+8+7+7+2+7+1+1+TW];

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg      <= COARSE;
            issue_done_reg <= 1'b0;
            latched_reg    <= 1'b0;
        end else if (restore) begin
            phase_reg      <= stored_phase;
            issue_done_reg <= stored_issue_done;
            latched_reg    <= stored_latched;
        end else if (seq) begin
            if (issuing && bearing_issued) begin
                issue_done_reg <= 1'b1;
            end
            if (bearing_end) begin
                issue_done_reg <= 1'b0;
                if (last_bearing) begin
                    phase_reg <= fine ? DONE : GAP;
                end
            end
        end else if (gap_tick) begin
            if (count_reg == GAP_LATCH) begin
                latched_reg <= 1'b1;
            end
            if (gap_end) begin
                phase_reg      <= FINE;
                issue_done_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (restore) begin
            bearing_reg      <= stored_bearing;
            row_reg          <= stored_row;
            pair_reg         <= stored_pair;
            q_reg            <= stored_q;
            count_reg        <= stored_count;
            theta_reg        <= stored_theta;
            bias_reg         <= stored[POS_BIAS+:BW];
            center_theta_reg <= stored[POS_CENTER_THETA+:TW];
            center_rho_reg   <= stored[POS_CENTER_RHO+:RW];
            center_bias_reg  <= stored[BW-1:0];
        end else if (seq) begin
            if (issuing) begin
                q_reg <= last_q ? 2'd0 : q_reg + 2'd1;
                if (pair_end) begin
                    pair_reg <= last_pair ? 7'd0 : pair_reg + 7'd1;
                    bias_reg <= last_pair ? row_bias : bias_reg + pair_step;
                    if (last_pair) begin
                        row_reg <= last_row ? 7'd0 : row_reg + 7'd1;
                    end
                end
            end
            if (count_reg < {1'b0, BEARING_LAST}) begin
                count_reg <= count_reg + 7'd1;
            end
            if (bearing_end) begin
                count_reg <= 7'd0;
                if (!last_bearing) begin
                    bearing_reg <= bearing_reg + 8'd1;
                    theta_reg   <= theta_reg + theta_step;
                end
            end
        end else if (gap_tick) begin
            count_reg <= count_reg + 7'd1;
            if (count_reg == GAP_LATCH) begin
                center_theta_reg <= best_theta;
                center_rho_reg   <= best_rho;
                center_bias_reg  <= best_bias;
            end
            if (gap_end) begin
                bearing_reg <= 8'd0;
                row_reg     <= 7'd0;
                pair_reg    <= 7'd0;
                q_reg       <= 2'd0;
                count_reg   <= 7'd0;
                theta_reg   <= fine_theta_reg;
                bias_reg    <= start_bias_reg;
            end
        end
    end

    // RHO
    // Rho and the tau bases step by 32-bit or 24-bit sums with the upper half one cycle
    // behind, so a value is read two cycles after the step that made it.
    reg [15:0] rho_low_reg;
    reg rho_carry_reg;
    reg [7:0] rho_high_reg;
    reg [15:0] rho_low_late_reg;
    reg rho_add_reg;
    reg rho_set_reg;
    reg [7:0] rho_set_high_reg;

    wire [RW-1:0] rho_target = restore ? stored[POS_RHO+:RW] :
        (gap_end ? start_rho_reg : rho_start);
    wire rho_set = restore || op_next;

    always @(posedge clk) begin
        if (!rst_n) begin
            rho_add_reg <= 1'b0;
            rho_set_reg <= 1'b0;
        end else begin
            rho_add_reg <= op_step && !rho_set;
            rho_set_reg <= rho_set;
        end
    end

    always @(posedge clk) begin
        if (rho_set) begin
            rho_low_reg      <= rho_target[15:0];
            rho_carry_reg    <= 1'b0;
            rho_set_high_reg <= rho_target[23:16];
        end else if (op_step) begin
            {rho_carry_reg, rho_low_reg} <= {1'b0, rho_low_reg} + {1'b0, rho_step};
        end
        rho_low_late_reg <= rho_low_reg;
        if (rho_set_reg) begin
            rho_high_reg <= rho_set_high_reg;
        end else if (rho_add_reg) begin
            rho_high_reg <= rho_high_reg + {7'd0, rho_carry_reg};
        end
    end

    assign rho_now = {rho_high_reg, rho_low_late_reg};

    // PROJECTION REQUESTS
    reg proj_busy_reg;
    reg [SAT_W-1:0] proj_sat_reg;
    reg proj_next_reg;
    reg [TW-1:0] proj_theta_reg;
    reg [RW-1:0] proj_rho_reg;
    reg [15:0] proj_step_reg;
    reg gap_proj_reg;
    reg switched_reg;

    wire load_current = loading_reg && current_at_reg && owner_reg && scanning;
    wire load_next = loading_reg && next_at_reg && owner_reg &&
        (scanning && !last_bearing || phase_reg == GAP && latched_reg);
    wire bearing_next = switched_reg && running_reg && scanning && !last_bearing;
    wire gap_next = running_reg && phase_reg == GAP && starts_ready && !gap_proj_reg;
    wire proj_start = load_current || load_next || bearing_next || gap_next;
    wire [SAT_W-1:0] sat_last = k_less[SAT_W-1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            switched_reg <= 1'b0;
        end else begin
            switched_reg <= op_next;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || start) begin
            proj_busy_reg <= 1'b0;
        end else if (proj_start) begin
            proj_busy_reg <= 1'b1;
        end else if (proj_busy_reg && proj_sat_reg == sat_last) begin
            proj_busy_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n || restore) begin
            gap_proj_reg <= restore && stored[POS_W-1-:2] == GAP && stored[POS_LATCHED];
        end else if (gap_next) begin
            gap_proj_reg <= 1'b1;
        end else if (phase_reg != GAP) begin
            gap_proj_reg <= 1'b0;
        end
    end

    always @(posedge clk) begin
        if (proj_start) begin
            proj_sat_reg  <= {SAT_W{1'b0}};
            proj_next_reg <= !load_current;
            if (load_current) begin
                proj_theta_reg <= theta_reg;
                proj_rho_reg   <= rho_now;
            end else if (phase_reg == GAP) begin
                proj_theta_reg <= fine_theta_reg;
                proj_rho_reg   <= start_rho_reg;
            end else begin
                proj_theta_reg <= theta_reg + theta_step;
                proj_rho_reg   <= rho_start;
            end
            proj_step_reg <= phase_reg == COARSE ? rstep : frstep;
        end else if (proj_busy_reg) begin
            proj_sat_reg <= proj_sat_reg + {{(SAT_W - 1) {1'b0}}, 1'b1};
        end
    end

    wire [ NSAT-1:0] proj_current;
    wire [ NSAT-1:0] proj_upcoming;
    wire [TAU_W-1:0] proj_step;
    wire [TAU_W-1:0] proj_base;

    // A new slot flushes the projection, because its requests in flight belong to the slot
    // before.
    brq_cd_proj u_proj (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (start),
        .in_valid   (proj_busy_reg),
        .in_sat     (proj_sat_reg),
        .in_next    (proj_next_reg),
        .in_theta   (proj_theta_reg),
        .in_rho     (proj_rho_reg),
        .in_step    (proj_step_reg),
        .geo_tauref (tauref_reg),
        .geo_hn     (hn_reg),
        .geo_he     (he_reg),
        .out_current(proj_current),
        .out_next   (proj_upcoming),
        .out_step   (proj_step),
        .out_base   (proj_base)
    );

    // TAU BASES
    wire [NSAT*TAU_W-1:0] lane_base_by_sat;

    brq_cd_bases u_bases (
        .clk       (clk),
        .rst_n     (rst_n),
        .op_step   (op_step),
        .op_next   (op_next),
        .set_valid (proj_current),
        .next_valid(proj_upcoming),
        .proj_base (proj_base),
        .proj_step (proj_step),
        .bases     (lane_base_by_sat)
    );

    // LANE VECTORS
    // Lane l serves satellite 4 q + ((l - c0) mod 4) in cycle q of a pair. Only the tau bases
    // change during a budget, so the other vectors are registered. The tau bases are picked by
    // a one-hot copy of the offset for each lane and cycle, so that no register selects more
    // than one base. The copies are marked keep so that synthesis does not merge them.
    reg [15:0] active_reg;
    reg [16*`BRQ_CELL_W-1:0] cell_reg;
    reg [16*`BRQ_CD_W_W-1:0] lane_weight_reg;
    reg [16*`BRQ_CD_MEXP_W-1:0] lane_shift_reg;

    // The vectors keep the state that ran until cycle 24 of the next slot, because the last
    // pair of a budget picks its weight in cycle 9 and its shift in cycle 14 of that slot.
    // The window is taken from the count, which keeps scan_first off its compare.
    wire vectors_open = slot_count >= VECTORS_FROM - 9'd1 && slot_count != {`BRQ_SLOT_W{1'b1}};

    genvar lane;
    genvar cycle;
    generate
        for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
            wire [1:0] offset = lane[1:0] - job_cell[1:0];
            reg open_reg;  // a copy per lane, to share out the load of the enable

            (* keep *)
            always @(posedge clk) begin
                open_reg <= vectors_open;
            end

            for (cycle = 0; cycle < 4; cycle = cycle + 1) begin : g_cycle
                wire [SAT_W-1:0] k = {cycle[1:0], offset};
                reg  [      3:0] pick_reg;  // bit j: offset j
                wire [TAU_W-1:0] base_by_offset               [0:3];

                (* keep *)
                always @(posedge clk) begin
                    pick_reg <= 4'd1 << offset;
                end

                assign base_by_offset[0] = lane_base_by_sat[(4*cycle+0)*TAU_W+:TAU_W];
                assign base_by_offset[1] = lane_base_by_sat[(4*cycle+1)*TAU_W+:TAU_W];
                assign base_by_offset[2] = lane_base_by_sat[(4*cycle+2)*TAU_W+:TAU_W];
                assign base_by_offset[3] = lane_base_by_sat[(4*cycle+3)*TAU_W+:TAU_W];
                always @(posedge clk) begin
                    if (open_reg) begin
                        active_reg[lane*4+cycle] <= {1'b0, k} < job_k;
                        cell_reg[(lane*4+cycle)*`BRQ_CELL_W+:`BRQ_CELL_W] <= job_cell + {1'b0, k};
                        lane_weight_reg[(lane*4+cycle)*`BRQ_CD_W_W+:`BRQ_CD_W_W] <=
                            weight_reg[k*`BRQ_CD_W_W+:`BRQ_CD_W_W];
                        lane_shift_reg[(lane*4+cycle)*`BRQ_CD_MEXP_W+:`BRQ_CD_MEXP_W] <=
                            shift_reg[k*`BRQ_CD_MEXP_W+:`BRQ_CD_MEXP_W];
                    end
                end
                assign lane_base[(lane*4+cycle)*TAU_W+:TAU_W] =
                    {TAU_W{pick_reg[0]}} & base_by_offset[0] |
                    {TAU_W{pick_reg[1]}} & base_by_offset[1] |
                    {TAU_W{pick_reg[2]}} & base_by_offset[2] |
                    {TAU_W{pick_reg[3]}} & base_by_offset[3];
            end
        end
    endgenerate

    assign lane_active = active_reg;
    assign lane_cell   = cell_reg;
    assign lane_weight = lane_weight_reg;
    assign lane_shift  = lane_shift_reg;

    // REPLAY OF THE OPEN PAIR
    // A state saved inside a pair resumes at its pair cycle. The cycles issued in its earlier
    // slot are replayed in the cycles just ahead of the first issue, so that the tail sees the
    // pair's cycles back to back.
    reg replay_reg;
    reg [1:0] replay_q_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            replay_reg <= 1'b0;
        end else begin
            replay_reg <= running_reg && !halt && scanning &&
                slot_count >= ISSUE_FIRST - 9'd1 - {7'd0, q_reg} && slot_count < ISSUE_FIRST - 9'd1;
        end
    end

    always @(posedge clk) begin
        replay_q_reg <= slot_count[1:0] + 2'd1 + q_reg - ISSUE_FIRST[1:0];
    end

    wire [1:0] pair_cycle = replay_reg ? replay_q_reg : q_reg;

    // ISSUE
    assign issue_valid       = issuing;
    assign issue_replay      = replay_reg;
    assign issue_first       = pair_cycle == 2'd0;
    assign issue_last        = pair_cycle == q_last;
    assign issue_q           = pair_cycle;
    assign issue_bias_first  = bias_reg;
    assign issue_bias_second = bias_reg + second_step;
    assign issue_fine        = fine;
    assign issue_discard     = fine && last_pair;
    assign issue_theta       = theta_reg;
    assign issue_rho         = rho_now;

endmodule

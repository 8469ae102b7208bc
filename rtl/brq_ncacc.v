// Noncoherent accumulation of correlation power into the cell banks.
`include "brq_defs.vh"

module brq_ncacc (
    input wire clk,
    input wire rst_n,

    // CORRELATION STREAM
    input wire                        s_first,
    input wire                        s_valid,
    input wire [      `BRQ_TAG_W-1:0] s_tag,
    input wire [`BRQ_LANE_DATA_W-1:0] s_data,

    // JOB KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // FINAL PASS
    output wire                         m_valid,
    output wire                         m_first,
    output wire                         m_last,
    output wire [       `BRQ_TAG_W-1:0] m_tag,
    output wire [  `BRQ_LANE_ACC_W-1:0] m_data,
    output wire [`BRQ_LANE_PHASE_W-1:0] m_phase,
    output wire [      `BRQ_AEXP_W-1:0] m_aexp,
    output wire                         m_sat,

    // DETECTION READS
    input  wire                    rd_valid,
    input  wire [ `BRQ_CELL_W-1:0] rd_cell,
    input  wire [`BRQ_PHASE_W-1:0] rd_phase,
    output wire                    rd_rsp_valid,
    output wire [  `BRQ_ACC_W-1:0] rd_rsp_data,

    // BLOCK DONE
    output wire                  blk_done_valid,
    output wire [`BRQ_TAG_W-1:0] blk_done_tag,

    // SCAN SLOTS
    output wire                  scan_first,
    output wire [`BRQ_TAG_W-1:0] scan_tag,

    // SCAN READS
    input  wire [                 `BRQ_LANES-1:0] bank_rd_valid,
    input  wire [     `BRQ_LANES*`BRQ_CELL_W-1:0] bank_rd_cell,
    input  wire [`BRQ_LANES*(`BRQ_PHASE_W-3)-1:0] bank_rd_row,
    output wire [   `BRQ_LANES*16*`BRQ_ACC_W-1:0] bank_rd_data
);

    localparam LANES = `BRQ_LANES;
    localparam ACC_W = `BRQ_ACC_W;
    localparam CPLX_W = `BRQ_CPLX_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam AEXP_W = `BRQ_AEXP_W;
    localparam CTX_W = `BRQ_CTX_W;
    localparam JOB_W = `BRQ_JOB_W;
    localparam NJOB = `BRQ_NJOB;
    localparam PAIR_W = CTX_W + JOB_W;  // {ctx, job}
    localparam PAIRS = `BRQ_NCTX * NJOB;
    localparam KILL_W = 1 + CTX_W + NJOB;
    localparam LINE_W = 8 * `BRQ_LANE_ACC_W;
    localparam SLOT_W = `BRQ_SLOT_W;
    localparam [SLOT_W-1:0] SLOT_END = {SLOT_W{1'b1}};
    localparam SHIFT_W = AEXP_W + 1;  // signed shift A - 2 E
    localparam [AEXP_W-1:0] AEXP_BIAS = 6;  // A = 2 E0 + 6 + NCLOG
    localparam BANK_W = 2;  // bank from the low bits of the cell
    localparam BANK_AW = `BRQ_CELL_W - BANK_W + SLOT_W - 4;  // {cell, row} within a bank

    // Stages behind the input registers: 0 input, 1-3 delay, 4-11 lane datapath, 12 lane to
    // quarter, 13-14 accumulate, 15 final pass. The row cache has nine cycles from stage 0 to load
    // a row.
    localparam DELAY = 3;
    localparam STAGES = 15;
    localparam SHIFT_STAGE = 9;
    localparam ROTATE_STAGE = 11;
    localparam ACC_STAGE = 12;
    localparam OUT_STAGE = 14;

    genvar lane;
    integer index;

    // KILL MATCH
    function kill_hit;
        input [PAIR_W-1:0] pair;
        input [KILL_W-1:0] request;  // {valid, ctx, jobs}
        reg [NJOB-1:0] jobs;
        begin
            jobs = request[NJOB-1:0];
            kill_hit = request[KILL_W-1] && request[NJOB+:CTX_W] == pair[JOB_W+:CTX_W] &&
                jobs[pair[JOB_W-1:0]];
        end
    endfunction

    wire [KILL_W-1:0] kill_in = {kill_valid, kill_ctx, kill_jobs};

    // INPUT REGISTERS
    // Every input is registered ahead of any logic, so the hold buffers behind the input ports
    // share no path with logic. The unit runs a cycle behind its ports and also leaves reset a
    // cycle after rst_n, when no slot, kill or read can arrive yet.
    reg reset_n_reg;
    reg in_first_reg;
    reg in_valid_reg;
    reg [`BRQ_TAG_W-1:0] in_tag_reg;
    reg [`BRQ_LANE_DATA_W-1:0] in_data_reg;
    reg [KILL_W-1:0] kill_reg;  // {valid, ctx, jobs}

    always @(posedge clk) begin
        reset_n_reg <= rst_n;
    end

    always @(posedge clk) begin
        if (!reset_n_reg) begin
            in_first_reg <= 1'b0;
            in_valid_reg <= 1'b0;
            kill_reg     <= {KILL_W{1'b0}};
        end else begin
            in_first_reg <= s_first;
            in_valid_reg <= s_valid;
            kill_reg     <= kill_in;
        end
        in_tag_reg  <= s_tag;
        in_data_reg <= s_data;
    end

    // PER-JOB TABLES
    reg [PAIRS-1:0] gen_reg;
    reg [PAIRS-1:0] sat_reg;
    reg [PAIRS*AEXP_W-1:0] aexp_reg;
    reg [PAIRS-1:0] flip;

    always @(*) begin
        for (index = 0; index < PAIRS; index = index + 1) begin
            flip[index] = kill_hit(index[PAIR_W-1:0], kill_reg);
        end
    end

    // SLOT ARRIVAL
    wire new_slot = in_valid_reg && in_first_reg;
    wire [PAIR_W-1:0] tag_pair = {in_tag_reg[`BRQ_TAG_CTX], in_tag_reg[`BRQ_TAG_JOB]};
    wire tag_block = in_tag_reg[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK;
    wire tag_jfirst = in_tag_reg[`BRQ_TAG_JFIRST];
    // A slot is stale when its generation is behind the pair's or a kill of the pair lands with
    // its first sample. A kill later in the slot drops the rest of it through slot_drop_reg.
    wire tag_drop = in_tag_reg[`BRQ_TAG_GEN] != gen_reg[tag_pair] || flip[tag_pair];
    wire tag_open = tag_block && tag_jfirst && !tag_drop;

    reg slot_block_reg;
    reg slot_drop_reg;
    reg [PAIR_W-1:0] slot_pair_reg;
    reg [`BRQ_CELL_W-1:0] slot_cell_reg;
    reg slot_cfirst_reg;
    reg slot_clast_reg;
    reg slot_jfirst_reg;
    reg [`BRQ_TAG_W-1:0] slot_tag_reg;  // from the second cycle of the slot
    reg [AEXP_W-1:0] slot_aexp_reg;  // from the second cycle of the slot
    reg [`BRQ_EXP_W-1:0] slot_exp_reg;  // from the second cycle of the slot
    reg [`BRQ_SLOT_W-1:0] slot_time_reg;
    reg [PHASE_W-1:0] slot_offset_reg;

    wire block_now = new_slot ? tag_block : slot_block_reg;
    wire drop_now = new_slot ? tag_drop : (slot_drop_reg || kill_hit(slot_pair_reg, kill_reg));
    wire [PAIR_W-1:0] pair_now = new_slot ? tag_pair : slot_pair_reg;
    wire [`BRQ_SLOT_W-1:0] time_now = new_slot ? {`BRQ_SLOT_W{1'b0}} : slot_time_reg + 1'b1;
    wire [      PHASE_W-1:0]  offset_now = new_slot ? (~in_tag_reg[`BRQ_TAG_SLIDE] + 1'b1) :
        slot_offset_reg + 1'b1;

    always @(posedge clk) begin
        if (!reset_n_reg) begin
            slot_block_reg  <= 1'b0;
            slot_drop_reg   <= 1'b0;
            slot_pair_reg   <= {PAIR_W{1'b0}};
            slot_time_reg   <= {`BRQ_SLOT_W{1'b0}};
            slot_offset_reg <= {PHASE_W{1'b0}};
        end else begin
            slot_block_reg <= block_now;
            slot_drop_reg  <= drop_now;
            slot_pair_reg  <= pair_now;
            if (in_valid_reg) begin
                slot_time_reg   <= time_now;
                slot_offset_reg <= offset_now;
            end
        end
    end

    always @(posedge clk) begin
        if (new_slot) begin
            slot_cell_reg   <= in_tag_reg[`BRQ_TAG_CELL];
            slot_cfirst_reg <= in_tag_reg[`BRQ_TAG_CFIRST];
            slot_clast_reg  <= in_tag_reg[`BRQ_TAG_CLAST];
            slot_jfirst_reg <= tag_jfirst;
        end
    end

    // SLOT FIELDS OF THE SECOND CYCLE
    // The tag is taken whole in every cycle and the slot fields that are not needed in stage 0
    // are loaded from it one cycle later, to keep the load of the first sample off in_valid_reg.
    reg new_reg;
    reg open_reg;
    reg [`BRQ_TAG_W-1:0] tag_reg;

    always @(posedge clk) begin
        if (!reset_n_reg) begin
            new_reg  <= 1'b0;
            open_reg <= 1'b0;
        end else begin
            new_reg  <= new_slot;
            open_reg <= new_slot && tag_open;
        end
        tag_reg <= in_tag_reg;
    end

    wire [PAIR_W-1:0] new_pair = {tag_reg[`BRQ_TAG_CTX], tag_reg[`BRQ_TAG_JOB]};
    wire [`BRQ_EXP_W-1:0] new_exp = tag_reg[`BRQ_TAG_EXP];
    wire [AEXP_W-1:0] first_aexp = {new_exp, 1'b0} + AEXP_BIAS +
        {{(AEXP_W - 4) {1'b0}}, tag_reg[`BRQ_TAG_NCLOG]};

    always @(posedge clk) begin
        if (new_reg) begin
            slot_tag_reg <= tag_reg;
            slot_aexp_reg <= tag_reg[`BRQ_TAG_JFIRST] ? first_aexp :
                aexp_reg[new_pair*AEXP_W+:AEXP_W];
            slot_exp_reg <= new_exp;
        end
    end

    // JOB EXPONENT AND GENERATIONS
    // The next slot of a pair comes at least a slot later, so the exponent may be written in the
    // second cycle.
    always @(posedge clk) begin
        if (!reset_n_reg) begin
            gen_reg  <= {PAIRS{1'b0}};
            aexp_reg <= {(PAIRS * AEXP_W) {1'b0}};
        end else begin
            gen_reg <= gen_reg ^ flip;
            if (open_reg) begin
                aexp_reg[new_pair*AEXP_W+:AEXP_W] <= first_aexp;
            end
        end
    end

    // STAGE CONTROL
    reg ctl_valid_reg[0:STAGES-1];
    reg ctl_block_reg[0:STAGES-1];
    reg ctl_tfirst_reg[0:STAGES-1];
    reg ctl_tlast_reg[0:STAGES-1];
    reg ctl_cfirst_reg[0:STAGES-1];
    reg ctl_clast_reg[0:STAGES-1];
    reg ctl_jfirst_reg[0:STAGES-1];
    reg [PAIR_W-1:0] ctl_pair_reg[0:STAGES-1];
    reg [PHASE_W-1:0] ctl_offset_reg[0:STAGES-1];
    reg [SHIFT_W-1:0] ctl_shift_reg[0:STAGES-1];
    reg ctl_left_reg[0:STAGES-1];
    reg [AEXP_W-1:0] ctl_amount_reg[0:STAGES-1];

    wire [SHIFT_W-1:0] shift_now = {slot_aexp_reg[AEXP_W-1], slot_aexp_reg} -
        {slot_exp_reg[`BRQ_EXP_W-1], slot_exp_reg, 1'b0};

    always @(posedge clk) begin
        if (!reset_n_reg) begin
            for (index = 0; index < STAGES; index = index + 1) begin
                ctl_valid_reg[index]  <= 1'b0;
                ctl_block_reg[index]  <= 1'b0;
                ctl_tfirst_reg[index] <= 1'b0;
                ctl_tlast_reg[index]  <= 1'b0;
            end
        end else begin
            ctl_valid_reg[0]  <= in_valid_reg && block_now && !drop_now;
            ctl_block_reg[0]  <= in_valid_reg && block_now;
            ctl_tfirst_reg[0] <= new_slot;
            ctl_tlast_reg[0]  <= in_valid_reg && time_now == SLOT_END;
            for (index = 1; index < STAGES; index = index + 1) begin
                ctl_valid_reg[index] <= ctl_valid_reg[index-1] && !kill_hit(
                    ctl_pair_reg[index-1], kill_reg
                );
                ctl_block_reg[index] <= ctl_block_reg[index-1];
                ctl_tfirst_reg[index] <= ctl_tfirst_reg[index-1];
                ctl_tlast_reg[index] <= ctl_tlast_reg[index-1];
            end
        end
    end

    always @(posedge clk) begin
        ctl_cfirst_reg[0] <= new_slot ? in_tag_reg[`BRQ_TAG_CFIRST] : slot_cfirst_reg;
        ctl_clast_reg[0]  <= new_slot ? in_tag_reg[`BRQ_TAG_CLAST] : slot_clast_reg;
        ctl_jfirst_reg[0] <= new_slot ? tag_jfirst : slot_jfirst_reg;
        ctl_pair_reg[0]   <= pair_now;
        ctl_offset_reg[0] <= offset_now;
        ctl_shift_reg[0]  <= {SHIFT_W{1'b0}};
        ctl_left_reg[0]   <= 1'b0;
        ctl_amount_reg[0] <= {AEXP_W{1'b0}};
        for (index = 1; index < STAGES; index = index + 1) begin
            ctl_cfirst_reg[index] <= ctl_cfirst_reg[index-1];
            ctl_clast_reg[index]  <= ctl_clast_reg[index-1];
            ctl_jfirst_reg[index] <= ctl_jfirst_reg[index-1];
            ctl_pair_reg[index]   <= ctl_pair_reg[index-1];
            ctl_offset_reg[index] <= ctl_offset_reg[index-1];
            ctl_shift_reg[index]  <= ctl_shift_reg[index-1];
            ctl_left_reg[index]   <= ctl_left_reg[index-1];
            ctl_amount_reg[index] <= ctl_amount_reg[index-1];
        end

        // Shift from the job exponent in stage 1, then its direction and size.
        ctl_shift_reg[2] <= shift_now;
        ctl_left_reg[3] <= ctl_shift_reg[2][AEXP_W];
        ctl_amount_reg[3] <= ctl_shift_reg[2][AEXP_W] ? (~ctl_shift_reg[2][AEXP_W-1:0] + 1'b1) :
            ctl_shift_reg[2][AEXP_W-1:0];
    end

    // INPUT AND DELAY
    reg [`BRQ_LANE_DATA_W-1:0] data_reg[0:DELAY];

    always @(posedge clk) begin
        data_reg[0] <= in_data_reg;
        for (index = 1; index <= DELAY; index = index + 1) begin
            data_reg[index] <= data_reg[index-1];
        end
    end

    // LANE POWER
    // Every lane takes the shift from registers of its own, loaded beside stage SHIFT_STAGE of
    // the control, which cuts the load on each shift bit. The block is kept so that synthesis
    // does not merge the copies.
    reg              lane_left_reg  [0:LANES-1];
    reg [AEXP_W-1:0] lane_amount_reg[0:LANES-1];

    (* keep *)
    always @(posedge clk) begin
        for (index = 0; index < LANES; index = index + 1) begin
            lane_left_reg[index]   <= ctl_left_reg[SHIFT_STAGE-1];
            lane_amount_reg[index] <= ctl_amount_reg[SHIFT_STAGE-1];
        end
    end

    wire [`BRQ_LANE_ACC_W-1:0] lane_value;
    wire [          LANES-1:0] lane_round;
    wire [          LANES-1:0] lane_over;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            brq_ncacc_power u_power (
                .clk         (clk),
                .s_data      (data_reg[DELAY][lane*CPLX_W+:CPLX_W]),
                .shift_left  (lane_left_reg[lane]),
                .shift_amount(lane_amount_reg[lane]),
                .m_value     (lane_value[lane*ACC_W+:ACC_W]),
                .m_round     (lane_round[lane]),
                .m_over      (lane_over[lane])
            );
        end
    endgenerate

    // LANES TO QUARTERS
    // Lane l holds grid index 512 l + offset, which lies in quarter l + the top offset bits.
    wire [                1:0] rotate_in = ctl_offset_reg[ROTATE_STAGE][PHASE_W-1:SLOT_W];

    reg  [`BRQ_LANE_ACC_W-1:0] quarter_value;
    reg  [          LANES-1:0] quarter_round;
    reg  [          LANES-1:0] quarter_over;
    reg  [                1:0] source;
    reg  [`BRQ_LANE_ACC_W-1:0] quarter_value_reg;
    reg  [          LANES-1:0] quarter_round_reg;
    reg  [          LANES-1:0] quarter_over_reg;

    always @(*) begin
        for (index = 0; index < LANES; index = index + 1) begin
            source = index[1:0] - rotate_in;
            quarter_value[index*ACC_W+:ACC_W] = lane_value[source*ACC_W+:ACC_W];
            quarter_round[index] = lane_round[source];
            quarter_over[index] = lane_over[source];
        end
    end

    always @(posedge clk) begin
        quarter_value_reg <= quarter_value;
        quarter_round_reg <= quarter_round;
        quarter_over_reg  <= quarter_over;
    end

    // ROW CACHES
    wire [                  1:0] op_valid;
    wire [                  1:0] op_we;
    wire [         2*BANK_W-1:0] op_bank;
    wire [        2*BANK_AW-1:0] op_addr;
    wire [                  1:0] op_grant;
    wire [         2*LINE_W-1:0] wb_data;
    wire [         2*LINE_W-1:0] ld_data;
    wire [                  1:0] rows_valid;
    wire [2*`BRQ_LANE_ACC_W-1:0] rows_result;
    wire [          2*LANES-1:0] rows_clamp;

    wire                         la_start = ctl_tfirst_reg[0] || ctl_offset_reg[0][2:0] == 3'd0;
    wire                         la_end = ctl_tlast_reg[0] || ctl_offset_reg[0][2:0] == 3'd7;

    genvar parity;
    generate
        for (parity = 0; parity < 2; parity = parity + 1) begin : g_rows
            brq_ncacc_rows #(
                .PARITY(parity)
            ) u_rows (
                .clk      (clk),
                .rst_n    (reset_n_reg),
                .la_valid (ctl_valid_reg[0]),
                .la_start (ctl_block_reg[0] && la_start),
                .la_end   (ctl_block_reg[0] && la_end),
                .la_cell  (slot_cell_reg),
                .la_offset(ctl_offset_reg[0][SLOT_W-1:0]),
                .x1_valid (ctl_valid_reg[ACC_STAGE]),
                .x0_first (ctl_cfirst_reg[ACC_STAGE-1]),
                .x1_value (quarter_value_reg),
                .x1_round (quarter_round_reg),
                .x1_over  (quarter_over_reg),
                .x2_valid (rows_valid[parity]),
                .x2_result(rows_result[parity*`BRQ_LANE_ACC_W+:`BRQ_LANE_ACC_W]),
                .x2_clamp (rows_clamp[parity*LANES+:LANES]),
                .op_valid (op_valid[parity]),
                .op_we    (op_we[parity]),
                .op_bank  (op_bank[parity*BANK_W+:BANK_W]),
                .op_addr  (op_addr[parity*BANK_AW+:BANK_AW]),
                .op_grant (op_grant[parity]),
                .wb_data  (wb_data[parity*LINE_W+:LINE_W]),
                .ld_data  (ld_data[parity*LINE_W+:LINE_W])
            );
        end
    endgenerate

    // BANKS
    brq_ncacc_banks u_banks (
        .clk          (clk),
        .rst_n        (reset_n_reg),
        .op_valid     (op_valid),
        .op_we        (op_we),
        .op_bank      (op_bank),
        .op_addr      (op_addr),
        .op_grant     (op_grant),
        .wb_data      (wb_data),
        .ld_data      (ld_data),
        .rd_valid     (rd_valid),
        .rd_cell      (rd_cell),
        .rd_phase     (rd_phase),
        .rd_rsp_valid (rd_rsp_valid),
        .rd_rsp_data  (rd_rsp_data),
        .scan_rd_valid(bank_rd_valid),
        .scan_rd_cell (bank_rd_cell),
        .scan_rd_row  (bank_rd_row),
        .scan_rd_data (bank_rd_data)
    );

    // SCAN SLOTS
    // Every slot start goes to cd with its tag, and cd counts its budget from this cycle. A scan
    // slot is neither a block nor a pass, so it writes nothing here.
    // cd takes the slot start from input copies of its own, which keeps the load of new_slot
    // inside this unit off cd's budget and scan paths.
    reg scan_valid_reg;
    reg scan_start_reg;

    (* keep *)
    always @(posedge clk) begin
        if (!reset_n_reg) begin
            scan_valid_reg <= 1'b0;
            scan_start_reg <= 1'b0;
        end else begin
            scan_valid_reg <= s_valid;
            scan_start_reg <= s_first;
        end
    end

    assign scan_first = scan_valid_reg && scan_start_reg;
    assign scan_tag   = in_tag_reg;

    // FINAL PASS AND SATURATION
    wire [`BRQ_LANE_ACC_W-1:0] sums =
        (rows_result[0+:`BRQ_LANE_ACC_W] & {`BRQ_LANE_ACC_W{rows_valid[0]}}) |
        (rows_result[`BRQ_LANE_ACC_W+:`BRQ_LANE_ACC_W] & {`BRQ_LANE_ACC_W{rows_valid[1]}});
    wire any_clamp = |rows_clamp;
    wire [PAIR_W-1:0] out_pair = ctl_pair_reg[OUT_STAGE];
    wire [1:0] rotate_out = ctl_offset_reg[OUT_STAGE][PHASE_W-1:SLOT_W];
    wire out_valid = ctl_valid_reg[OUT_STAGE] && !kill_hit(out_pair, kill_reg);
    wire out_open = ctl_tfirst_reg[OUT_STAGE] && ctl_jfirst_reg[OUT_STAGE];
    // The pass also takes the kill at the ports, so that it still stops in the cycle after a kill.
    wire pass_valid = out_valid && !kill_hit(out_pair, kill_in);
    wire sat_next = (!out_open && sat_reg[out_pair]) || any_clamp;

    reg m_valid_reg;
    reg m_first_reg;
    reg m_last_reg;
    reg m_sat_reg;
    reg [`BRQ_TAG_W-1:0] m_tag_reg;
    reg [AEXP_W-1:0] m_aexp_reg;
    reg [`BRQ_LANE_ACC_W-1:0] m_data_reg;
    reg [`BRQ_LANE_PHASE_W-1:0] m_phase_reg;
    reg done_valid_reg;
    reg [`BRQ_TAG_W-1:0] done_tag_reg;
    reg [1:0] quarter;
    reg [`BRQ_LANE_ACC_W-1:0] lane_sums;
    reg [`BRQ_LANE_PHASE_W-1:0] lane_phases;

    always @(*) begin
        for (index = 0; index < LANES; index = index + 1) begin
            quarter = index[1:0] + rotate_out;
            lane_sums[index*ACC_W+:ACC_W] = sums[quarter*ACC_W+:ACC_W];
            lane_phases[index*PHASE_W+:PHASE_W] = {quarter, ctl_offset_reg[OUT_STAGE][SLOT_W-1:0]};
        end
    end

    always @(posedge clk) begin
        if (!reset_n_reg) begin
            sat_reg        <= {PAIRS{1'b0}};
            m_valid_reg    <= 1'b0;
            m_first_reg    <= 1'b0;
            m_last_reg     <= 1'b0;
            done_valid_reg <= 1'b0;
        end else begin
            if (out_valid) begin
                sat_reg[out_pair] <= sat_next;
            end
            m_valid_reg    <= pass_valid && ctl_clast_reg[OUT_STAGE];
            m_first_reg    <= pass_valid && ctl_clast_reg[OUT_STAGE] && ctl_tfirst_reg[OUT_STAGE];
            m_last_reg     <= pass_valid && ctl_clast_reg[OUT_STAGE] && ctl_tlast_reg[OUT_STAGE];
            done_valid_reg <= ctl_block_reg[OUT_STAGE] && ctl_tlast_reg[OUT_STAGE];
        end
    end

    always @(posedge clk) begin
        m_sat_reg <= sat_next;
        if (ctl_tfirst_reg[OUT_STAGE]) begin
            m_tag_reg  <= slot_tag_reg;
            m_aexp_reg <= slot_aexp_reg;
        end
        if (ctl_tlast_reg[OUT_STAGE]) begin
            done_tag_reg <= m_tag_reg;
        end
        m_data_reg  <= lane_sums;
        m_phase_reg <= lane_phases;
    end

    assign m_valid        = m_valid_reg;
    assign m_first        = m_first_reg;
    assign m_last         = m_last_reg;
    assign m_tag          = m_tag_reg;
    assign m_data         = m_data_reg;
    assign m_phase        = m_phase_reg;
    assign m_aexp         = m_aexp_reg;
    assign m_sat          = m_sat_reg;
    assign blk_done_valid = done_valid_reg;
    assign blk_done_tag   = done_tag_reg;

endmodule

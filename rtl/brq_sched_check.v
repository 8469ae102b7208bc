// Descriptor validation on the fetched word stream
`include "brq_defs.vh"

module brq_sched_check #(
    parameter CD_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // CONTEXT REGIONS
    input  wire [   `BRQ_NCTX*`BRQ_CELL_W-1:0]  region_first,
    input  wire [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count,

    // FETCHED WORDS
    input wire                   alloc_valid,
    input wire [ `BRQ_CTX_W-1:0] fetch_ctx,
    input wire                   fetch_job,
    input wire                   word_valid,
    input wire [            5:0] word_index,
    // Descriptor words have bits that no field uses
    input wire [`BRQ_AXI_DW-1:0] word_data,
    input wire                   fetch_done_valid,
    input wire                   fetch_err_valid,

    // SPAN CHECK
    output wire                      chk_req_valid,
    input  wire                      chk_req_ready,
    output wire [    `BRQ_CTX_W-1:0] chk_req_ctx,
    output wire [  `BRQ_EPOCH_W-1:0] chk_req_epoch,
    output wire [`BRQ_WIN_LEN_W-1:0] chk_req_len,
    input  wire                      chk_rsp_valid,
    input  wire                      chk_rsp_window_ok,
    input  wire                      chk_rsp_capture_ok,

    // CODE STATE
    input  wire [    `BRQ_NCODE-1:0] code_loaded,
    output wire                      sgn_chk_valid,
    output wire [   `BRQ_CODE_W-1:0] sgn_chk_code,
    output wire [  `BRQ_EPOCH_W-1:0] sgn_chk_epoch,
    output wire [`BRQ_WIN_LEN_W-1:0] sgn_chk_len,
    input  wire                      sgn_chk_rsp_valid,
    input  wire                      sgn_chk_ok,

    // RESULT
    output wire                  busy,
    output wire                  val_valid,
    output wire [`BRQ_CTX_W-1:0] val_ctx,
    output wire                  val_job,
    output wire                  val_ok,
    output wire [           3:0] val_cause,
    output wire [`BRQ_NCODE-1:0] val_codes,
    output wire [           3:0] val_nclog,

    // CD JOB
    output wire                     val_cd,
    output wire [3*`BRQ_AXI_DW-1:0] val_grid,
    output wire [  `BRQ_CELL_W-1:0] val_cell,
    output wire [             11:0] val_scans
);

    localparam CW = `BRQ_CTX_W;
    localparam [`BRQ_RATE_W-1:0] RATE_MIN = 32'h75555556;
    localparam [`BRQ_RATE_W-1:0] RATE_MAX = 32'h8AAAAAAA;

    localparam [1:0] CHK_IDLE = 2'd0;
    localparam [1:0] CHK_REQ = 2'd1;
    localparam [1:0] CHK_WAIT = 2'd2;

    // DESCRIPTOR UNDER CHECK
    reg active_reg;
    reg ended_reg;  // every word fetched
    reg decided_reg;
    reg [CW-1:0] ctx_reg;
    reg job_reg;
    reg [`BRQ_EPOCH_W-1:0] epoch_reg;
    reg [`BRQ_SPAN_W-1:0] span_reg;
    reg [`BRQ_NC_W-1:0] nc_reg;
    reg [5:0] ncell_reg;
    reg [5:0] nsat_reg;
    reg sign_reg;
    reg cd_reg;
    reg head_reg;  // word 0 arrived
    reg [12:0] ns_reg;
    reg ns_valid_reg;
    reg count_ok_reg;
    reg [3:0] nclog_reg;

    // RATE BOUNDS
    reg rate_pend_reg;  // high halves still to compare
    reg [15:0] rate_high_reg;
    reg low_above_reg;
    reg low_below_reg;
    reg rate_bad_reg;

    // RUNNING CHECKS
    reg [`BRQ_NCODE-1:0] codes_reg;
    reg [`BRQ_NCODE-1:0] dropped_reg;
    reg [`BRQ_NCODE-1:0] kept_reg;  // named and loaded ever since
    reg code_lost_reg;  // a named code has dropped
    reg [`BRQ_NCELL-1:0] cells_reg;
    reg order_bad_reg;
    reg order_fail_reg;  // order result, a cycle behind the words
    reg region_bad_reg;
    reg [`BRQ_SAT_W:0] last_sat_reg;
    reg any_cell_reg;
    reg sign_ok_reg;
    reg [1:0] sign_pend_reg;
    reg [1:0] chk_state_reg;
    reg chk_stale_reg;
    reg chk_need_reg;
    reg chk_done_reg;
    reg window_ok_reg;
    reg capture_ok_reg;
    reg counted_reg;
    reg [CW-1:0] chk_ctx_reg;
    reg [`BRQ_EPOCH_W-1:0] chk_epoch_reg;
    reg [`BRQ_WIN_LEN_W-1:0] chk_len_reg;

    // WORD CLASSES
    wire [5:0] sat_end = 6'd2 + nsat_reg;
    wire here = active_reg & word_valid;
    wire is_head0 = here & (word_index == 6'd0);
    wire is_sat = here & (word_index >= 6'd2) & (word_index < sat_end);
    wire [5:0] cell_end = sat_end + ncell_reg;
    wire is_cell = here & (word_index >= sat_end) & ((CD_BUILD == 0) | (word_index < cell_end));

    // WORD 0 FIELDS
    wire [`BRQ_SPAN_W-1:0] w_span = word_data[`BRQ_D0_SPAN];
    wire [`BRQ_NC_W-1:0] w_nc = word_data[`BRQ_D0_NC];
    wire [5:0] w_ncell = word_data[`BRQ_D0_NCELL];
    wire [5:0] w_nsat = {1'b0, word_data[`BRQ_D0_NSAT]};

    // SATELLITE WORD
    wire [`BRQ_CODE_W-1:0] s_code = word_data[`BRQ_DS_CODE];
    wire s_dup = codes_reg[s_code];
    wire [`BRQ_RATE_W-1:0] s_rate = word_data[`BRQ_DS_RATE];

    // The 32-bit bounds are compared a half at a time, the low halves one cycle ahead.
    wire rate_ge = (rate_high_reg > RATE_MIN[31:16])
        | ((rate_high_reg == RATE_MIN[31:16]) & low_above_reg);
    wire rate_le = (rate_high_reg < RATE_MAX[31:16])
        | ((rate_high_reg == RATE_MAX[31:16]) & low_below_reg);

    // CELL WORD
    wire [`BRQ_SAT_W-1:0] c_sat = word_data[`BRQ_DC_SAT];
    wire [`BRQ_CELL_W-1:0] c_cell = word_data[`BRQ_DC_CELL];
    wire [`BRQ_SAT_W:0] c_sat_ext = {1'b0, c_sat};
    wire [`BRQ_SAT_W:0] prev_next = last_sat_reg + 5'd1;
    wire c_order_bad = (c_sat_ext >= nsat_reg[`BRQ_SAT_W:0]) | cells_reg[c_cell]
        | (any_cell_reg ? ((c_sat_ext != last_sat_reg) & (c_sat_ext != prev_next)) : (c_sat != 4'd0));
    wire [`BRQ_CELL_W-1:0] r_first = region_first[ctx_reg*`BRQ_CELL_W+:`BRQ_CELL_W];
    wire [`BRQ_CELL_W:0] r_count = region_count[ctx_reg*(`BRQ_CELL_W+1)+:(`BRQ_CELL_W+1)];
    wire [`BRQ_CELL_W+1:0] r_end = {2'b00, r_first} + {1'b0, r_count};
    wire c_region_bad = (c_cell < r_first) | ({2'b00, c_cell} >= r_end);

    // N TIMES S AND BITLEN(N - 1)
    wire [`BRQ_NC_W-1:0] nc_less = nc_reg - 8'd1;
    reg [3:0] bitlen;
    integer b;
    always @(*) begin
        bitlen = 4'd0;
        for (b = 0; b < `BRQ_NC_W; b = b + 1) begin
            if (nc_less[b]) begin
                bitlen = b[3:0] + 4'd1;
            end
        end
    end

    // SIGN CHECK ISSUE
    // Requests leave from registers, one cycle after their satellite word.
    wire sign_issue = is_sat & sign_reg & count_ok_reg;
    reg sgn_valid_reg;
    reg [`BRQ_CODE_W-1:0] sgn_code_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            sgn_valid_reg <= 1'b0;
            sgn_code_reg  <= {`BRQ_CODE_W{1'b0}};
        end else begin
            sgn_valid_reg <= sign_issue;
            sgn_code_reg  <= s_code;
        end
    end

    // DECISION
    wire sign_idle = (sign_pend_reg == 2'd0) & ~sgn_chk_rsp_valid & ~sgn_valid_reg;
    wire chk_idle = ~chk_need_reg | chk_done_reg;
    wire grid_done;
    wire grid_count_bad;
    wire grid_order_bad;
    wire decide = active_reg & ended_reg & counted_reg & ~decided_reg & chk_idle & sign_idle
        & ~rate_pend_reg & (grid_done | ~count_ok_reg);
    wire cd_bad = cd_reg & (CD_BUILD == 0);
    wire order_bad = order_fail_reg | grid_order_bad;
    // The result leaves a cycle after the decision, with the descriptor still active so that
    // nothing else moves. By then code_lost_reg holds the loaded mask of the decision cycle,
    // which keeps code_loaded, a register of the code unit, off the job table.
    wire result = active_reg & decided_reg;
    wire code_bad = code_lost_reg;

    reg [3:0] cause;
    always @(*) begin
        if (!count_ok_reg || rate_bad_reg || grid_count_bad) begin
            cause = `BRQ_CAUSE_COUNT;
        end else if (cd_bad) begin
            cause = `BRQ_CAUSE_CD;
        end else if (order_bad) begin
            cause = `BRQ_CAUSE_ORDER;
        end else if (region_bad_reg) begin
            cause = `BRQ_CAUSE_REGION;
        end else if (!window_ok_reg) begin
            cause = `BRQ_CAUSE_WINDOW;
        end else if (!capture_ok_reg) begin
            cause = `BRQ_CAUSE_CAPTURE;
        end else if (code_bad) begin
            cause = `BRQ_CAUSE_CODE;
        end else if (!sign_ok_reg) begin
            cause = `BRQ_CAUSE_SIGN;
        end else begin
            cause = `BRQ_CAUSE_NONE;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg     <= 1'b0;
            ended_reg      <= 1'b0;
            decided_reg    <= 1'b0;
            ctx_reg        <= {CW{1'b0}};
            job_reg        <= 1'b0;
            epoch_reg      <= {`BRQ_EPOCH_W{1'b0}};
            span_reg       <= {`BRQ_SPAN_W{1'b0}};
            nc_reg         <= {`BRQ_NC_W{1'b0}};
            ncell_reg      <= 6'd0;
            nsat_reg       <= 6'd0;
            sign_reg       <= 1'b0;
            cd_reg         <= 1'b0;
            head_reg       <= 1'b0;
            ns_reg         <= 13'd0;
            ns_valid_reg   <= 1'b0;
            count_ok_reg   <= 1'b0;
            nclog_reg      <= 4'd0;
            rate_pend_reg  <= 1'b0;
            rate_high_reg  <= 16'd0;
            low_above_reg  <= 1'b0;
            low_below_reg  <= 1'b0;
            rate_bad_reg   <= 1'b0;
            codes_reg      <= {`BRQ_NCODE{1'b0}};
            dropped_reg    <= {`BRQ_NCODE{1'b0}};
            kept_reg       <= {`BRQ_NCODE{1'b0}};
            code_lost_reg  <= 1'b0;
            cells_reg      <= {`BRQ_NCELL{1'b0}};
            order_bad_reg  <= 1'b0;
            order_fail_reg <= 1'b0;
            region_bad_reg <= 1'b0;
            last_sat_reg   <= 5'd0;
            any_cell_reg   <= 1'b0;
            sign_ok_reg    <= 1'b1;
            sign_pend_reg  <= 2'd0;
            chk_need_reg   <= 1'b0;
            chk_done_reg   <= 1'b0;
            window_ok_reg  <= 1'b0;
            capture_ok_reg <= 1'b0;
            counted_reg    <= 1'b0;
        end else begin
            dropped_reg   <= dropped_reg | ~code_loaded;
            kept_reg      <= kept_reg & code_loaded;
            code_lost_reg <= code_lost_reg | (|(kept_reg & ~code_loaded));

            // START
            if (alloc_valid) begin
                active_reg     <= 1'b1;
                ended_reg      <= 1'b0;
                decided_reg    <= 1'b0;
                ctx_reg        <= fetch_ctx;
                job_reg        <= fetch_job;
                head_reg       <= 1'b0;
                ns_valid_reg   <= 1'b0;
                count_ok_reg   <= 1'b0;
                rate_bad_reg   <= 1'b0;
                codes_reg      <= {`BRQ_NCODE{1'b0}};
                dropped_reg    <= ~code_loaded;
                kept_reg       <= {`BRQ_NCODE{1'b0}};
                code_lost_reg  <= 1'b0;
                cells_reg      <= {`BRQ_NCELL{1'b0}};
                order_bad_reg  <= 1'b0;
                region_bad_reg <= 1'b0;
                last_sat_reg   <= 5'd0;
                any_cell_reg   <= 1'b0;
                sign_ok_reg    <= 1'b1;
                chk_need_reg   <= 1'b0;
                chk_done_reg   <= 1'b0;
                window_ok_reg  <= 1'b0;
                capture_ok_reg <= 1'b0;
                counted_reg    <= 1'b0;
            end

            // WORD 0
            if (is_head0) begin
                epoch_reg <= word_data[`BRQ_D0_EPOCH];
                span_reg  <= w_span;
                nc_reg    <= w_nc;
                ncell_reg <= w_ncell;
                nsat_reg  <= w_nsat;
                sign_reg  <= word_data[`BRQ_D0_SIGN];
                cd_reg    <= word_data[`BRQ_D0_CD];
                head_reg  <= 1'b1;
            end

            // Product and count check a cycle after word 0
            if (head_reg && !ns_valid_reg) begin
                ns_reg       <= nc_reg * span_reg;
                ns_valid_reg <= 1'b1;
                nclog_reg    <= bitlen;
            end
            if (ns_valid_reg && head_reg) begin
                head_reg <= 1'b0;
                counted_reg <= 1'b1;
                count_ok_reg <= (span_reg != 5'd0) && (span_reg <= `BRQ_SPAN_MAX) && (nc_reg != 8'd0)
                    && (ncell_reg != 6'd0) && (ncell_reg <= 6'd32) && (nsat_reg != 6'd0)
                    && (nsat_reg <= 6'd16) && (ns_reg <= 13'd128);
                chk_need_reg <= (span_reg != 5'd0) && (span_reg <= `BRQ_SPAN_MAX) && (nc_reg != 8'd0)
                    && (ncell_reg != 6'd0) && (ncell_reg <= 6'd32) && (nsat_reg != 6'd0)
                    && (nsat_reg <= 6'd16) && (ns_reg <= 13'd128);
            end

            // SATELLITE WORDS
            if (is_sat) begin
                codes_reg     <= codes_reg | ({{(`BRQ_NCODE - 1) {1'b0}}, 1'b1} << s_code);
                order_bad_reg <= order_bad_reg | s_dup;
                if (dropped_reg[s_code] || !code_loaded[s_code]) begin
                    code_lost_reg <= 1'b1;
                end else begin
                    kept_reg[s_code] <= 1'b1;
                end
            end

            // RATE BOUNDS
            rate_pend_reg <= is_sat;
            rate_high_reg <= s_rate[31:16];
            low_above_reg <= (s_rate[15:0] >= RATE_MIN[15:0]);
            low_below_reg <= (s_rate[15:0] <= RATE_MAX[15:0]);
            if (rate_pend_reg && !alloc_valid && !(rate_ge && rate_le)) begin
                rate_bad_reg <= 1'b1;
            end

            // CELL WORDS
            if (is_cell) begin
                cells_reg      <= cells_reg | ({{(`BRQ_NCELL - 1) {1'b0}}, 1'b1} << c_cell);
                order_bad_reg  <= order_bad_reg | c_order_bad;
                region_bad_reg <= region_bad_reg | c_region_bad;
                last_sat_reg   <= c_sat_ext;
                any_cell_reg   <= 1'b1;
            end

            // ORDER RESULT
            // Taken a cycle ahead of the decision. The fetch ends a cycle after its last word
            // at the earliest and the decision waits for ended_reg, so the words have settled.
            order_fail_reg <= order_bad_reg | ~any_cell_reg
                | (last_sat_reg != (nsat_reg[`BRQ_SAT_W:0] - 5'd1));

            // SIGN RESPONSES
            case ({
                sign_issue, sgn_chk_rsp_valid
            })
                2'b10:   sign_pend_reg <= sign_pend_reg + 2'd1;
                2'b01:   sign_pend_reg <= sign_pend_reg - 2'd1;
                default: sign_pend_reg <= sign_pend_reg;
            endcase
            if (sgn_chk_rsp_valid && !sgn_chk_ok) begin
                sign_ok_reg <= 1'b0;
            end

            // SPAN CHECK RESPONSE
            if (chk_rsp_valid && !chk_stale_reg) begin
                chk_done_reg   <= 1'b1;
                window_ok_reg  <= chk_rsp_window_ok;
                capture_ok_reg <= chk_rsp_capture_ok;
            end

            // END OF FETCH
            if (active_reg && fetch_done_valid) begin
                ended_reg <= 1'b1;
            end
            if (active_reg && fetch_err_valid) begin
                active_reg <= 1'b0;
            end
            if (decide) begin
                decided_reg <= 1'b1;
            end
            if (result) begin
                active_reg <= 1'b0;
            end
        end
    end

    // SPAN CHECK REQUEST
    // A response still owed to an abandoned descriptor is waited for and dropped.
    wire chk_start = active_reg & chk_need_reg & ~chk_done_reg & (chk_state_reg == CHK_IDLE);
    always @(posedge clk) begin
        if (!rst_n) begin
            chk_state_reg <= CHK_IDLE;
            chk_stale_reg <= 1'b0;
            chk_ctx_reg   <= {CW{1'b0}};
            chk_epoch_reg <= {`BRQ_EPOCH_W{1'b0}};
            chk_len_reg   <= {`BRQ_WIN_LEN_W{1'b0}};
        end else begin
            case (chk_state_reg)
                CHK_IDLE: begin
                    if (chk_start) begin
                        chk_state_reg <= CHK_REQ;
                        chk_stale_reg <= 1'b0;
                        chk_ctx_reg   <= ctx_reg;
                        chk_epoch_reg <= epoch_reg;
                        chk_len_reg   <= ns_reg[`BRQ_WIN_LEN_W-1:0];
                    end
                end
                CHK_REQ: begin
                    if (chk_req_ready) begin
                        chk_state_reg <= CHK_WAIT;
                    end
                end
                default: begin
                    if (chk_rsp_valid) begin
                        chk_state_reg <= CHK_IDLE;
                    end
                end
            endcase
            // A request that starts in the cycle of a fetch error also belongs to the
            // abandoned descriptor, and its answer could otherwise meet the next allocation.
            if (alloc_valid || (active_reg && fetch_err_valid)) begin
                chk_stale_reg <= (chk_state_reg != CHK_IDLE) || chk_start;
            end
        end
    end

    // CD DESCRIPTOR WORDS
    generate
        if (CD_BUILD) begin : g_cd
            wire [5:0] grid_at = word_index - cell_end;
            brq_sched_cd_check u_cd_check (
                .clk       (clk),
                .rst_n     (rst_n),
                .start     (alloc_valid),
                .cd        (cd_reg & count_ok_reg),
                .nsat      (nsat_reg),
                .ncell     (ncell_reg),
                .cell_valid(is_cell),
                .acc_cell  (c_cell),
                .grid_valid(here & (word_index >= cell_end) & (grid_at < 6'd3)),
                .grid_index(grid_at[1:0]),
                .grid_data (word_data),
                .done      (grid_done),
                .count_bad (grid_count_bad),
                .order_bad (grid_order_bad),
                .grid      (val_grid),
                .first_cell(val_cell),
                .scans     (val_scans)
            );
            assign val_cd = cd_reg;
        end else begin : g_base
            assign grid_done      = 1'b1;
            assign grid_count_bad = 1'b0;
            assign grid_order_bad = 1'b0;
            assign val_grid       = {3 * `BRQ_AXI_DW{1'b0}};
            assign val_cell       = {`BRQ_CELL_W{1'b0}};
            assign val_scans      = 12'd0;
            assign val_cd         = 1'b0;
        end
    endgenerate

    // OUTPUTS
    assign chk_req_valid = (chk_state_reg == CHK_REQ);
    assign chk_req_ctx   = chk_ctx_reg;
    assign chk_req_epoch = chk_epoch_reg;
    assign chk_req_len   = chk_len_reg;

    assign sgn_chk_valid = sgn_valid_reg;
    assign sgn_chk_code  = sgn_code_reg;
    assign sgn_chk_epoch = epoch_reg;
    assign sgn_chk_len   = ns_reg[`BRQ_WIN_LEN_W-1:0];

    assign busy          = active_reg;
    assign val_valid     = result;
    assign val_ctx       = ctx_reg;
    assign val_job       = job_reg;
    assign val_ok        = (cause == `BRQ_CAUSE_NONE);
    assign val_cause     = cause;
    assign val_codes     = codes_reg;
    assign val_nclog     = nclog_reg;

endmodule

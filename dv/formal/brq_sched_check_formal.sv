// Validation accepts only descriptors whose cells and span lie in their own context's partition
module brq_sched_check_formal (
    input logic                                 clk,
    input logic [    `BRQ_NCTX*`BRQ_CELL_W-1:0] region_first,
    input logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count,
    input logic                                 alloc_valid,
    input logic [               `BRQ_CTX_W-1:0] fetch_ctx,
    input logic                                 fetch_job,
    input logic                                 word_valid,
    input logic [                          5:0] word_index,
    input logic [              `BRQ_AXI_DW-1:0] word_data,
    input logic                                 fetch_done_valid,
    input logic                                 fetch_err_valid,
    input logic                                 chk_req_ready,
    input logic                                 chk_rsp_valid,
    input logic                                 chk_rsp_window_ok,
    input logic                                 chk_rsp_capture_ok,
    input logic [               `BRQ_NCODE-1:0] code_loaded,
    input logic                                 sgn_chk_rsp_valid,
    input logic                                 sgn_chk_ok
);

    localparam int NCTX = `BRQ_NCTX;
    localparam int CW = `BRQ_CTX_W;
    localparam int LW = `BRQ_CELL_W;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic                      chk_req_valid;
    logic [            CW-1:0] chk_req_ctx;
    logic [  `BRQ_EPOCH_W-1:0] chk_req_epoch;
    logic [`BRQ_WIN_LEN_W-1:0] chk_req_len;
    logic                      sgn_chk_valid;
    logic                      busy;
    logic                      val_valid;
    logic [            CW-1:0] val_ctx;
    logic                      val_job;
    logic                      val_ok;

    brq_sched_check #(
        .CD_BUILD(0)
    ) dut (
        .clk               (clk),
        .rst_n             (rst_n),
        .region_first      (region_first),
        .region_count      (region_count),
        .alloc_valid       (alloc_valid),
        .fetch_ctx         (fetch_ctx),
        .fetch_job         (fetch_job),
        .word_valid        (word_valid),
        .word_index        (word_index),
        .word_data         (word_data),
        .fetch_done_valid  (fetch_done_valid),
        .fetch_err_valid   (fetch_err_valid),
        .chk_req_valid     (chk_req_valid),
        .chk_req_ready     (chk_req_ready),
        .chk_req_ctx       (chk_req_ctx),
        .chk_req_epoch     (chk_req_epoch),
        .chk_req_len       (chk_req_len),
        .chk_rsp_valid     (chk_rsp_valid),
        .chk_rsp_window_ok (chk_rsp_window_ok),
        .chk_rsp_capture_ok(chk_rsp_capture_ok),
        .code_loaded       (code_loaded),
        .sgn_chk_valid     (sgn_chk_valid),
        .sgn_chk_code      (),
        .sgn_chk_epoch     (),
        .sgn_chk_len       (),
        .sgn_chk_rsp_valid (sgn_chk_rsp_valid),
        .sgn_chk_ok        (sgn_chk_ok),
        .busy              (busy),
        .val_valid         (val_valid),
        .val_ctx           (val_ctx),
        .val_job           (val_job),
        .val_ok            (val_ok),
        .val_cause         (),
        .val_codes         (),
        .val_nclog         (),
        .val_cd            (),
        .val_grid          (),
        .val_cell          (),
        .val_scans         ()
    );

    // DESCRIPTOR UNDER CHECK
    // From its allocation to its decision or fetch error. The harness decodes word 0 itself
    // and collects the cells of the words that the descriptor format makes cell words.
    logic open;
    logic fetching;
    logic head_seen;
    logic [CW-1:0] desc_ctx;
    logic desc_job;
    logic [5:0] last_index;
    logic [15:0] desc_epoch;
    logic [12:0] desc_ns;
    logic [5:0] desc_nsat;
    logic [5:0] desc_ncell;
    logic [31:0] cells;
    logic [2:0] since_end;  // cycles since the last fetch ended, up to 7
    logic [2:0] since_head;  // cycles since word 0, up to 7
    logic [1:0] since_alloc;  // up to 3

    wire [5:0] word_nsat = {1'b0, word_data[`BRQ_D0_NSAT]};
    wire [5:0] cell_start = 6'd2 + desc_nsat;
    wire [6:0] cell_end = 7'd2 + 7'(desc_nsat) + 7'(desc_ncell);
    wire           cell_word = word_valid && head_seen && word_index >= cell_start
        && 7'(word_index) < cell_end;
    wire [LW-1:0] word_cell = word_data[`BRQ_DC_CELL];

    // SPAN CHECK
    // Snap answers every request once. An answer certifies the descriptor only when its
    // request left after the allocation and names the descriptor's context, epoch and length.
    logic req_owed;
    logic req_fresh;
    logic [CW-1:0] req_ctx;
    logic [`BRQ_EPOCH_W-1:0] req_epoch;
    logic [`BRQ_WIN_LEN_W-1:0] req_len;
    logic certified;
    logic [1:0] req_age;  // cycles since the request was taken, up to 3
    logic [2:0] sign_owed;

    wire req_take = chk_req_valid && chk_req_ready;
    wire req_match = req_fresh && head_seen && req_ctx == desc_ctx && req_epoch == desc_epoch
        && 13'(req_len) == desc_ns;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            open        <= 1'b0;
            fetching    <= 1'b0;
            head_seen   <= 1'b0;
            desc_ctx    <= '0;
            desc_job    <= 1'b0;
            last_index  <= '0;
            desc_epoch  <= '0;
            desc_ns     <= '0;
            desc_nsat   <= '0;
            desc_ncell  <= '0;
            cells       <= '0;
            since_end   <= 3'd7;
            since_head  <= 3'd0;
            since_alloc <= 2'd0;
            req_owed    <= 1'b0;
            req_fresh   <= 1'b0;
            req_ctx     <= '0;
            req_epoch   <= '0;
            req_len     <= '0;
            req_age     <= '0;
            certified   <= 1'b0;
            sign_owed   <= '0;
        end else begin
            if (since_alloc != 2'd3) since_alloc <= since_alloc + 2'd1;
            if (alloc_valid) begin
                since_alloc <= 2'd1;
                open        <= 1'b1;
                fetching    <= 1'b1;
                head_seen   <= 1'b0;
                desc_ctx    <= fetch_ctx;
                desc_job    <= fetch_job;
                cells       <= '0;
                req_fresh   <= 1'b0;
                certified   <= 1'b0;
            end
            if (fetch_done_valid || fetch_err_valid) fetching <= 1'b0;
            if (fetch_done_valid || fetch_err_valid) since_end <= 3'd1;
            else if (since_end != 3'd7) since_end <= since_end + 3'd1;
            if (fetch_err_valid || val_valid) open <= 1'b0;

            // Words
            if (word_valid) last_index <= word_index;
            if (head_seen && since_head != 3'd7) since_head <= since_head + 3'd1;
            if (word_valid && word_index == 6'd0) begin
                since_head <= 3'd1;
                head_seen  <= 1'b1;
                desc_epoch <= word_data[`BRQ_D0_EPOCH];
                desc_ns    <= 13'(word_data[`BRQ_D0_NC]) * 13'(word_data[`BRQ_D0_SPAN]);
                desc_nsat  <= word_nsat;
                desc_ncell <= word_data[`BRQ_D0_NCELL];
            end
            if (cell_word) cells[word_cell] <= 1'b1;

            // Span check
            if (req_age != 2'd3) req_age <= req_age + 2'd1;
            if (req_take) begin
                req_age   <= 2'd1;
                req_owed  <= 1'b1;
                req_fresh <= open && !alloc_valid;
                req_ctx   <= chk_req_ctx;
                req_epoch <= chk_req_epoch;
                req_len   <= chk_req_len;
            end else if (alloc_valid) begin
                req_fresh <= 1'b0;
            end
            if (chk_rsp_valid) begin
                req_owed <= 1'b0;
                if (req_match && !alloc_valid) certified <= chk_rsp_window_ok && chk_rsp_capture_ok;
            end

            sign_owed <= sign_owed + 3'(sgn_chk_valid) - 3'(sgn_chk_rsp_valid);
        end
    end

    // NEIGHBOURS
    // Fetch starts a descriptor only while validation is idle and at least five cycles
    // after the fetch before it has ended. It sends word 0 first, at least three cycles
    // after the start, and every later word with a higher index. It ends the fetch once,
    // in a cycle without a word and at least five cycles after word 0, because the first
    // burst has four words and words 2 and 3 wait for the count check. Snap answers each
    // request once, at least three cycles after taking it, and code answers only the sign
    // checks it was sent.
    always_comb begin
        if (!rst_n) begin
            assume (!alloc_valid && !word_valid && !fetch_done_valid && !fetch_err_valid);
            assume (!chk_rsp_valid && !sgn_chk_rsp_valid);
        end else begin
            if (alloc_valid) assume (!busy && !fetching && !open && since_end >= 3'd5);
            if (word_valid) begin
                assume (fetching && !alloc_valid);
                assume (head_seen ? word_index > last_index : word_index == 6'd0 && since_alloc == 2'd3);
            end
            if (fetch_done_valid || fetch_err_valid) begin
                assume (fetching && !alloc_valid && !word_valid && head_seen && since_head >= 3'd5);
            end
            assume (!(fetch_done_valid && fetch_err_valid));
            if (chk_rsp_valid) assume (req_owed && req_age == 2'd3);
            if (sgn_chk_rsp_valid) assume (sign_owed != 3'd0);
        end
    end

    // Registers of a context cannot be written while it is busy, so the region of the
    // context under check is stable
    logic [`BRQ_NCTX*`BRQ_CELL_W-1:0] region_first_last;
    logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count_last;
    always_ff @(posedge clk) begin
        region_first_last <= region_first;
        region_count_last <= region_count;
    end
    always_comb begin
        if (rst_n && open) begin
            assume (region_first[desc_ctx*LW+:LW] == region_first_last[desc_ctx*LW+:LW]);
            assume (region_count[desc_ctx*(LW+1)+:LW+1] == region_count_last[desc_ctx*(LW+1)+:LW+1]);
        end
    end

    // REGION OF THE DESCRIPTOR'S CONTEXT
    logic [31:0] region;
    always_comb begin
        for (int k = 0; k < 32; k++) begin
            region[k] = 7'(k) >= 7'(region_first[desc_ctx*LW+:LW])
                && 7'(k) < 7'(region_first[desc_ctx*LW+:LW]) + 7'(region_count[desc_ctx*(LW+1)+:LW+1]);
        end
    end

    // PROPERTIES
    a_decision :
    assert property (@(posedge clk) !rst_n || !val_valid
        || open && !fetching && val_ctx == desc_ctx && val_job == desc_job);
    a_region :
    assert property (@(posedge clk) !rst_n || !(val_valid && val_ok) || (cells & ~region) == '0);
    a_window :
    assert property (@(posedge clk) !rst_n || !(val_valid && val_ok) || certified);

    // INVARIANTS
    // They tie the unit's state to the harness, so that the induction closes.
    wire chk_live = dut.chk_state_reg != 2'd0 && !dut.chk_stale_reg;
    a_open :
    assert property (@(posedge clk) !rst_n || dut.active_reg == open);
    a_owner :
    assert property (@(posedge clk) !rst_n || !open
        || dut.ctx_reg == desc_ctx && dut.job_reg == desc_job && dut.ended_reg == !fetching);
    a_head :
    assert property (@(posedge clk) !rst_n || !open || !head_seen
        || dut.nsat_reg == desc_nsat && dut.ncell_reg == desc_ncell && dut.epoch_reg == desc_epoch);
    a_head_wait :
    assert property (@(posedge clk) !rst_n || !open || head_seen
        || !dut.head_reg && !dut.ns_valid_reg && !dut.counted_reg && !dut.chk_need_reg);
    a_product :
    assert property (@(posedge clk) !rst_n || !open || !dut.ns_valid_reg || dut.ns_reg == desc_ns);
    a_cells :
    assert property (@(posedge clk) !rst_n || !open || (cells & ~region) == '0
        || dut.region_bad_reg);
    a_check_fields :
    assert property (@(posedge clk) !rst_n || !chk_live || !open
        || head_seen && dut.chk_ctx_reg == desc_ctx && dut.chk_epoch_reg == desc_epoch
        && 13'(dut.chk_len_reg) == desc_ns);
    a_check_wait :
    assert property (@(posedge clk) !rst_n || req_owed == (dut.chk_state_reg == 2'd2));
    a_check_request :
    assert property (@(posedge clk) !rst_n || !req_owed
        || req_ctx == dut.chk_ctx_reg && req_epoch == dut.chk_epoch_reg && req_len == dut.chk_len_reg
        && (dut.chk_stale_reg || req_fresh || !open));
    a_check_done :
    assert property (@(posedge clk) !rst_n || !open || !dut.chk_done_reg
        || !dut.window_ok_reg || !dut.capture_ok_reg || certified);
    a_count :
    assert property (@(posedge clk) !rst_n || !open
        || dut.chk_need_reg == dut.count_ok_reg && (dut.counted_reg || !dut.count_ok_reg)
        && (!dut.count_ok_reg || dut.ns_valid_reg && desc_ns <= 13'd128));
    a_check_need :
    assert property (@(posedge clk) !rst_n || !open || !dut.chk_need_reg
        || dut.chk_done_reg || dut.chk_state_reg == 2'd0 || dut.chk_stale_reg || chk_live);

endmodule

// Block tags and fold commands of a context name only cells read from its own descriptors
module brq_sched_grant_formal (
    input logic clk,
    input logic [`BRQ_NCTX*`BRQ_CELL_W-1:0] region_first,
    input logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count,
    input logic [`BRQ_AXI_DW-1:0] st_rdata,
    input logic [`BRQ_NCTX-1:0] gnt_active,
    input logic [`BRQ_NCTX-1:0] gnt_job,
    input logic [`BRQ_NCTX-1:0] kill_req,
    input logic [`BRQ_NCTX*`BRQ_NJOB-1:0] kill_mask,
    input logic [2*`BRQ_NCTX*`BRQ_EPOCH_W-1:0] job_epoch,
    input logic [2*`BRQ_NCTX*`BRQ_SPAN_W-1:0] job_span,
    input logic [2*`BRQ_NCTX*`BRQ_NC_W-1:0] job_nc,
    input logic [2*`BRQ_NCTX*6-1:0] job_ncell,
    input logic [2*`BRQ_NCTX*5-1:0] job_nsat,
    input logic [2*`BRQ_NCTX-1:0] job_sign,
    input logic [2*`BRQ_NCTX*`BRQ_JOB_W-1:0] job_num,
    input logic [2*`BRQ_NCTX*`BRQ_THR_W-1:0] job_thr,
    input logic [2*`BRQ_NCTX*4-1:0] job_nclog,
    input logic [`BRQ_NCTX*9-1:0] quota,
    input logic [`BRQ_NCTX-1:0] quota_members,
    input logic [`BRQ_NCTX-1:0] host_backlog,
    input logic [`BRQ_NENTRY-1:0] entry_valid,
    input logic [`BRQ_NENTRY-1:0] entry_fillable,
    input logic queue_space,
    input logic kill_block,
    input logic release_room,
    input logic release_empty,
    input logic [`BRQ_NCTX-1:0] scan_avail,
    input logic [`BRQ_NCTX-1:0] scan_wait,
    input logic [`BRQ_NCTX*3-1:0] scan_bits,
    input logic [`BRQ_RESBUF_W-1:0] res_space,
    input logic done_last,
    input logic [2:0] drop_last,
    input logic res_req_ready,
    input logic res_rsp_valid,
    input logic [`BRQ_ENTRY_W-1:0] res_rsp_entry,
    input logic fold_cmd_ready
);

    localparam int NCTX = `BRQ_NCTX;
    localparam int CW = `BRQ_CTX_W;
    localparam int LW = `BRQ_CELL_W;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic res_req_valid;
    logic [`BRQ_CTX_W-1:0] res_req_ctx;
    logic [`BRQ_JOB_W-1:0] res_req_job;
    logic [`BRQ_CODE_W-1:0] res_req_code;
    logic [`BRQ_RATE_W-1:0] res_req_rate;
    logic hold_kill_valid;
    logic hold_drop_valid;
    logic [`BRQ_ENTRY_W-1:0] hold_kill_entry;
    logic [`BRQ_ENTRY_W-1:0] hold_drop_entry;
    logic [2*`BRQ_NCTX-1:0] hold_slots;
    logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] hold_kill_jid;
    logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] hold_drop_jid;
    logic st_valid;
    logic [9:0] st_addr;
    logic push_valid;
    logic [`BRQ_TAG_W-1:0] push_tag;
    logic [`BRQ_CODE_W-1:0] push_code;
    logic [`BRQ_RATE_W-1:0] push_rate;
    logic fold_cmd_valid;
    logic [`BRQ_TAG_W-1:0] fold_cmd_tag;
    logic [`BRQ_EPOCH_W-1:0] fold_cmd_epoch;
    logic [`BRQ_SPAN_W-1:0] fold_cmd_span;
    logic [`BRQ_FCW_W-1:0] fold_cmd_fcw;
    logic fold_cmd_sign_en;
    logic [`BRQ_CODE_W-1:0] fold_cmd_code;
    logic fill_grant_valid;
    logic [`BRQ_ENTRY_W-1:0] fill_grant_entry;
    logic gnt_last_valid;
    logic [`BRQ_CTX_W+`BRQ_JOB_W-1:0] gnt_last_jid;
    logic scan_gnt_valid;
    logic [`BRQ_CTX_W-1:0] scan_gnt_ctx;
    logic kill_next;
    logic [`BRQ_CTX_W-1:0] kill_next_ctx;
    logic kill_valid;
    logic [`BRQ_CTX_W-1:0] kill_ctx;
    logic [`BRQ_NJOB-1:0] kill_jobs;

    brq_sched_grant dut (
        .clk(clk),
        .rst_n(rst_n),
        .gnt_active(gnt_active),
        .gnt_job(gnt_job),
        .kill_req(kill_req),
        .kill_mask(kill_mask),
        .job_epoch(job_epoch),
        .job_span(job_span),
        .job_nc(job_nc),
        .job_ncell(job_ncell),
        .job_nsat(job_nsat),
        .job_sign(job_sign),
        .job_num(job_num),
        .job_thr(job_thr),
        .job_nclog(job_nclog),
        .quota(quota),
        .quota_members(quota_members),
        .host_backlog(host_backlog),
        .entry_valid(entry_valid),
        .entry_fillable(entry_fillable),
        .queue_space(queue_space),
        .kill_block(kill_block),
        .release_room(release_room),
        .release_empty(release_empty),
        .scan_avail(scan_avail),
        .scan_wait(scan_wait),
        .scan_bits(scan_bits),
        .res_space(res_space),
        .done_last(done_last),
        .drop_last(drop_last),
        .res_req_ready(res_req_ready),
        .res_rsp_valid(res_rsp_valid),
        .res_rsp_entry(res_rsp_entry),
        .st_rdata(st_rdata),
        .fold_cmd_ready(fold_cmd_ready),
        .res_req_valid(res_req_valid),
        .res_req_ctx(res_req_ctx),
        .res_req_job(res_req_job),
        .res_req_code(res_req_code),
        .res_req_rate(res_req_rate),
        .hold_kill_valid(hold_kill_valid),
        .hold_drop_valid(hold_drop_valid),
        .hold_kill_entry(hold_kill_entry),
        .hold_drop_entry(hold_drop_entry),
        .hold_slots(hold_slots),
        .hold_kill_jid(hold_kill_jid),
        .hold_drop_jid(hold_drop_jid),
        .st_valid(st_valid),
        .st_addr(st_addr),
        .push_valid(push_valid),
        .push_tag(push_tag),
        .push_code(push_code),
        .push_rate(push_rate),
        .fold_cmd_valid(fold_cmd_valid),
        .fold_cmd_tag(fold_cmd_tag),
        .fold_cmd_epoch(fold_cmd_epoch),
        .fold_cmd_span(fold_cmd_span),
        .fold_cmd_fcw(fold_cmd_fcw),
        .fold_cmd_sign_en(fold_cmd_sign_en),
        .fold_cmd_code(fold_cmd_code),
        .fill_grant_valid(fill_grant_valid),
        .fill_grant_entry(fill_grant_entry),
        .gnt_last_valid(gnt_last_valid),
        .gnt_last_jid(gnt_last_jid),
        .scan_gnt_valid(scan_gnt_valid),
        .scan_gnt_ctx(scan_gnt_ctx),
        .kill_next(kill_next),
        .kill_next_ctx(kill_next_ctx),
        .kill_valid(kill_valid),
        .kill_ctx(kill_ctx),
        .kill_jobs(kill_jobs)
    );

    // REGIONS
    function automatic logic in_region(input logic [CW-1:0] ctx, input logic [LW-1:0] number);
        in_region = 7'(number) >= 7'(region_first[ctx*LW+:LW])
            && 7'(number) < 7'(region_first[ctx*LW+:LW]) + 7'(region_count[ctx*(LW+1)+:LW+1]);
    endfunction

    // DESCRIPTOR STORE
    // A store address is the context, the job slot and the word. The harness gives every
    // word of a context's own area a cell of its region, which stands for the cell words
    // that validation admits. The store answers a read in the cycle after its address.
    logic          read_last;
    logic [CW-1:0] read_ctx;
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            read_last <= 1'b0;
            read_ctx  <= '0;
        end else begin
            read_last <= st_valid;
            read_ctx  <= st_addr[7+:CW];
        end
    end

    // NEIGHBOURS
    // Registers of a context cannot be written while it holds jobs, so the regions are
    // taken as fixed for the whole run.
    logic [`BRQ_NCTX*`BRQ_CELL_W-1:0] region_first_last;
    logic [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] region_count_last;
    always_ff @(posedge clk) begin
        region_first_last <= region_first;
        region_count_last <= region_count;
    end

    always_comb begin
        if (!init) assume (region_first == region_first_last && region_count == region_count_last);
        if (read_last) assume (in_region(read_ctx, st_rdata[`BRQ_DC_CELL]));
    end

    // PROPERTIES
    wire [CW-1:0] push_ctx = push_tag[`BRQ_TAG_CTX];
    wire [CW-1:0] cmd_ctx = fold_cmd_tag[`BRQ_TAG_CTX];
    a_push_ctx :
    assert property (@(posedge clk) !rst_n || !push_valid || push_tag[`BRQ_TAG_CTX] < 3'(NCTX));
    a_push_cell :
    assert property (@(posedge clk) !rst_n || !push_valid
        || push_tag[`BRQ_TAG_KIND] != `BRQ_KIND_BLOCK || in_region(
        push_ctx, push_tag[`BRQ_TAG_CELL]
    ));
    a_fold_cell :
    assert property (@(posedge clk) !rst_n || !fold_cmd_valid || in_region(
        cmd_ctx, fold_cmd_tag[`BRQ_TAG_CELL]
    ));

    // INVARIANTS
    // They tie the cursors, the loader and the held command to the regions, so that the
    // induction closes. A cursor counts as loaded once the loader has filled it.
    localparam logic [3:0] G_ARB = 4'd2;
    localparam logic [3:0] G_PICK = 4'd3;
    localparam logic [3:0] L_IDLE = 4'd0;
    localparam logic [3:0] L_CELL = 4'd1;
    localparam logic [3:0] L_CELL_DATA = 4'd2;
    localparam logic [3:0] L_DONE = 4'd8;
    localparam logic [3:0] L_CELL_WAIT = 4'd11;

    logic [NCTX-1:0] loaded;
    always_ff @(posedge clk) begin
        if (!rst_n) loaded <= '0;
        else if (dut.l_state_reg == L_DONE) loaded[dut.l_ctx_reg] <= 1'b1;
    end

    wire [3:0] l_state = dut.l_state_reg;
    wire [CW-1:0] l_ctx = dut.l_ctx_reg;
    wire loader_has_cell = l_state != L_IDLE && l_state != L_CELL && l_state != L_CELL_WAIT
        && l_state != L_CELL_DATA;
    wire deciding = dut.g_state_reg == G_ARB || dut.g_state_reg == G_PICK;

    logic [NCTX-1:0] cursor_ok;
    logic [NCTX-1:0] live_ok;
    always_comb begin
        for (int c = 0; c < NCTX; c++) begin
            cursor_ok[c] = (!dut.cur_valid_reg[c] || loaded[c]) &&
                (!loaded[c] || in_region(CW'(c), dut.cur_cell_reg[c*5+:5]));
            live_ok[c] = !dut.live_reg[c] || dut.snap_scan_reg[c] || loaded[c];
        end
    end

    a_cursors :
    assert property (@(posedge clk) !rst_n || cursor_ok == '1);
    a_live :
    assert property (@(posedge clk) !rst_n || !deciding || live_ok == '1);
    a_winner :
    assert property (@(posedge clk) !rst_n || dut.g_state_reg != G_PICK
        || dut.live_reg[dut.win_reg]);
    a_arbiter_live :
    assert property (@(posedge clk) !rst_n || dut.g_state_reg != G_ARB
        || dut.arb_start || dut.u_arb.live_kept == dut.live_reg);
    wire  [5:0] stage_bits = {dut.u_arb.stages, dut.arb_start, dut.arb_done};
    logic [2:0] stage_count;
    always_comb begin
        stage_count = '0;
        for (int i = 0; i < 6; i++) stage_count = stage_count + 3'(stage_bits[i]);
    end
    a_arbiter_stages :
    assert property (@(posedge clk) !rst_n
        || (dut.g_state_reg == G_ARB) == (dut.u_arb.stages != '0 || dut.arb_start || dut.arb_done)
        && stage_count <= 3'd1);
    a_arbiter_winner :
    assert property (@(posedge clk) !rst_n || !dut.arb_done || dut.u_arb.live_kept[dut.arb_winner]);
    a_command :
    assert property (@(posedge clk) !rst_n || !dut.cmd_valid_reg || in_region(
        cmd_ctx, fold_cmd_tag[`BRQ_TAG_CELL]
    ));
    a_loader_read :
    assert property (@(posedge clk) !rst_n
        || (l_state != L_CELL_WAIT || st_valid && st_addr[7+:CW] == l_ctx)
        && (l_state != L_CELL_DATA || read_last && read_ctx == l_ctx));
    a_loader_cell :
    assert property (@(posedge clk) !rst_n || !loader_has_cell || in_region(l_ctx, dut.l_cell_reg));

    // COPIES OF THE IDLE STATES
    localparam logic [3:0] G_IDLE = 4'd0;
    localparam logic [3:0] G_KILL = 4'd9;
    wire [NCTX-1:0] l_busy_state = (l_state != L_IDLE) ? NCTX'(1) << l_ctx : '0;
    a_grant_idle_copy :
    assert property (@(posedge clk) !rst_n || dut.g_idle_reg == (dut.g_state_reg == G_IDLE));
    a_grant_kill_copy :
    assert property (@(posedge clk) !rst_n || dut.g_kill_reg == (dut.g_state_reg == G_KILL));
    a_loader_busy_copy :
    assert property (@(posedge clk) !rst_n || dut.l_busy_reg == l_busy_state);

endmodule

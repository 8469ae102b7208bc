// Slot grants: cell cursors, arbitration, fold commands, fill grants and kills
`include "brq_defs.vh"

module brq_sched_grant (
    input wire clk,
    input wire rst_n,

    // CONTEXT STATE
    input wire [               `BRQ_NCTX-1:0] gnt_active,
    input wire [               `BRQ_NCTX-1:0] gnt_job,
    input wire [               `BRQ_NCTX-1:0] kill_req,
    input wire [     `BRQ_NCTX*`BRQ_NJOB-1:0] kill_mask,
    input wire [2*`BRQ_NCTX*`BRQ_EPOCH_W-1:0] job_epoch,
    input wire [ 2*`BRQ_NCTX*`BRQ_SPAN_W-1:0] job_span,
    input wire [   2*`BRQ_NCTX*`BRQ_NC_W-1:0] job_nc,
    input wire [           2*`BRQ_NCTX*6-1:0] job_ncell,
    input wire [           2*`BRQ_NCTX*5-1:0] job_nsat,
    input wire [             2*`BRQ_NCTX-1:0] job_sign,
    input wire [  2*`BRQ_NCTX*`BRQ_JOB_W-1:0] job_num,
    input wire [  2*`BRQ_NCTX*`BRQ_THR_W-1:0] job_thr,
    input wire [           2*`BRQ_NCTX*4-1:0] job_nclog,

    // ARBITRATION INPUTS
    input wire [`BRQ_NCTX*9-1:0] quota,
    input wire [  `BRQ_NCTX-1:0] quota_members,
    input wire [  `BRQ_NCTX-1:0] host_backlog,
    input wire [`BRQ_NENTRY-1:0] entry_valid,
    input wire [`BRQ_NENTRY-1:0] entry_fillable,
    input wire                   queue_space,
    input wire                   kill_block,
    input wire                   release_room,
    input wire                   release_empty,

    // SCAN SLOTS
    input wire [  `BRQ_NCTX-1:0] scan_avail,
    input wire [  `BRQ_NCTX-1:0] scan_wait,
    input wire [`BRQ_NCTX*3-1:0] scan_bits,

    // RESULT BUFFERS
    input wire [`BRQ_RESBUF_W-1:0] res_space,
    input wire                     done_last,
    input wire [              2:0] drop_last,

    // SPECTRUM RESERVATION
    output wire                    res_req_valid,
    input  wire                    res_req_ready,
    output wire [  `BRQ_CTX_W-1:0] res_req_ctx,
    output wire [  `BRQ_JOB_W-1:0] res_req_job,
    output wire [ `BRQ_CODE_W-1:0] res_req_code,
    output wire [ `BRQ_RATE_W-1:0] res_req_rate,
    input  wire                    res_rsp_valid,
    input  wire [`BRQ_ENTRY_W-1:0] res_rsp_entry,
    output wire                    hold_kill_valid,
    output wire                    hold_drop_valid,
    output wire [`BRQ_ENTRY_W-1:0] hold_kill_entry,
    output wire [`BRQ_ENTRY_W-1:0] hold_drop_entry,
    output wire [ 2*`BRQ_NCTX-1:0] hold_slots,

    // Job of the satellite each hold release is for
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] hold_kill_jid,
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] hold_drop_jid,

    // DESCRIPTOR STORE
    output wire                   st_valid,
    output wire [            9:0] st_addr,
    // Cell and satellite words have bits that no field uses
    input  wire [`BRQ_AXI_DW-1:0] st_rdata,

    // LAUNCH QUEUE
    output reg                   push_valid,
    output reg [ `BRQ_TAG_W-1:0] push_tag,
    output reg [`BRQ_CODE_W-1:0] push_code,
    output reg [`BRQ_RATE_W-1:0] push_rate,

    // FOLD COMMAND
    output wire                    fold_cmd_valid,
    input  wire                    fold_cmd_ready,
    output wire [  `BRQ_TAG_W-1:0] fold_cmd_tag,
    output wire [`BRQ_EPOCH_W-1:0] fold_cmd_epoch,
    output wire [ `BRQ_SPAN_W-1:0] fold_cmd_span,
    output wire [  `BRQ_FCW_W-1:0] fold_cmd_fcw,
    output wire                    fold_cmd_sign_en,
    output wire [ `BRQ_CODE_W-1:0] fold_cmd_code,

    // EVENTS
    output reg                              fill_grant_valid,
    output reg  [         `BRQ_ENTRY_W-1:0] fill_grant_entry,
    output reg                              gnt_last_valid,
    output reg  [`BRQ_CTX_W+`BRQ_JOB_W-1:0] gnt_last_jid,
    output reg                              scan_gnt_valid,
    output reg  [           `BRQ_CTX_W-1:0] scan_gnt_ctx,
    output wire                             kill_next,
    output wire [           `BRQ_CTX_W-1:0] kill_next_ctx,
    output wire                             kill_valid,
    output wire [           `BRQ_CTX_W-1:0] kill_ctx,
    output wire [            `BRQ_NJOB-1:0] kill_jobs
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam JW = CW + 1;
    localparam EW = `BRQ_ENTRY_W;
    localparam NENTRY = `BRQ_NENTRY;
    localparam JBW = `BRQ_JOB_W;
    localparam NJOB = `BRQ_NJOB;
    localparam AW = 23;  // slide accumulator, modulo 2^23

    localparam [3:0] G_IDLE = 4'd0;
    localparam [3:0] G_SNAP = 4'd1;
    localparam [3:0] G_ARB = 4'd2;
    localparam [3:0] G_PICK = 4'd3;
    localparam [3:0] G_FSAT = 4'd4;
    localparam [3:0] G_FREAD = 4'd5;
    localparam [3:0] G_FDATA = 4'd6;
    localparam [3:0] G_UPD_LO = 4'd7;
    localparam [3:0] G_UPD_HI = 4'd8;
    localparam [3:0] G_KILL = 4'd9;
    localparam [3:0] G_FWAIT = 4'd10;

    localparam [3:0] L_IDLE = 4'd0;
    localparam [3:0] L_CELL = 4'd1;
    localparam [3:0] L_CELL_DATA = 4'd2;
    localparam [3:0] L_NEXT = 4'd3;
    localparam [3:0] L_NEXT_DATA = 4'd4;
    localparam [3:0] L_SAT = 4'd5;
    localparam [3:0] L_SAT_DATA = 4'd6;
    localparam [3:0] L_MUL = 4'd7;
    localparam [3:0] L_DONE = 4'd8;
    localparam [3:0] L_REQ = 4'd9;
    localparam [3:0] L_RSP = 4'd10;
    localparam [3:0] L_CELL_WAIT = 4'd11;
    localparam [3:0] L_NEXT_WAIT = 4'd12;
    localparam [3:0] L_SAT_WAIT = 4'd13;

    reg     [        3:0] g_state_reg;

    // CELL CURSORS
    reg     [   NCTX-1:0] cur_valid_reg;
    reg     [   NCTX-1:0] cur_own_reg;  // job bit the cursor belongs to
    reg     [ NCTX*5-1:0] cur_ord_reg;
    reg     [ NCTX*8-1:0] cur_blk_reg;
    reg     [ NCTX*5-1:0] cur_cell_reg;
    reg     [ NCTX*4-1:0] cur_sat_reg;
    reg     [ NCTX*5-1:0] cur_code_reg;
    reg     [NCTX*EW-1:0] cur_entry_reg;
    reg     [   NCTX-1:0] cur_dlo_reg;
    reg     [   NCTX-1:0] cur_dhi_reg;
    reg     [NCTX*32-1:0] cur_fcw_reg;
    reg     [NCTX*AW-1:0] cur_sd_reg;
    reg     [NCTX*AW-1:0] cur_acc_reg;
    reg     [NCTX*16-1:0] cur_epoch_reg;

    // RESULT BUFFERS
    // Last blocks granted and not yet done, each with a buffer promised. Dropped blocks that
    // were launched are reported done by ncacc, so only queue drops are taken off here.
    reg     [        4:0] last_out_reg;
    wire                  last_room = ({1'b0, res_space} > last_out_reg);

    // PER-CONTEXT JOB VIEW
    reg     [   NCTX-1:0] need_load;
    reg     [   NCTX-1:0] fill_avail;
    reg     [   NCTX-1:0] blk_avail;
    reg     [   NCTX-1:0] at_last;
    reg     [   NCTX-1:0] last_wait;
    reg     [     JW-1:0] view_jid;
    reg     [   NCTX-1:0] stale_own;
    reg     [ NENTRY-1:0] granting;
    reg     [ NENTRY-1:0] fillable;
    reg     [ NENTRY-1:0] readable;
    integer               c;
    always @(*) begin
        // The cache marks a fill granted one cycle after fill_grant_valid. In that cycle the
        // entry is taken as granted here, both for its blocks and against a second fill grant.
        granting                   = {NENTRY{1'b0}};
        granting[fill_grant_entry] = fill_grant_valid;
        fillable                   = entry_fillable & ~granting;

        // A held entry is pending, granted or valid, so one that is not fillable has had its
        // fill granted. Blocks on it queue behind that fill and read each bin at least one slot
        // after the fill wrote it, because reads and writes share a phase.
        readable                   = entry_valid | ~fillable;
        for (c = 0; c < NCTX; c = c + 1) begin
            stale_own[c] = gnt_active[c] & (cur_own_reg[c] != gnt_job[c]);
            need_load[c] = gnt_active[c] & ~stale_own[c] & ~cur_valid_reg[c];
            fill_avail[c] = gnt_active[c] & ~stale_own[c] & cur_valid_reg[c]
                & fillable[cur_entry_reg[c*EW+:EW]];
            view_jid = {c[CW-1:0], cur_own_reg[c]};
            at_last[c] = (cur_blk_reg[c*8+:8] == job_nc[view_jid*`BRQ_NC_W+:`BRQ_NC_W] - 8'd1)
                & ({1'b0, cur_ord_reg[c*5+:5]} == job_ncell[view_jid*6+:6] - 6'd1);
            blk_avail[c] = gnt_active[c] & ~stale_own[c] & cur_valid_reg[c]
                & readable[cur_entry_reg[c*EW+:EW]] & (~at_last[c] | last_room);
            last_wait[c] = gnt_active[c] & ~stale_own[c] & cur_valid_reg[c] & at_last[c]
                & ~last_room & ~fill_avail[c];
        end
    end

    // SATELLITE HOLDS
    // Each context holds the entry of its current satellite from the reservation until the
    // grant of that satellite's last block, which hands the reference on to the multiply.
    reg  [        NCTX-1:0] hold_valid_reg;
    reg  [     NCTX*EW-1:0] hold_entry_reg;

    // GRANT STATE
    reg  [        NCTX-1:0] snap_fill_reg;
    reg  [        NCTX-1:0] snap_scan_reg;
    reg  [          CW-1:0] win_reg;
    reg  [          EW-1:0] fill_entry_reg;
    reg  [             3:0] fill_sat_reg;
    reg                     upd_carry_reg;
    reg                     w_cfirst_reg;
    reg                     w_clast_reg;
    reg                     w_jlast_reg;
    reg  [          CW-1:0] kill_ctx_reg;
    reg  [        NJOB-1:0] kill_jobs_reg;
    reg                     arb_start;
    wire                    arb_done;
    wire [          CW-1:0] arb_winner;
    reg  [        NCTX-1:0] backlog_reg;
    reg  [        NCTX-1:0] live_reg;
    reg  [   NCTX*NJOB-1:0] gen_reg;  // kill generation per context and job number

    // FOLD COMMAND HOLD
    reg                     cmd_valid_reg;
    reg  [  `BRQ_TAG_W-1:0] cmd_tag_reg;
    reg  [`BRQ_EPOCH_W-1:0] cmd_epoch_reg;
    reg  [ `BRQ_SPAN_W-1:0] cmd_span_reg;
    reg  [  `BRQ_FCW_W-1:0] cmd_fcw_reg;
    reg                     cmd_sign_reg;
    reg  [ `BRQ_CODE_W-1:0] cmd_code_reg;

    // LOADER STATE
    reg  [             3:0] l_state_reg;
    reg  [          CW-1:0] l_ctx_reg;
    reg  [             2:0] l_step_reg;
    reg  [             4:0] l_span_reg;
    reg  [          AW-1:0] l_sd_reg;
    reg                     l_carry_reg;
    reg                     l_half_reg;
    reg  [             3:0] l_sat_reg;
    reg  [             4:0] l_cell_reg;
    reg  [          AW-1:0] l_addend_reg;  // drift times the span bit being added
    reg  [            31:0] l_fcw_reg;
    reg                     l_dhi_reg;
    reg  [             4:0] l_code_reg;
    reg  [ `BRQ_RATE_W-1:0] l_rate_reg;
    reg                     l_mul_done_reg;
    reg                     l_has_next_reg;

    // HAND-OVER TO THE NEXT JOB
    // A context's cursor and hold change jobs only between decisions and cell loads, so a
    // decision or load in flight works on one job throughout. The cursor also waits for the
    // old job's kill, because the kill drops every queued block of the context.

    // A held entry is dropped a cycle after its job left the grant pointer, which keeps the job
    // table off the release queue's input. Only the old job's kill can clear the hold in
    // between, so the hold is checked again at the drop.
    reg  [        NCTX-1:0] stale_hold_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            stale_hold_reg <= {NCTX{1'b0}};
        end else begin
            stale_hold_reg <= stale_own & hold_valid_reg;
        end
    end

    // The drop reads copies of both idle states, which are kept beside the state registers
    reg g_idle_reg;  // g_state_reg is G_IDLE
    reg [NCTX-1:0] l_busy_reg;  // context of the loader while it is not idle
    wire g_idle = g_idle_reg;
    reg [NCTX-1:0] unloaded;
    reg [CW-1:0] drop_pick;
    reg drop_any;
    always @(*) begin
        drop_pick = {CW{1'b0}};
        drop_any  = 1'b0;
        for (c = NCTX - 1; c >= 0; c = c - 1) begin
            unloaded[c] = ~l_busy_reg[c];
            if (stale_hold_reg[c] && hold_valid_reg[c] && unloaded[c]) begin
                drop_pick = c[CW-1:0];
                drop_any  = 1'b1;
            end
        end
    end

    wire drop_go = drop_any & release_room & g_idle;

    reg [NCTX-1:0] hand_over;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            hand_over[c] = stale_own[c] & g_idle & unloaded[c] & ~kill_req[c]
                & (~hold_valid_reg[c] | (drop_go & (drop_pick == c[CW-1:0])));
        end
    end

    // CANDIDATE PICKS
    reg [CW-1:0] load_pick;
    reg          load_any;
    reg [CW-1:0] kill_pick;
    always @(*) begin
        load_pick = {CW{1'b0}};
        load_any  = 1'b0;
        kill_pick = {CW{1'b0}};
        for (c = NCTX - 1; c >= 0; c = c - 1) begin
            if (need_load[c]) begin
                load_pick = c[CW-1:0];
                load_any  = 1'b1;
            end
            if (kill_req[c]) begin
                kill_pick = c[CW-1:0];
            end
        end
    end

    // JOB OF EACH CURSOR
    // Each context looks up its own job first, so the winner and the kill pick only select
    // among eight results.
    reg [NCTX*JBW-1:0] own_num;
    reg [NCTX-1:0] own_gen;
    reg [NCTX-1:0] own_killed;
    reg [NCTX-1:0] own_hold_killed;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            own_num[c*JBW+:JBW] = job_num[{c[CW-1:0], cur_own_reg[c]}*JBW+:JBW];
            own_gen[c] = gen_reg[{c[CW-1:0], own_num[c*JBW+:JBW]}];
            own_killed[c] = kill_mask[{c[CW-1:0], own_num[c*JBW+:JBW]}];
            own_hold_killed[c] = own_killed[c] & hold_valid_reg[c]
                & ~(drop_go & (drop_pick == c[CW-1:0]));
        end
    end

    // TAG FIELDS OF EACH CURSOR
    reg [NCTX-1:0] own_sat_last;
    reg [NCTX*4-1:0] own_nclog;
    reg [NCTX*`BRQ_THR_W-1:0] own_thr;
    reg [JW-1:0] tag_jid;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            tag_jid = {c[CW-1:0], cur_own_reg[c]};
            own_sat_last[c] = ({1'b0, cur_sat_reg[c*4+:4]} == job_nsat[tag_jid*5+:5] - 5'd1);
            own_nclog[c*4+:4] = job_nclog[tag_jid*4+:4];
            own_thr[c*`BRQ_THR_W+:`BRQ_THR_W] = job_thr[tag_jid*`BRQ_THR_W+:`BRQ_THR_W];
        end
    end

    // WINNER VIEW
    // Fields that need the job table, and the kind of slot, are taken from the arbiter's
    // answer a cycle ahead of the pick. Cursors, generations and jobs hold still during a
    // decision and its fill. These registers have no reset because they are read only in the
    // pick and the fill that follow a load.
    reg [JBW-1:0] w_num_reg;
    reg w_gen_reg;
    reg w_jfirst_reg;
    reg w_sat_last_reg;
    reg [3:0] w_nclog_reg;
    reg [`BRQ_THR_W-1:0] w_thr_reg;
    reg pick_fill_reg;  // snap_fill_reg of the winner
    reg pick_scan_reg;  // snap_scan_reg of the winner
    wire [JW-1:0] w_jid = {win_reg, cur_own_reg[win_reg]};
    wire [JBW-1:0] w_num = w_num_reg;
    wire w_gen = w_gen_reg;
    wire [4:0] w_ord = cur_ord_reg[win_reg*5+:5];
    wire [7:0] w_blk = cur_blk_reg[win_reg*8+:8];
    wire [3:0] w_sat = cur_sat_reg[win_reg*4+:4];
    wire [`BRQ_SPAN_W-1:0] w_span = job_span[w_jid*`BRQ_SPAN_W+:`BRQ_SPAN_W];
    wire [AW-1:0] w_acc = cur_acc_reg[win_reg*AW+:AW];
    wire [AW-1:0] w_sd = cur_sd_reg[win_reg*AW+:AW];
    wire w_cfirst = w_cfirst_reg;
    wire w_clast = w_clast_reg;
    wire w_jlast = w_jlast_reg;

    // POSITION OF THE WINNER
    // The cell and job ends are compared from the arbiter's answer, a cycle ahead of the pick
    wire [JW-1:0] arb_jid = {arb_winner, cur_own_reg[arb_winner]};
    wire [7:0] arb_blk = cur_blk_reg[arb_winner*8+:8];
    wire arb_clast = (arb_blk == job_nc[arb_jid*`BRQ_NC_W+:`BRQ_NC_W] - 8'd1);
    wire arb_jlast = arb_clast & ({1'b0, cur_ord_reg[arb_winner*5+:5]} == job_ncell[arb_jid*6+:6] - 6'd1);
    wire w_dhi = cur_dhi_reg[win_reg];

    always @(posedge clk) begin
        if (g_state_reg == G_ARB && arb_done) begin
            w_jfirst_reg   <= (arb_blk == 8'd0) & (cur_ord_reg[arb_winner*5+:5] == 5'd0);
            w_num_reg      <= own_num[arb_winner*JBW+:JBW];
            w_gen_reg      <= own_gen[arb_winner];
            w_sat_last_reg <= own_sat_last[arb_winner];
            w_nclog_reg    <= own_nclog[arb_winner*4+:4];
            w_thr_reg      <= own_thr[arb_winner*`BRQ_THR_W+:`BRQ_THR_W];
            pick_fill_reg  <= snap_fill_reg[arb_winner];
            pick_scan_reg  <= snap_scan_reg[arb_winner];
        end
    end

    // JOB OF THE WINNER STILL LIVE
    // The winner's job is checked a cycle before the pick and before the fill grant, which
    // keeps the job table off the pick path. The check follows the winner that win_reg will
    // hold, so the slot kind and the grant enables start from one register. A pick in the
    // first cycle of a failure still names the cursor's own job and entry, and the kill drops
    // that block with its reference.
    wire [NCTX-1:0] own_live = (gnt_active & ~stale_own) | scan_avail;
    wire [CW-1:0] live_ctx = (g_state_reg == G_ARB && arb_done) ? arb_winner : win_reg;
    reg win_live_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            win_live_reg <= 1'b0;
        end else begin
            win_live_reg <= own_live[live_ctx];
        end
    end

    // BLOCK TAG
    reg [`BRQ_TAG_W-1:0] block_tag;
    always @(*) begin
        block_tag                   = {`BRQ_TAG_W{1'b0}};
        block_tag[`BRQ_TAG_KIND]    = `BRQ_KIND_BLOCK;
        block_tag[`BRQ_TAG_CTX]     = win_reg;
        block_tag[`BRQ_TAG_JOB]     = w_num;
        block_tag[`BRQ_TAG_CELL]    = cur_cell_reg[win_reg*5+:5];
        block_tag[`BRQ_TAG_ORD]     = w_ord;
        block_tag[`BRQ_TAG_SAT]     = w_sat;
        block_tag[`BRQ_TAG_CFIRST]  = w_cfirst;
        block_tag[`BRQ_TAG_CLAST]   = w_clast;
        block_tag[`BRQ_TAG_JFIRST]  = w_jfirst_reg;
        block_tag[`BRQ_TAG_JLAST]   = w_jlast;
        block_tag[`BRQ_TAG_DLO]     = cur_dlo_reg[win_reg];
        block_tag[`BRQ_TAG_DHI]     = cur_dhi_reg[win_reg];
        block_tag[`BRQ_TAG_ENTRY]   = cur_entry_reg[win_reg*EW+:EW];
        block_tag[`BRQ_TAG_SLIDE]   = w_acc[AW-1:12];
        block_tag[`BRQ_TAG_NCLOG]   = w_nclog_reg;
        block_tag[`BRQ_TAG_THR]     = w_thr_reg;
        block_tag[`BRQ_TAG_SATLAST] = w_sat_last_reg;
        block_tag[`BRQ_TAG_GEN]     = w_gen;
    end

    reg [`BRQ_TAG_W-1:0] scan_tag;
    always @(*) begin
        scan_tag                  = {`BRQ_TAG_W{1'b0}};
        scan_tag[`BRQ_TAG_KIND]   = `BRQ_KIND_SCAN;
        scan_tag[`BRQ_TAG_CTX]    = win_reg;
        scan_tag[`BRQ_TAG_JOB]    = w_num;
        scan_tag[`BRQ_TAG_GEN]    = w_gen;
        scan_tag[`BRQ_TAG_SFIRST] = scan_bits[3*win_reg];
        scan_tag[`BRQ_TAG_SLAST]  = scan_bits[3*win_reg+1];
        scan_tag[`BRQ_TAG_SSTATE] = scan_bits[3*win_reg+2];
    end

    reg [`BRQ_TAG_W-1:0] fill_tag;
    always @(*) begin
        fill_tag                 = {`BRQ_TAG_W{1'b0}};
        fill_tag[`BRQ_TAG_KIND]  = `BRQ_KIND_FILL;
        fill_tag[`BRQ_TAG_CTX]   = win_reg;
        fill_tag[`BRQ_TAG_JOB]   = w_num;
        fill_tag[`BRQ_TAG_ENTRY] = fill_entry_reg;
        fill_tag[`BRQ_TAG_GEN]   = w_gen;
    end

    // GRANT SEQUENCE
    wire loader_idle = (l_state_reg == L_IDLE) & ~load_any;
    wire can_decide = queue_space & ~cmd_valid_reg & loader_idle & ~|stale_own;
    // A kill waits while the loader may be reserving, so no answer arrives for a killed job
    wire l_reserving = (l_state_reg == L_SAT_DATA) | (l_state_reg == L_REQ) | (l_state_reg == L_RSP);
    wire kill_go = (g_state_reg == G_IDLE) & (|kill_req) & ~kill_block & release_room
        & ~l_reserving;
    wire w_kill_cursor = (g_state_reg == G_KILL);
    wire snap_any = |((fill_avail | blk_avail | scan_avail) & quota_members);

    // Slide step operands are taken out of the cursor array first to keep the mux off the adder
    reg [AW-1:0] upd_acc_reg;
    reg [AW-1:0] upd_sd_reg;
    reg [15:0] upd_epoch_reg;
    reg [`BRQ_SPAN_W-1:0] upd_span_reg;
    wire [11:0] upd_lo = {1'b0, upd_acc_reg[10:0]} + {1'b0, upd_sd_reg[10:0]};
    wire [11:0] upd_hi = upd_acc_reg[AW-1:11] + upd_sd_reg[AW-1:11] + {11'd0, upd_carry_reg};

    wire pick_live = win_live_reg;
    wire pick_block = (g_state_reg == G_PICK) & pick_live & ~pick_fill_reg & ~pick_scan_reg;
    wire grant_last = pick_block & w_jlast;
    wire [1:0] drop_count = {1'b0, drop_last[0]} + {1'b0, drop_last[1]} + {1'b0, drop_last[2]};
    wire [4:0] last_less = {3'd0, drop_count} + {4'd0, done_last};

    always @(posedge clk) begin
        if (!rst_n) begin
            last_out_reg <= 5'd0;
        end else begin
            last_out_reg <= last_out_reg + {4'd0, grant_last} - last_less;
        end
    end

    // CURSOR JOB OF THE KILL
    // The cursor's job number, its bit of the mask and its hold are taken in the cycle the kill
    // is chosen, which keeps the job table off the release queue's input in the kill cycle.
    // The cursor cannot change jobs in between, because a hand-over waits until the kill
    // request is gone. No reservation is answered in that cycle, and a drop of the hold is
    // allowed for. These three load every cycle and are read only in G_KILL, off kill_go.
    reg [JBW-1:0] kill_num_reg;
    reg kill_cursor_reg;
    reg kill_hold_reg;
    reg g_kill_reg;  // g_state_reg is G_KILL, without the fan-out of kill_valid
    always @(posedge clk) begin
        if (!rst_n) begin
            kill_num_reg    <= {JBW{1'b0}};
            kill_cursor_reg <= 1'b0;
            kill_hold_reg   <= 1'b0;
            g_kill_reg      <= 1'b0;
        end else begin
            g_kill_reg      <= kill_go;
            kill_num_reg    <= own_num[kill_pick*JBW+:JBW];
            kill_cursor_reg <= own_killed[kill_pick];
            kill_hold_reg   <= own_hold_killed[kill_pick];
        end
    end

    // KILL GENERATIONS
    // Grants and kills share one state machine, so no tag is built in the cycle of a kill.
    always @(posedge clk) begin
        if (!rst_n) begin
            gen_reg <= {NCTX * NJOB{1'b0}};
        end else if (kill_valid) begin
            gen_reg[kill_ctx_reg*NJOB+:NJOB] <= gen_reg[kill_ctx_reg*NJOB+:NJOB] ^ kill_jobs_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            upd_acc_reg   <= {AW{1'b0}};
            upd_sd_reg    <= {AW{1'b0}};
            upd_epoch_reg <= 16'd0;
            upd_span_reg  <= {`BRQ_SPAN_W{1'b0}};
        end else if (g_state_reg == G_PICK) begin
            upd_acc_reg   <= w_acc;
            upd_sd_reg    <= w_sd;
            upd_epoch_reg <= cur_epoch_reg[win_reg*16+:16];
            upd_span_reg  <= w_span;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            g_state_reg      <= G_IDLE;
            snap_fill_reg    <= {NCTX{1'b0}};
            snap_scan_reg    <= {NCTX{1'b0}};
            scan_gnt_valid   <= 1'b0;
            scan_gnt_ctx     <= {CW{1'b0}};
            backlog_reg      <= {NCTX{1'b0}};
            live_reg         <= {NCTX{1'b0}};
            win_reg          <= {CW{1'b0}};
            fill_entry_reg   <= {EW{1'b0}};
            fill_sat_reg     <= 4'd0;
            upd_carry_reg    <= 1'b0;
            w_cfirst_reg     <= 1'b0;
            w_clast_reg      <= 1'b0;
            w_jlast_reg      <= 1'b0;
            kill_ctx_reg     <= {CW{1'b0}};
            kill_jobs_reg    <= {NJOB{1'b0}};
            arb_start        <= 1'b0;
            push_valid       <= 1'b0;
            push_tag         <= {`BRQ_TAG_W{1'b0}};
            push_code        <= {`BRQ_CODE_W{1'b0}};
            push_rate        <= {`BRQ_RATE_W{1'b0}};
            fill_grant_valid <= 1'b0;
            fill_grant_entry <= {EW{1'b0}};
            gnt_last_valid   <= 1'b0;
            gnt_last_jid     <= {(CW + JBW) {1'b0}};
            cmd_valid_reg    <= 1'b0;
            cmd_tag_reg      <= {`BRQ_TAG_W{1'b0}};
            cmd_epoch_reg    <= {`BRQ_EPOCH_W{1'b0}};
            cmd_span_reg     <= {`BRQ_SPAN_W{1'b0}};
            cmd_fcw_reg      <= {`BRQ_FCW_W{1'b0}};
            cmd_sign_reg     <= 1'b0;
            cmd_code_reg     <= {`BRQ_CODE_W{1'b0}};
        end else begin
            arb_start        <= 1'b0;
            push_valid       <= 1'b0;
            fill_grant_valid <= 1'b0;
            gnt_last_valid   <= 1'b0;
            scan_gnt_valid   <= 1'b0;

            if (fold_cmd_valid && fold_cmd_ready) begin
                cmd_valid_reg <= 1'b0;
            end
            // A command still offered to fold is withdrawn with the kill of its context
            if (kill_valid && cmd_valid_reg && cmd_tag_reg[`BRQ_TAG_CTX] == kill_ctx) begin
                cmd_valid_reg <= 1'b0;
            end

            case (g_state_reg)
                G_IDLE: begin
                    if (kill_go) begin
                        kill_ctx_reg  <= kill_pick;
                        kill_jobs_reg <= kill_mask[kill_pick*NJOB+:NJOB];
                        g_state_reg   <= G_KILL;
                    end else if (can_decide) begin
                        g_state_reg <= G_SNAP;
                    end
                end

                G_SNAP: begin
                    // A CD job waiting for its geometry takes its context out of the backlog
                    backlog_reg <= (host_backlog | fill_avail | blk_avail | scan_avail)
                        & ~last_wait & ~scan_wait & quota_members;
                    live_reg <= (fill_avail | blk_avail | scan_avail) & quota_members;
                    snap_fill_reg <= fill_avail;
                    snap_scan_reg <= scan_avail;
                    if (snap_any) begin
                        arb_start   <= 1'b1;
                        g_state_reg <= G_ARB;
                    end else begin
                        g_state_reg <= G_IDLE;
                    end
                end

                G_ARB: begin
                    if (arb_done) begin
                        win_reg      <= arb_winner;
                        w_cfirst_reg <= (arb_blk == 8'd0);
                        w_clast_reg  <= arb_clast;
                        w_jlast_reg  <= arb_jlast;
                        g_state_reg  <= G_PICK;
                    end
                end

                // A job that ended during the decision gets no slot
                G_PICK: begin
                    if (!pick_live) begin
                        g_state_reg <= G_IDLE;
                    end else if (pick_fill_reg) begin
                        fill_entry_reg <= cur_entry_reg[win_reg*EW+:EW];
                        g_state_reg    <= G_FSAT;
                    end else if (pick_scan_reg) begin
                        push_valid     <= 1'b1;
                        push_tag       <= scan_tag;
                        push_code      <= {`BRQ_CODE_W{1'b0}};
                        push_rate      <= {`BRQ_RATE_W{1'b0}};
                        scan_gnt_valid <= 1'b1;
                        scan_gnt_ctx   <= win_reg;
                        g_state_reg    <= G_IDLE;
                    end else begin
                        push_valid    <= 1'b1;
                        push_tag      <= block_tag;
                        push_code     <= cur_code_reg[win_reg*5+:5];
                        push_rate     <= {`BRQ_RATE_W{1'b0}};
                        cmd_valid_reg <= 1'b1;
                        cmd_tag_reg   <= block_tag;
                        cmd_epoch_reg <= cur_epoch_reg[win_reg*16+:16];
                        cmd_span_reg  <= w_span;
                        cmd_fcw_reg   <= cur_fcw_reg[win_reg*32+:32];
                        cmd_sign_reg  <= job_sign[w_jid];
                        cmd_code_reg  <= cur_code_reg[win_reg*5+:5];
                        if (w_jlast) begin
                            gnt_last_valid <= 1'b1;
                            gnt_last_jid   <= {win_reg, w_num};
                        end
                        // After the last block the pointer needs two cycles to move on
                        g_state_reg <= (w_clast && !w_jlast) ? G_IDLE : G_UPD_LO;
                    end
                end

                G_FSAT: begin
                    fill_sat_reg <= w_sat;
                    g_state_reg  <= G_FREAD;
                end

                G_FREAD: begin
                    if (l_state_reg == L_IDLE) begin
                        g_state_reg <= G_FWAIT;
                    end
                end

                G_FWAIT: begin
                    g_state_reg <= G_FDATA;
                end

                G_FDATA: begin
                    if (pick_live) begin
                        push_valid       <= 1'b1;
                        push_tag         <= fill_tag;
                        push_code        <= st_rdata[`BRQ_DS_CODE];
                        push_rate        <= st_rdata[`BRQ_DS_RATE];
                        fill_grant_valid <= 1'b1;
                        fill_grant_entry <= fill_entry_reg;
                    end
                    g_state_reg <= G_IDLE;
                end

                // Slide accumulator step split at bit 11 with a registered carry
                G_UPD_LO: begin
                    upd_carry_reg <= upd_lo[11];
                    g_state_reg   <= G_UPD_HI;
                end

                G_UPD_HI: begin
                    g_state_reg <= G_IDLE;
                end

                default: begin
                    g_state_reg <= G_IDLE;
                end
            endcase
        end
    end

    // IDLE COPY OF THE GRANT STATE
    reg g_idle_next;
    always @(*) begin
        case (g_state_reg)
            G_IDLE: g_idle_next = ~kill_go & ~can_decide;
            G_SNAP: g_idle_next = ~snap_any;
            G_PICK: begin
                g_idle_next = ~pick_live | (~pick_fill_reg & (pick_scan_reg | (w_clast & ~w_jlast)));
            end
            G_ARB, G_FSAT, G_FREAD, G_FWAIT, G_UPD_LO: g_idle_next = 1'b0;
            default: g_idle_next = 1'b1;
        endcase
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            g_idle_reg <= 1'b1;
        end else begin
            g_idle_reg <= g_idle_next;
        end
    end

    // CURSOR UPDATE
    // The next-cell compare and the start epoch are formed for every cursor from its own job
    // and then selected by the loader's context, so the job select sits off the loader path.
    wire [JW-1:0] l_jid = {l_ctx_reg, cur_own_reg[l_ctx_reg]};
    wire [4:0] l_ord = cur_ord_reg[l_ctx_reg*5+:5];
    reg [NCTX-1:0] own_has_next;
    reg [NCTX*16-1:0] own_epoch;
    reg [JW-1:0] own_jid;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            own_jid = {c[CW-1:0], cur_own_reg[c]};
            own_has_next[c] = {1'b0, cur_ord_reg[c*5+:5]} + 6'd1 < job_ncell[own_jid*6+:6];
            own_epoch[c*16+:16] = job_epoch[own_jid*16+:16];
        end
    end

    wire l_has_next = own_has_next[l_ctx_reg];

    // CELL WORD OF EACH CURSOR
    // The words load every cycle, without reset, and the loader reads them a cycle later. A load
    // starts only in a cycle in which its cursor cannot change, and the cursor and its job
    // hold still for the rest of the load.
    reg [NCTX*6-1:0] own_cell_word;
    reg [JW-1:0] word_jid;
    always @(*) begin
        for (c = 0; c < NCTX; c = c + 1) begin
            word_jid = {c[CW-1:0], cur_own_reg[c]};
            own_cell_word[c*6+:6] = {1'b0, job_nsat[word_jid*5+:5]} + {1'b0, cur_ord_reg[c*5+:5]};
        end
    end

    reg [NCTX*6-1:0] cell_word_reg;
    reg [5:0] next_word_reg;  // the loader's cell word plus one
    wire [5:0] l_cell_word = cell_word_reg[l_ctx_reg*6+:6];
    always @(posedge clk) begin
        cell_word_reg <= own_cell_word;
        next_word_reg <= l_cell_word + 6'd1;
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            cur_valid_reg <= {NCTX{1'b0}};
            cur_own_reg   <= {NCTX{1'b0}};
            cur_ord_reg   <= {NCTX * 5{1'b0}};
            cur_blk_reg   <= {NCTX * 8{1'b0}};
            cur_cell_reg  <= {NCTX * 5{1'b0}};
            cur_sat_reg   <= {NCTX * 4{1'b0}};
            cur_code_reg  <= {NCTX * 5{1'b0}};
            cur_entry_reg <= {NCTX * EW{1'b0}};
            cur_dlo_reg   <= {NCTX{1'b0}};
            cur_dhi_reg   <= {NCTX{1'b0}};
            cur_fcw_reg   <= {NCTX * 32{1'b0}};
            cur_sd_reg    <= {NCTX * AW{1'b0}};
            cur_acc_reg   <= {NCTX * AW{1'b0}};
            cur_epoch_reg <= {NCTX * 16{1'b0}};
        end else begin
            // New job at the grant pointer
            for (c = 0; c < NCTX; c = c + 1) begin
                if (hand_over[c]) begin
                    cur_own_reg[c]      <= gnt_job[c];
                    cur_valid_reg[c]    <= 1'b0;
                    cur_ord_reg[c*5+:5] <= 5'd0;
                end
            end

            // BLOCK GRANT
            if (pick_block) begin
                if (w_clast) begin
                    cur_valid_reg[win_reg]    <= 1'b0;
                    cur_ord_reg[win_reg*5+:5] <= w_jlast ? 5'd0 : w_ord + 5'd1;
                end else begin
                    cur_blk_reg[win_reg*8+:8] <= w_blk + 8'd1;
                end
            end

            // The epoch steps after the pick, like the slide. After a cell's last block the
            // cursor is reloaded before its next grant, so the step does no harm there.
            if (g_state_reg == G_UPD_LO) begin
                cur_acc_reg[win_reg*AW+:11]   <= upd_lo[10:0];
                cur_epoch_reg[win_reg*16+:16] <= upd_epoch_reg + {11'd0, upd_span_reg};
            end
            if (g_state_reg == G_UPD_HI) begin
                cur_acc_reg[win_reg*AW+11+:12] <= upd_hi;
            end

            // LOADED CELL
            if (l_state_reg == L_DONE) begin
                cur_valid_reg[l_ctx_reg] <= 1'b1;
                cur_blk_reg[l_ctx_reg*8+:8] <= 8'd0;
                cur_cell_reg[l_ctx_reg*5+:5] <= l_cell_reg;
                cur_sat_reg[l_ctx_reg*4+:4] <= l_sat_reg;
                cur_code_reg[l_ctx_reg*5+:5] <= l_code_reg;
                cur_entry_reg[l_ctx_reg*EW+:EW] <= hold_entry_reg[l_ctx_reg*EW+:EW];
                cur_dlo_reg[l_ctx_reg]            <= (l_ord == 5'd0) | (l_sat_reg != cur_sat_reg[l_ctx_reg*4+:4]);
                cur_dhi_reg[l_ctx_reg] <= l_dhi_reg;
                cur_fcw_reg[l_ctx_reg*32+:32] <= l_fcw_reg;
                cur_sd_reg[l_ctx_reg*AW+:AW] <= l_sd_reg;
                cur_acc_reg[l_ctx_reg*AW+:AW] <= 23'd2048;
                for (c = 0; c < NCTX; c = c + 1) begin
                    if (l_ctx_reg == c[CW-1:0]) begin
                        cur_epoch_reg[c*16+:16] <= own_epoch[c*16+:16];
                    end
                end
            end

            // KILLED JOB
            if (w_kill_cursor && kill_cursor_reg) begin
                cur_valid_reg[kill_ctx_reg]    <= 1'b0;
                cur_ord_reg[kill_ctx_reg*5+:5] <= 5'd0;
            end
        end
    end

    // CELL LOADER
    // S D is built by shift and add over the five span bits, each add split at bit 11.
    wire [15:0] l_drift = st_rdata[`BRQ_DC_DRIFT];
    wire [11:0] l_sum_lo = {1'b0, l_sd_reg[10:0]} + {1'b0, l_addend_reg[10:0]};
    wire [11:0] l_sum_hi = l_sd_reg[AW-1:11] + l_addend_reg[AW-1:11] + {11'd0, l_carry_reg};
    wire [ 7:0] l_span_bits = {3'd0, l_span_reg};
    wire        l_abort = w_kill_cursor & (kill_ctx_reg == l_ctx_reg);
    wire        l_start = load_any & (g_state_reg == G_IDLE) & ~kill_go;

    always @(posedge clk) begin
        if (!rst_n) begin
            l_state_reg    <= L_IDLE;
            l_ctx_reg      <= {CW{1'b0}};
            l_step_reg     <= 3'd0;
            l_span_reg     <= 5'd0;
            l_sd_reg       <= {AW{1'b0}};
            l_carry_reg    <= 1'b0;
            l_half_reg     <= 1'b0;
            l_sat_reg      <= 4'd0;
            l_cell_reg     <= 5'd0;
            l_addend_reg   <= {AW{1'b0}};
            l_fcw_reg      <= 32'd0;
            l_dhi_reg      <= 1'b0;
            l_code_reg     <= 5'd0;
            l_rate_reg     <= {`BRQ_RATE_W{1'b0}};
            l_mul_done_reg <= 1'b0;
        end else begin
            case (l_state_reg)
                L_IDLE: begin
                    if (l_start) begin
                        l_ctx_reg   <= load_pick;
                        l_state_reg <= L_CELL;
                    end
                end
                L_CELL:      l_state_reg <= L_CELL_WAIT;
                L_CELL_WAIT: l_state_reg <= L_CELL_DATA;
                L_CELL_DATA: begin
                    l_sat_reg      <= st_rdata[`BRQ_DC_SAT];
                    l_cell_reg     <= st_rdata[`BRQ_DC_CELL];
                    l_addend_reg   <= {{(AW - 16) {l_drift[15]}}, l_drift};
                    l_fcw_reg      <= st_rdata[`BRQ_DC_FCW];
                    l_dhi_reg      <= 1'b1;
                    l_span_reg     <= job_span[l_jid*`BRQ_SPAN_W+:`BRQ_SPAN_W];
                    l_sd_reg       <= {AW{1'b0}};
                    l_step_reg     <= 3'd0;
                    l_half_reg     <= 1'b0;
                    l_mul_done_reg <= 1'b0;
                    l_state_reg    <= l_has_next_reg ? L_NEXT : L_SAT;
                end
                L_NEXT:      l_state_reg <= L_NEXT_WAIT;
                L_NEXT_WAIT: l_state_reg <= L_NEXT_DATA;
                L_NEXT_DATA: begin
                    l_dhi_reg   <= (st_rdata[`BRQ_DC_SAT] != l_sat_reg);
                    l_state_reg <= L_SAT;
                end
                L_SAT:       l_state_reg <= L_SAT_WAIT;
                L_SAT_WAIT:  l_state_reg <= L_SAT_DATA;
                L_SAT_DATA: begin
                    l_code_reg <= st_rdata[`BRQ_DS_CODE];
                    l_rate_reg <= st_rdata[`BRQ_DS_RATE];
                    if (!hold_valid_reg[l_ctx_reg]) begin
                        l_state_reg <= L_REQ;
                    end else begin
                        l_state_reg <= l_mul_done_reg ? L_DONE : L_MUL;
                    end
                end
                L_REQ: begin
                    if (res_req_valid && res_req_ready) begin
                        l_state_reg <= L_RSP;
                    end
                end
                L_RSP: begin
                    if (res_rsp_valid) begin
                        l_state_reg <= l_mul_done_reg ? L_DONE : L_MUL;
                    end
                end
                L_MUL: begin
                    if (l_mul_done_reg) begin
                        l_state_reg <= L_DONE;
                    end
                end
                default:     l_state_reg <= L_IDLE;
            endcase

            // Multiply runs beside the reads from L_NEXT on
            if (l_state_reg != L_IDLE && l_state_reg != L_CELL && l_state_reg != L_CELL_WAIT
                && l_state_reg != L_CELL_DATA && !l_mul_done_reg) begin
                if (!l_half_reg) begin
                    if (l_span_bits[l_step_reg]) begin
                        l_sd_reg[10:0] <= l_sum_lo[10:0];
                        l_carry_reg    <= l_sum_lo[11];
                    end else begin
                        l_carry_reg <= 1'b0;
                    end
                    l_half_reg <= 1'b1;
                end else begin
                    if (l_span_bits[l_step_reg]) begin
                        l_sd_reg[AW-1:11] <= l_sum_hi;
                    end
                    l_half_reg   <= 1'b0;
                    l_step_reg   <= l_step_reg + 3'd1;
                    l_addend_reg <= l_addend_reg << 1;
                    if (l_step_reg == 3'd4) begin
                        l_mul_done_reg <= 1'b1;
                    end
                end
            end

            if (l_abort) begin
                l_state_reg <= L_IDLE;
            end
        end
    end

    // LOADER COPIES
    // The next-cell compare is taken in L_CELL_WAIT, a cycle before its use, because the
    // cursor and its job do not change during a load.
    always @(posedge clk) begin
        if (!rst_n) begin
            l_busy_reg     <= {NCTX{1'b0}};
            l_has_next_reg <= 1'b0;
        end else begin
            l_has_next_reg <= l_has_next;
            if (l_abort) begin
                l_busy_reg <= {NCTX{1'b0}};
            end else if (l_state_reg == L_IDLE) begin
                l_busy_reg <= l_start ? ({{(NCTX - 1) {1'b0}}, 1'b1} << load_pick) : {NCTX{1'b0}};
            end else if (l_state_reg == L_DONE || l_state_reg > L_SAT_WAIT) begin
                l_busy_reg <= {NCTX{1'b0}};
            end
        end
    end

    // HOLD UPDATE
    wire hold_kill = g_kill_reg & kill_hold_reg;
    wire hold_pass = pick_block & w_clast & w_dhi;

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_valid_reg <= {NCTX{1'b0}};
            hold_entry_reg <= {NCTX * EW{1'b0}};
        end else begin
            if (l_state_reg == L_RSP && res_rsp_valid) begin
                hold_valid_reg[l_ctx_reg]        <= 1'b1;
                hold_entry_reg[l_ctx_reg*EW+:EW] <= res_rsp_entry;
            end
            if (hold_pass) begin
                hold_valid_reg[win_reg] <= 1'b0;
            end
            if (hold_kill) begin
                hold_valid_reg[kill_ctx_reg] <= 1'b0;
            end
            if (drop_go) begin
                hold_valid_reg[drop_pick] <= 1'b0;
            end
        end
    end

    genvar h;
    generate
        for (h = 0; h < NCTX; h = h + 1) begin : g_hold
            assign hold_slots[2*h]   = hold_valid_reg[h] & ~cur_own_reg[h];
            assign hold_slots[2*h+1] = hold_valid_reg[h] & cur_own_reg[h];
        end
    endgenerate

    // STORE READS
    wire l_read_cell = (l_state_reg == L_CELL);
    wire l_read_next = (l_state_reg == L_NEXT);
    wire l_read_sat = (l_state_reg == L_SAT);
    wire g_read_sat = (g_state_reg == G_FREAD) & (l_state_reg == L_IDLE);

    wire st_read = l_read_cell | l_read_next | l_read_sat | g_read_sat;
    wire [9:0] st_read_addr = g_read_sat ? {w_jid, 2'b00, fill_sat_reg}
        : l_read_sat ? {l_jid, 2'b00, l_sat_reg}
        : l_read_next ? {l_jid, next_word_reg} : {l_jid, l_cell_word};

    // The address goes to the store from a register, so each read takes a wait state
    reg st_valid_reg;
    reg [9:0] st_addr_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            st_valid_reg <= 1'b0;
            st_addr_reg  <= 10'd0;
        end else begin
            st_valid_reg <= st_read;
            st_addr_reg  <= st_read_addr;
        end
    end

    assign st_valid = st_valid_reg;
    assign st_addr  = st_addr_reg;

    // ARBITER
    brq_sched_arb u_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (arb_start),
        .backlog(backlog_reg),
        .live   (live_reg),
        .quota  (quota),
        .done   (arb_done),
        .winner (arb_winner)
    );

    // OUTPUTS
    // A request waits for earlier releases to reach the cache, which keeps the entry bound
    assign res_req_valid = (l_state_reg == L_REQ) & release_empty;
    assign res_req_ctx = l_ctx_reg;
    assign res_req_job = job_num[l_jid*JBW+:JBW];
    assign res_req_code = l_code_reg;
    assign res_req_rate = l_rate_reg;
    assign hold_kill_valid = hold_kill;
    assign hold_kill_entry = hold_entry_reg[kill_ctx_reg*EW+:EW];
    assign hold_drop_valid = drop_go;
    assign hold_drop_entry = hold_entry_reg[drop_pick*EW+:EW];
    assign hold_kill_jid = {kill_ctx_reg, kill_num_reg};
    assign hold_drop_jid = {drop_pick, own_num[drop_pick*JBW+:JBW]};

    assign fold_cmd_valid = cmd_valid_reg & ~(kill_valid & (cmd_tag_reg[`BRQ_TAG_CTX] == kill_ctx));
    assign fold_cmd_tag = cmd_tag_reg;
    assign fold_cmd_epoch = cmd_epoch_reg;
    assign fold_cmd_span = cmd_span_reg;
    assign fold_cmd_fcw = cmd_fcw_reg;
    assign fold_cmd_sign_en = cmd_sign_reg;
    assign fold_cmd_code = cmd_code_reg;

    assign kill_next = kill_go;
    assign kill_next_ctx = kill_pick;
    assign kill_valid = (g_state_reg == G_KILL);
    assign kill_ctx = kill_ctx_reg;
    assign kill_jobs = kill_jobs_reg;

endmodule

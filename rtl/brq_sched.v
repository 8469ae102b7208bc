// Job scheduler: descriptors, validation, reservation, arbitration, launch, abort and records
`include "brq_defs.vh"

module brq_sched #(
    parameter CD_BUILD = 0,
    parameter SLOT_CYCLES = `BRQ_SLOT_CYCLES
) (
    input wire clk,
    input wire rst_n,

    // CONTEXT CONFIGURATION
    input wire [                `BRQ_NCTX-1:0] ctx_enable,
    input wire [                `BRQ_NCTX-1:0] ctx_drain,
    input wire [                `BRQ_NCTX-1:0] ctx_abort,
    input wire [  `BRQ_NCTX*`BRQ_WEIGHT_W-1:0] ctx_weight,
    input wire [    `BRQ_NCTX*`BRQ_CELL_W-1:0] ctx_region_first,
    input wire [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] ctx_region_count,
    input wire [    `BRQ_NCTX*`BRQ_AXI_AW-1:0] dring_base,
    input wire [              `BRQ_NCTX*4-1:0] dring_log2,
    input wire [             `BRQ_NCTX*16-1:0] dring_head,
    input wire [    `BRQ_NCTX*`BRQ_AXI_AW-1:0] rring_base,
    input wire [              `BRQ_NCTX*4-1:0] rring_log2,
    input wire [             `BRQ_NCTX*16-1:0] rring_tail,

    // CONTEXT STATUS
    output wire [   `BRQ_NCTX-1:0] ctx_busy,
    output wire [   `BRQ_NCTX-1:0] ctx_error,
    output wire [   `BRQ_NCTX-1:0] ctx_aborting,
    output wire [ `BRQ_NCTX*4-1:0] ctx_jobs,
    output wire [`BRQ_NCTX*16-1:0] dring_tail,
    output wire [`BRQ_NCTX*16-1:0] rring_head,
    output wire [`BRQ_NCTX*17-1:0] err_info,
    output wire [   `BRQ_NCTX-1:0] ev_record,
    output wire [   `BRQ_NCTX-1:0] ev_ctx_error,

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
    output wire [    `BRQ_NCODE-1:0] code_in_use,
    output wire                      sgn_chk_valid,
    output wire [   `BRQ_CODE_W-1:0] sgn_chk_code,
    output wire [  `BRQ_EPOCH_W-1:0] sgn_chk_epoch,
    output wire [`BRQ_WIN_LEN_W-1:0] sgn_chk_len,
    input  wire                      sgn_chk_rsp_valid,
    input  wire                      sgn_chk_ok,

    // SPECTRUM RESERVATION
    output wire                    res_req_valid,
    input  wire                    res_req_ready,
    output wire [  `BRQ_CTX_W-1:0] res_req_ctx,
    output wire [  `BRQ_JOB_W-1:0] res_req_job,
    output wire [ `BRQ_CODE_W-1:0] res_req_code,
    output wire [ `BRQ_RATE_W-1:0] res_req_rate,
    input  wire                    res_rsp_valid,
    input  wire [`BRQ_ENTRY_W-1:0] res_rsp_entry,
    input  wire [ `BRQ_NENTRY-1:0] entry_valid,
    input  wire [ `BRQ_NENTRY-1:0] entry_fillable,
    output wire                    fill_grant_valid,
    output wire [`BRQ_ENTRY_W-1:0] fill_grant_entry,
    output wire                    rel_sched_valid,
    output wire [`BRQ_ENTRY_W-1:0] rel_sched_entry,

    // FOLD
    output wire                    fold_cmd_valid,
    input  wire                    fold_cmd_ready,
    output wire [  `BRQ_TAG_W-1:0] fold_cmd_tag,
    output wire [`BRQ_EPOCH_W-1:0] fold_cmd_epoch,
    output wire [ `BRQ_SPAN_W-1:0] fold_cmd_span,
    output wire [  `BRQ_FCW_W-1:0] fold_cmd_fcw,
    output wire                    fold_cmd_sign_en,
    output wire [ `BRQ_CODE_W-1:0] fold_cmd_code,
    input  wire                    fold_blk_ready,
    input  wire                    fold_blk_err,
    // Only the bound checker compares fold's head tag with the launch queue
    input  wire [  `BRQ_TAG_W-1:0] fold_blk_tag,
    output wire                    fold_blk_discard,

    // SLOT LAUNCH
    output wire                   launch_valid,
    output wire [ `BRQ_TAG_W-1:0] launch_tag,
    output wire [`BRQ_CODE_W-1:0] launch_code,
    output wire [`BRQ_RATE_W-1:0] launch_rate,

    // JOB KILL AND BLOCK COMPLETION
    output wire                  kill_valid,
    output wire [`BRQ_CTX_W-1:0] kill_ctx,
    output wire [ `BRQ_NJOB-1:0] kill_jobs,
    input  wire                  blk_done_valid,
    // Completion needs only the kind, context, job and last-block fields
    input  wire [`BRQ_TAG_W-1:0] blk_done_tag,

    // RESULTS
    input  wire                     res_valid,
    output wire                     res_ready,
    input  wire [  `BRQ_AXI_DW-1:0] res_data,
    input  wire                     res_last,
    input  wire [   `BRQ_CTX_W-1:0] res_ctx,
    input  wire [   `BRQ_JOB_W-1:0] res_job,
    input  wire [`BRQ_RESBUF_W-1:0] res_space,
    input  wire                     res_cd,

    // COLLECTIVE DETECTION
    output wire                     cd_job_valid,
    output wire [   `BRQ_CTX_W-1:0] cd_job_ctx,
    output wire [   `BRQ_JOB_W-1:0] cd_job_job,
    output wire                     cd_job_state,
    output wire [     `BRQ_SAT_W:0] cd_job_k,
    output wire [  `BRQ_CELL_W-1:0] cd_job_cell,
    output wire [3*`BRQ_AXI_DW-1:0] cd_job_grid,
    input  wire                     geo_done_valid,
    input  wire [   `BRQ_CTX_W-1:0] geo_done_ctx,
    input  wire                     geo_done_state,
    input  wire                     geo_done_err,
    input  wire                     cd_res_valid,
    output wire                     cd_res_ready,
    input  wire [  `BRQ_AXI_DW-1:0] cd_res_data,
    input  wire                     cd_res_last,
    input  wire [   `BRQ_CTX_W-1:0] cd_res_ctx,
    input  wire [   `BRQ_JOB_W-1:0] cd_res_job,
    // Scan slots reach ncacc here, which ends their time in the chain
    input  wire                     scan_first,
    input  wire [   `BRQ_TAG_W-1:0] scan_tag,

    // DESCRIPTOR READS
    output wire                   desc_rd_req_valid,
    input  wire                   desc_rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] desc_rd_req_addr,
    output wire [            3:0] desc_rd_req_len,
    input  wire                   desc_rd_valid,
    output wire                   desc_rd_ready,
    input  wire [`BRQ_AXI_DW-1:0] desc_rd_data,
    input  wire                   desc_rd_last,
    input  wire                   desc_rd_err,

    // RESULT AND RECORD WRITES
    output wire                   wr_req_valid,
    input  wire                   wr_req_ready,
    output wire [`BRQ_AXI_AW-1:0] wr_req_addr,
    output wire [            3:0] wr_req_len,
    output wire                   wr_data_valid,
    input  wire                   wr_data_ready,
    output wire [`BRQ_AXI_DW-1:0] wr_data,
    output wire                   wr_data_last,
    input  wire                   wr_done_valid,
    input  wire                   wr_done_err
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam JBW = `BRQ_JOB_W;
    localparam JW = CW + JBW;
    localparam NJOB = `BRQ_NJOB;
    localparam NSLOT = 2 * NCTX;  // descriptor slots

    // FETCH EVENTS
    wire [NCTX-1:0] fetch_want;
    wire [NCTX-1:0] alloc_job;
    wire alloc_valid;
    wire [CW-1:0] fetch_ctx;
    wire fetch_job;
    wire head_valid;
    wire head_index;
    wire word_valid;
    wire [5:0] word_index;
    wire [`BRQ_AXI_DW-1:0] word_data;
    wire fetch_done_valid;
    wire fetch_err_valid;
    wire check_busy;

    // VALIDATION EVENTS
    wire val_valid;
    wire [CW-1:0] val_ctx;
    wire val_job;
    wire val_ok;
    wire [3:0] val_cause;
    wire [`BRQ_NCODE-1:0] val_codes;
    wire [3:0] val_nclog;
    wire val_cd;
    wire [3*`BRQ_AXI_DW-1:0] val_grid;
    wire [`BRQ_CELL_W-1:0] val_cell;
    wire [11:0] val_scans;

    // SPECTRUM HOLDS AND RELEASES
    wire [NSLOT-1:0] hold_slots;
    wire hold_kill_valid;
    wire [`BRQ_ENTRY_W-1:0] hold_kill_entry;
    wire hold_drop_valid;
    wire [`BRQ_ENTRY_W-1:0] hold_drop_entry;
    wire [2:0] drop_valid;
    wire [3*`BRQ_ENTRY_W-1:0] drop_entries;
    wire [3*JW-1:0] drop_jids;
    wire [JW-1:0] hold_kill_jid;
    wire [JW-1:0] hold_drop_jid;
    wire release_room;
    wire [2:0] drop_last;
    wire release_empty;
    wire release_idle;

    // GRANT AND LAUNCH EVENTS
    wire kill_next;
    wire [CW-1:0] kill_next_ctx;
    wire push_valid;
    wire [`BRQ_TAG_W-1:0] push_tag;
    wire [`BRQ_CODE_W-1:0] push_code;
    wire [`BRQ_RATE_W-1:0] push_rate;
    wire queue_space;
    wire kill_block;
    wire launch_blk_valid;
    wire [JW-1:0] launch_blk_jid;
    wire fail_valid;
    wire [JW-1:0] fail_jid;
    wire [NCTX*NJOB-1:0] job_queued;
    wire [NCTX-1:0] ctx_queued;
    wire [NCTX*9-1:0] quota;
    wire [NCTX-1:0] quota_members;
    wire [NCTX-1:0] host_backlog;

    // CD JOB FLOW
    wire [NCTX*NJOB-1:0] job_cd;
    wire [NCTX*NJOB-1:0] cd_hold;
    wire [NCTX*NJOB-1:0] job_peaks;
    wire [NCTX-1:0] scan_phase;
    wire [NCTX-1:0] scan_avail;
    wire [NCTX-1:0] scan_wait;
    wire [NCTX*3-1:0] scan_bits;
    wire scan_gnt_valid;
    wire [CW-1:0] scan_gnt_ctx;
    wire scan_last_valid;
    wire [JW-1:0] scan_last_jid;
    wire cd_fail_valid;
    wire [JW-1:0] cd_fail_jid;
    wire [3:0] cd_fail_cause;
    wire block_last_valid;
    wire [JW-1:0] block_last_jid;
    wire [`BRQ_TAG_W-1:0] grant_tag;
    wire [`BRQ_TAG_W-1:0] grant_cmd_tag;

    // WRITER EVENTS
    wire commit_valid;
    wire [JW-1:0] commit_jid;
    wire commit_cd;
    wire cd_commit_valid;
    wire [JW-1:0] cd_commit_jid;
    wire peaks_valid;
    wire [JW-1:0] peaks_jid;
    wire peaks_err;
    wire result_valid;
    wire [JW-1:0] result_jid;
    wire result_err;
    wire record_valid;
    wire [CW-1:0] record_ctx;
    wire record_err;

    // CONTEXT OUTPUTS
    wire [NSLOT*`BRQ_EPOCH_W-1:0] job_epoch;
    wire [NSLOT*`BRQ_SPAN_W-1:0] job_span;
    wire [NSLOT*`BRQ_NC_W-1:0] job_nc;
    wire [NSLOT*6-1:0] job_ncell;
    wire [NSLOT*5-1:0] job_nsat;
    wire [NSLOT-1:0] job_sign;
    wire [NSLOT*`BRQ_THR_W-1:0] job_thr;
    wire [NSLOT*4-1:0] job_nclog;
    wire [NSLOT*JBW-1:0] job_num;
    wire [NCTX*NJOB*32-1:0] job_resaddr;
    wire [NCTX*NJOB*5-1:0] job_sats;
    wire [NCTX*NJOB-1:0] job_dead;
    wire [NCTX-1:0] gnt_job;
    wire [NCTX-1:0] gnt_active;
    wire [NCTX-1:0] gnt_blocks;
    wire [NCTX-1:0] kill_req;
    wire [NCTX*NJOB-1:0] kill_mask;
    wire [NCTX-1:0] kill_hold;
    wire [NCTX-1:0] rec_req;
    wire [NCTX*`BRQ_AXI_DW-1:0] rec_word0;
    wire [NCTX*16-1:0] rec_index;
    wire [NCTX*`BRQ_NCODE-1:0] codes_used;

    // STORE PORTS
    wire st_a_valid;
    wire [9:0] st_a_addr;
    wire st_w_valid;
    wire [9:0] st_w_addr;
    wire [`BRQ_AXI_DW-1:0] st_w_data;
    wire st_w_ready;
    wire [`BRQ_AXI_DW-1:0] st_rdata;

    wire blk_done_block = blk_done_valid & (blk_done_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK);
    wire blk_done_last = blk_done_block & blk_done_tag[`BRQ_TAG_JLAST];
    wire [`BRQ_JOB_W-1:0] blk_done_num = blk_done_tag[`BRQ_TAG_JOB];
    wire [JW-1:0] blk_done_jid = {blk_done_tag[`BRQ_TAG_CTX], blk_done_num};

    // A CD job's last grant is its last scan slot, and from its last block on its context
    // grants no block
    assign gnt_blocks = gnt_active & ~scan_phase;
    wire last_valid = (block_last_valid & ~job_cd[block_last_jid]) | scan_last_valid;
    wire [JW-1:0] last_jid = scan_last_valid ? scan_last_jid : block_last_jid;

    // Every block of a CD job carries the CD tag bit
    wire [JW-1:0] push_jid = {grant_tag[`BRQ_TAG_CTX], grant_tag[`BRQ_TAG_JOB]};
    wire [JW-1:0] cmd_jid = {grant_cmd_tag[`BRQ_TAG_CTX], grant_cmd_tag[`BRQ_TAG_JOB]};
    reg [`BRQ_TAG_W-1:0] push_tag_cd;
    reg [`BRQ_TAG_W-1:0] cmd_tag_cd;
    always @(*) begin
        push_tag_cd = grant_tag;
        cmd_tag_cd  = grant_cmd_tag;
        if (grant_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK) begin
            push_tag_cd[`BRQ_TAG_CD] = job_cd[push_jid];
        end
        cmd_tag_cd[`BRQ_TAG_CD] = job_cd[cmd_jid];
    end
    assign push_tag = push_tag_cd;
    assign fold_cmd_tag = cmd_tag_cd;

    // CONTEXT TRACKERS
    // Each context takes a copy of the refusal pulse with gates of its own, because the pulse
    // waits on fold and would otherwise reach every context's job table from one gate.
    (* dont_touch *)
    wire [NCTX-1:0] fail_copies = {NCTX{fail_valid}};

    genvar c;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
            brq_sched_ctx #(
                .CTX(c)
            ) u_ctx (
                .clk(clk),
                .rst_n(rst_n),
                .enable(ctx_enable[c]),
                .drain(ctx_drain[c]),
                .abort(ctx_abort[c]),
                .dring_head(dring_head[c*16+:16]),
                .rring_log2(rring_log2[c*4+:4]),
                .rring_tail(rring_tail[c*16+:16]),
                .fetch_want(fetch_want[c]),
                .alloc_job(alloc_job[c]),
                .alloc_valid(alloc_valid),
                .alloc_ctx(fetch_ctx),
                .word_valid(head_valid),
                .word_index(head_index),
                .word_data(word_data),
                .fetch_done_valid(fetch_done_valid),
                .fetch_err_valid(fetch_err_valid),
                .fetch_ctx(fetch_ctx),
                .val_valid(val_valid),
                .val_ctx(val_ctx),
                .val_job(val_job),
                .val_ok(val_ok),
                .val_cause(val_cause),
                .val_codes(val_codes),
                .val_nclog(val_nclog),
                .hold_slots(hold_slots[2*c+:2]),
                .release_empty(release_idle),
                .gnt_last_valid(last_valid),
                .gnt_last_jid(last_jid),
                .kill_valid(kill_valid),
                .kill_ctx(kill_ctx),
                .kill_jobs(kill_jobs),
                .launch_blk_valid(launch_blk_valid),
                .launch_blk_jid(launch_blk_jid),
                .fail_valid(fail_copies[c]),
                .fail_jid(fail_jid),
                .job_queued(job_queued[c*NJOB+:NJOB]),
                .ctx_queued(ctx_queued[c]),
                .done_valid(blk_done_block),
                .done_jid(blk_done_jid),
                .cd_hold(cd_hold[c*NJOB+:NJOB]),
                .cd_fail_valid(cd_fail_valid),
                .cd_fail_jid(cd_fail_jid),
                .cd_fail_cause(cd_fail_cause),
                .cd_commit_valid(cd_commit_valid),
                .cd_commit_jid(cd_commit_jid),
                .commit_valid(commit_valid),
                .commit_jid(commit_jid),
                .commit_fields({
                    res_data[`BRQ_R0_NSAT], res_data[`BRQ_R0_AEXP], res_data[`BRQ_R0_SAT]
                }),
                .commit_cd(commit_cd),
                .result_valid(result_valid),
                .result_jid(result_jid),
                .result_err(result_err),
                .record_valid(record_valid),
                .record_ctx(record_ctx),
                .record_err(record_err),
                .job_epoch(job_epoch[c*2*`BRQ_EPOCH_W+:2*`BRQ_EPOCH_W]),
                .job_span(job_span[c*2*`BRQ_SPAN_W+:2*`BRQ_SPAN_W]),
                .job_nc(job_nc[c*2*`BRQ_NC_W+:2*`BRQ_NC_W]),
                .job_ncell(job_ncell[c*12+:12]),
                .job_nsat(job_nsat[c*10+:10]),
                .job_sign(job_sign[c*2+:2]),
                .job_thr(job_thr[c*2*`BRQ_THR_W+:2*`BRQ_THR_W]),
                .job_nclog(job_nclog[c*8+:8]),
                .job_num(job_num[c*2*JBW+:2*JBW]),
                .job_resaddr(job_resaddr[c*NJOB*32+:NJOB*32]),
                .job_sats(job_sats[c*NJOB*5+:NJOB*5]),
                .job_dead(job_dead[c*NJOB+:NJOB]),
                .gnt_job(gnt_job[c]),
                .gnt_active(gnt_active[c]),
                .kill_req(kill_req[c]),
                .kill_mask(kill_mask[c*NJOB+:NJOB]),
                .kill_hold(kill_hold[c]),
                .rec_req(rec_req[c]),
                .rec_word0(rec_word0[c*`BRQ_AXI_DW+:`BRQ_AXI_DW]),
                .rec_index(rec_index[c*16+:16]),
                .codes_used(codes_used[c*`BRQ_NCODE+:`BRQ_NCODE]),
                .busy(ctx_busy[c]),
                .backlog(host_backlog[c]),
                .error(ctx_error[c]),
                .aborting(ctx_aborting[c]),
                .jobs(ctx_jobs[c*4+:4]),
                .dring_tail(dring_tail[c*16+:16]),
                .rring_head(rring_head[c*16+:16]),
                .err_info(err_info[c*17+:17]),
                .ev_record(ev_record[c]),
                .ev_error(ev_ctx_error[c])
            );
        end
    endgenerate

    // CODES IN USE
    reg [`BRQ_NCODE-1:0] in_use;
    integer i;
    always @(*) begin
        in_use = {`BRQ_NCODE{1'b0}};
        for (i = 0; i < NCTX; i = i + 1) begin
            in_use = in_use | codes_used[i*`BRQ_NCODE+:`BRQ_NCODE];
        end
    end
    assign code_in_use = in_use;

    // RELEASES
    brq_sched_release u_release (
        .clk            (clk),
        .rst_n          (rst_n),
        .push_valid     ({drop_valid, hold_drop_valid, hold_kill_valid}),
        .push_entries   ({drop_entries, hold_drop_entry, hold_kill_entry}),
        .push_jids      ({drop_jids, hold_drop_jid, hold_kill_jid}),
        .launch_valid   (launch_valid),
        .launch_block   (launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK),
        .launch_jid     ({launch_tag[`BRQ_TAG_CTX], launch_tag[`BRQ_TAG_JOB]}),
        .launch_entry   (launch_tag[`BRQ_TAG_ENTRY]),
        .room           (release_room),
        .empty          (release_empty),
        .idle           (release_idle),
        .rel_sched_valid(rel_sched_valid),
        .rel_sched_entry(rel_sched_entry)
    );

    // FETCH
    brq_sched_fetch #(
        .CD_BUILD(CD_BUILD)
    ) u_fetch (
        .clk              (clk),
        .rst_n            (rst_n),
        .fetch_want       (fetch_want),
        .alloc_job        (alloc_job),
        .dring_base       (dring_base),
        .dring_log2       (dring_log2),
        .dring_tail       (dring_tail),
        .check_busy       (check_busy),
        .alloc_valid      (alloc_valid),
        .fetch_ctx        (fetch_ctx),
        .fetch_job        (fetch_job),
        .head_valid       (head_valid),
        .head_index       (head_index),
        .word_valid       (word_valid),
        .word_index       (word_index),
        .word_data        (word_data),
        .fetch_done_valid (fetch_done_valid),
        .fetch_err_valid  (fetch_err_valid),
        .st_valid         (st_w_valid),
        .st_addr          (st_w_addr),
        .st_data          (st_w_data),
        .st_ready         (st_w_ready),
        .desc_rd_req_valid(desc_rd_req_valid),
        .desc_rd_req_ready(desc_rd_req_ready),
        .desc_rd_req_addr (desc_rd_req_addr),
        .desc_rd_req_len  (desc_rd_req_len),
        .desc_rd_valid    (desc_rd_valid),
        .desc_rd_ready    (desc_rd_ready),
        .desc_rd_data     (desc_rd_data),
        .desc_rd_last     (desc_rd_last),
        .desc_rd_err      (desc_rd_err)
    );

    // VALIDATION
    brq_sched_check #(
        .CD_BUILD(CD_BUILD)
    ) u_check (
        .clk               (clk),
        .rst_n             (rst_n),
        .region_first      (ctx_region_first),
        .region_count      (ctx_region_count),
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
        .sgn_chk_code      (sgn_chk_code),
        .sgn_chk_epoch     (sgn_chk_epoch),
        .sgn_chk_len       (sgn_chk_len),
        .sgn_chk_rsp_valid (sgn_chk_rsp_valid),
        .sgn_chk_ok        (sgn_chk_ok),
        .busy              (check_busy),
        .val_valid         (val_valid),
        .val_ctx           (val_ctx),
        .val_job           (val_job),
        .val_ok            (val_ok),
        .val_cause         (val_cause),
        .val_codes         (val_codes),
        .val_nclog         (val_nclog),
        .val_cd            (val_cd),
        .val_grid          (val_grid),
        .val_cell          (val_cell),
        .val_scans         (val_scans)
    );

    // DESCRIPTOR STORE
    brq_sched_store u_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .a_valid(st_a_valid),
        .a_addr (st_a_addr),
        .w_valid(st_w_valid),
        .w_addr (st_w_addr),
        .w_data (st_w_data),
        .w_ready(st_w_ready),
        .rdata  (st_rdata)
    );

    // QUOTAS
    // Contexts that were disabled with accepted jobs keep a quota until those jobs end.
    brq_sched_quota u_quota (
        .clk          (clk),
        .rst_n        (rst_n),
        .members      (ctx_enable | ctx_busy),
        .weights      (ctx_weight),
        .quota        (quota),
        .quota_members(quota_members)
    );

    // GRANTS
    brq_sched_grant u_grant (
        .clk             (clk),
        .rst_n           (rst_n),
        .gnt_active      (gnt_blocks),
        .gnt_job         (gnt_job),
        .kill_req        (kill_req),
        .kill_mask       (kill_mask),
        .job_epoch       (job_epoch),
        .job_span        (job_span),
        .job_nc          (job_nc),
        .job_ncell       (job_ncell),
        .job_nsat        (job_nsat),
        .job_sign        (job_sign),
        .job_num         (job_num),
        .job_thr         (job_thr),
        .job_nclog       (job_nclog),
        .quota           (quota),
        .quota_members   (quota_members),
        .host_backlog    (host_backlog),
        .entry_valid     (entry_valid),
        .entry_fillable  (entry_fillable),
        .queue_space     (queue_space),
        .kill_block      (kill_block),
        .release_room    (release_room),
        .release_empty   (release_empty),
        .scan_avail      (scan_avail),
        .scan_wait       (scan_wait),
        .scan_bits       (scan_bits),
        .res_space       (res_space),
        .done_last       (blk_done_last),
        .drop_last       (drop_last),
        .res_req_valid   (res_req_valid),
        .res_req_ready   (res_req_ready),
        .res_req_ctx     (res_req_ctx),
        .res_req_job     (res_req_job),
        .res_req_code    (res_req_code),
        .res_req_rate    (res_req_rate),
        .res_rsp_valid   (res_rsp_valid),
        .res_rsp_entry   (res_rsp_entry),
        .hold_kill_valid (hold_kill_valid),
        .hold_drop_valid (hold_drop_valid),
        .hold_kill_entry (hold_kill_entry),
        .hold_drop_entry (hold_drop_entry),
        .hold_kill_jid   (hold_kill_jid),
        .hold_drop_jid   (hold_drop_jid),
        .hold_slots      (hold_slots),
        .st_valid        (st_a_valid),
        .st_addr         (st_a_addr),
        .st_rdata        (st_rdata),
        .push_valid      (push_valid),
        .push_tag        (grant_tag),
        .push_code       (push_code),
        .push_rate       (push_rate),
        .fold_cmd_valid  (fold_cmd_valid),
        .fold_cmd_ready  (fold_cmd_ready),
        .fold_cmd_tag    (grant_cmd_tag),
        .fold_cmd_epoch  (fold_cmd_epoch),
        .fold_cmd_span   (fold_cmd_span),
        .fold_cmd_fcw    (fold_cmd_fcw),
        .fold_cmd_sign_en(fold_cmd_sign_en),
        .fold_cmd_code   (fold_cmd_code),
        .fill_grant_valid(fill_grant_valid),
        .fill_grant_entry(fill_grant_entry),
        .gnt_last_valid  (block_last_valid),
        .gnt_last_jid    (block_last_jid),
        .scan_gnt_valid  (scan_gnt_valid),
        .scan_gnt_ctx    (scan_gnt_ctx),
        .kill_next       (kill_next),
        .kill_next_ctx   (kill_next_ctx),
        .kill_valid      (kill_valid),
        .kill_ctx        (kill_ctx),
        .kill_jobs       (kill_jobs)
    );

    // LAUNCH
    brq_sched_launch #(
        .CD_BUILD   (CD_BUILD),
        .SLOT_CYCLES(SLOT_CYCLES)
    ) u_launch (
        .clk             (clk),
        .rst_n           (rst_n),
        .push_valid      (push_valid),
        .push_tag        (push_tag),
        .push_code       (push_code),
        .push_rate       (push_rate),
        .queue_space     (queue_space),
        .kill_next       (kill_next),
        .kill_next_ctx   (kill_next_ctx),
        .kill_valid      (kill_valid),
        .kill_req        (kill_req),
        .kill_block      (kill_block),
        .job_dead        (job_dead),
        .fold_blk_ready  (fold_blk_ready),
        .fold_blk_err    (fold_blk_err),
        .fold_blk_discard(fold_blk_discard),
        .launch_valid    (launch_valid),
        .launch_tag      (launch_tag),
        .launch_code     (launch_code),
        .launch_rate     (launch_rate),
        .launch_blk_valid(launch_blk_valid),
        .launch_blk_jid  (launch_blk_jid),
        .fail_valid      (fail_valid),
        .fail_jid        (fail_jid),
        .job_queued      (job_queued),
        .ctx_queued      (ctx_queued),
        .drop_valid      (drop_valid),
        .drop_entries    (drop_entries),
        .drop_jids       (drop_jids),
        .drop_last       (drop_last)
    );

    // RESULTS AND RECORDS
    brq_sched_write #(
        .CD_BUILD(CD_BUILD)
    ) u_write (
        .clk            (clk),
        .rst_n          (rst_n),
        .rec_req        (rec_req),
        .rec_word0      (rec_word0),
        .rec_index      (rec_index),
        .rring_base     (rring_base),
        .rring_log2     (rring_log2),
        .rring_head     (rring_head),
        .res_valid      (res_valid),
        .res_ready      (res_ready),
        .res_data       (res_data),
        .res_last       (res_last),
        .res_ctx        (res_ctx),
        .res_job        (res_job),
        .res_cd         (res_cd),
        .job_resaddr    (job_resaddr),
        .job_sats       (job_sats),
        .cres_valid     (cd_res_valid),
        .cres_ready     (cd_res_ready),
        .cres_data      (cd_res_data),
        .cres_last      (cd_res_last),
        .cres_ctx       (cd_res_ctx),
        .cres_job       (cd_res_job),
        .job_dead       (job_dead),
        .job_peaks      (job_peaks),
        .kill_next      (kill_next),
        .kill_next_ctx  (kill_next_ctx),
        .kill_valid     (kill_valid),
        .kill_ctx       (kill_ctx),
        .kill_jobs      (kill_jobs),
        .ctx_abort      (ctx_abort),
        .kill_mask      (kill_mask),
        .kill_hold      (kill_hold),
        .wr_req_valid   (wr_req_valid),
        .wr_req_ready   (wr_req_ready),
        .wr_req_addr    (wr_req_addr),
        .wr_req_len     (wr_req_len),
        .wr_data_valid  (wr_data_valid),
        .wr_data_ready  (wr_data_ready),
        .wr_data        (wr_data),
        .wr_data_last   (wr_data_last),
        .wr_done_valid  (wr_done_valid),
        .wr_done_err    (wr_done_err),
        .commit_valid   (commit_valid),
        .commit_jid     (commit_jid),
        .commit_cd      (commit_cd),
        .cd_commit_valid(cd_commit_valid),
        .cd_commit_jid  (cd_commit_jid),
        .peaks_valid    (peaks_valid),
        .peaks_jid      (peaks_jid),
        .peaks_err      (peaks_err),
        .result_valid   (result_valid),
        .result_jid     (result_jid),
        .result_err     (result_err),
        .record_valid   (record_valid),
        .record_ctx     (record_ctx),
        .record_err     (record_err)
    );

    // CD JOB FLOW
    generate
        if (CD_BUILD) begin : g_cd
            brq_sched_cd u_cd (
                .clk            (clk),
                .rst_n          (rst_n),
                .val_valid      (val_valid),
                .val_ctx        (val_ctx),
                .val_job        (val_job),
                .val_num        (job_num[{val_ctx, val_job}*JBW+:JBW]),
                .val_ok         (val_ok),
                .val_cd         (val_cd),
                .val_grid       (val_grid),
                .val_cell       (val_cell),
                .val_scans      (val_scans),
                .job_nsat       (job_nsat),
                .job_dead       (job_dead),
                .push_valid     (push_valid),
                .push_tag       (grant_tag),
                .gnt_last_valid (block_last_valid),
                .gnt_last_jid   (block_last_jid),
                .scan_gnt_valid (scan_gnt_valid),
                .scan_gnt_ctx   (scan_gnt_ctx),
                .launch_valid   (launch_valid),
                .launch_tag     (launch_tag),
                .scan_done_valid(scan_first),
                .scan_done_tag  (scan_tag),
                .peaks_valid    (peaks_valid),
                .peaks_jid      (peaks_jid),
                .peaks_err      (peaks_err),
                .job_valid      (cd_job_valid),
                .job_ctx        (cd_job_ctx),
                .job_job        (cd_job_job),
                .job_state      (cd_job_state),
                .job_k          (cd_job_k),
                .job_cell       (cd_job_cell),
                .job_grid       (cd_job_grid),
                .geo_done_valid (geo_done_valid),
                .geo_done_ctx   (geo_done_ctx),
                .geo_done_state (geo_done_state),
                .geo_done_err   (geo_done_err),
                .job_cd         (job_cd),
                .job_hold       (cd_hold),
                .job_peaks      (job_peaks),
                .scan_phase     (scan_phase),
                .scan_avail     (scan_avail),
                .scan_wait      (scan_wait),
                .scan_bits      (scan_bits),
                .scan_last_valid(scan_last_valid),
                .scan_last_jid  (scan_last_jid),
                .fail_valid     (cd_fail_valid),
                .fail_jid       (cd_fail_jid),
                .fail_cause     (cd_fail_cause)
            );
        end else begin : g_base
            assign cd_job_valid    = 1'b0;
            assign cd_job_ctx      = {CW{1'b0}};
            assign cd_job_job      = {JBW{1'b0}};
            assign cd_job_state    = 1'b0;
            assign cd_job_k        = {(`BRQ_SAT_W + 1) {1'b0}};
            assign cd_job_cell     = {`BRQ_CELL_W{1'b0}};
            assign cd_job_grid     = {(3 * `BRQ_AXI_DW) {1'b0}};
            assign job_cd          = {NCTX * NJOB{1'b0}};
            assign cd_hold         = {NCTX * NJOB{1'b0}};
            assign job_peaks       = {NCTX * NJOB{1'b0}};
            assign scan_phase      = {NCTX{1'b0}};
            assign scan_avail      = {NCTX{1'b0}};
            assign scan_wait       = {NCTX{1'b0}};
            assign scan_bits       = {NCTX * 3{1'b0}};
            assign scan_last_valid = 1'b0;
            assign scan_last_jid   = {JW{1'b0}};
            assign cd_fail_valid   = 1'b0;
            assign cd_fail_jid     = {JW{1'b0}};
            assign cd_fail_cause   = 4'd0;
        end
    endgenerate

endmodule

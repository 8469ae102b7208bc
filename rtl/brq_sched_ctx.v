// Job tracker of one context: job table, descriptor slots, ring indices, abort and record order
`include "brq_defs.vh"

module brq_sched_ctx #(
    parameter CTX = 0
) (
    input wire clk,
    input wire rst_n,

    // CONFIGURATION
    input wire        enable,
    input wire        drain,
    input wire        abort,
    input wire [15:0] dring_head,
    input wire [ 3:0] rring_log2,
    input wire [15:0] rring_tail,

    // FETCH
    output wire                   fetch_want,
    output wire                   alloc_job,
    input  wire                   alloc_valid,
    input  wire [ `BRQ_CTX_W-1:0] alloc_ctx,
    input  wire                   word_valid,
    input  wire                   word_index,
    // Words 0 and 1 have bits that no field uses
    input  wire [`BRQ_AXI_DW-1:0] word_data,
    input  wire                   fetch_done_valid,
    input  wire                   fetch_err_valid,
    input  wire [ `BRQ_CTX_W-1:0] fetch_ctx,

    // VALIDATION
    input wire                  val_valid,
    input wire [`BRQ_CTX_W-1:0] val_ctx,
    input wire                  val_job,
    input wire                  val_ok,
    input wire [           3:0] val_cause,
    input wire [`BRQ_NCODE-1:0] val_codes,
    input wire [           3:0] val_nclog,

    // SPECTRUM HOLDS
    input wire [1:0] hold_slots,
    input wire       release_empty,

    // GRANT, KILL AND LAUNCH
    input wire                             gnt_last_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] gnt_last_jid,
    input wire                             kill_valid,
    input wire [           `BRQ_CTX_W-1:0] kill_ctx,
    input wire [            `BRQ_NJOB-1:0] kill_jobs,
    input wire                             launch_blk_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] launch_blk_jid,
    input wire                             fail_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] fail_jid,
    input wire [            `BRQ_NJOB-1:0] job_queued,
    input wire                             ctx_queued,
    input wire                             done_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] done_jid,

    // CD JOBS
    input wire [            `BRQ_NJOB-1:0] cd_hold,          // geometry or scan slots still owed
    input wire                             cd_fail_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] cd_fail_jid,
    input wire [                      3:0] cd_fail_cause,
    input wire                             cd_commit_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] cd_commit_jid,

    // WRITER
    input wire                             commit_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] commit_jid,
    input wire [                     13:0] commit_fields,  // NSAT, A, saturation
    input wire                             commit_cd,      // peaks of a CD job, not its commit
    input wire                             result_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] result_jid,
    input wire                             result_err,
    input wire                             record_valid,
    input wire [           `BRQ_CTX_W-1:0] record_ctx,
    input wire                             record_err,

    // DESCRIPTOR SLOT FIELDS
    output wire [2*`BRQ_EPOCH_W-1:0] job_epoch,
    output wire [ 2*`BRQ_SPAN_W-1:0] job_span,
    output wire [   2*`BRQ_NC_W-1:0] job_nc,
    output wire [              11:0] job_ncell,
    output wire [               9:0] job_nsat,
    output wire [               1:0] job_sign,
    output wire [  2*`BRQ_THR_W-1:0] job_thr,
    output wire [               7:0] job_nclog,
    output wire [  2*`BRQ_JOB_W-1:0] job_num,

    // JOB TABLE FIELDS
    output wire [`BRQ_NJOB*32-1:0] job_resaddr,
    output wire [ `BRQ_NJOB*5-1:0] job_sats,
    output wire [   `BRQ_NJOB-1:0] job_dead,

    // GRANT STATE
    output wire                 gnt_job,
    output wire                 gnt_active,
    output wire                 kill_req,
    output wire [`BRQ_NJOB-1:0] kill_mask,
    output reg                  kill_hold,   // a kill may be asked for in this cycle

    // RECORD REQUEST
    output wire                   rec_req,
    output wire [`BRQ_AXI_DW-1:0] rec_word0,
    output wire [           15:0] rec_index,

    // STATUS
    output wire [`BRQ_NCODE-1:0] codes_used,
    output wire                  busy,
    output wire                  backlog,
    output reg                   error,
    output wire                  aborting,
    output wire [           3:0] jobs,
    output reg  [          15:0] dring_tail,
    output reg  [          15:0] rring_head,
    output reg  [          16:0] err_info,
    output reg                   ev_record,
    output reg                   ev_error
);

    localparam [`BRQ_CTX_W-1:0] ME = CTX;
    localparam JBW = `BRQ_JOB_W;
    localparam NJOB = `BRQ_NJOB;
    localparam [JBW-1:0] ONE = 1;
    localparam [JBW-1:0] TWO = 2;

    // EVENT DECODE
    wire here_alloc = alloc_valid & (alloc_ctx == ME);
    wire here_word = word_valid & (fetch_ctx == ME);
    wire here_fdone = fetch_done_valid & (fetch_ctx == ME);
    wire here_ferr = fetch_err_valid & (fetch_ctx == ME);
    wire here_val = val_valid & (val_ctx == ME);
    wire here_kill = kill_valid & (kill_ctx == ME);
    wire here_rec = record_valid & (record_ctx == ME);
    wire [NJOB-1:0] span_hit;  // a refused span of a job that is not killed
    wire here_span = |span_hit;
    wire here_cd_fail = cd_fail_valid & (cd_fail_jid[`BRQ_CTX_W+JBW-1:JBW] == ME);

    // JOB TABLE
    // Indexed by job number. A job holds its entry from fetch to record.
    reg [NJOB-1:0] occ_reg;  // fetched and not yet recorded
    reg [NJOB-1:0] acc_reg;  // accepted
    reg [NJOB-1:0] rej_reg;
    reg [NJOB-1:0] gdone_reg;  // every slot granted
    reg [NJOB-1:0] cmt_reg;  // past the commit point
    reg [NJOB-1:0] abt_reg;  // abort target
    reg [NJOB-1:0] ftg_reg;  // failed by a refused span
    reg [NJOB-1:0] gtg_reg;  // failed by a geometry read
    reg [NJOB-1:0] kd_reg;  // kill issued
    reg [NJOB-1:0] fin_reg;  // record fields final
    reg [NJOB*5-1:0] bout_reg;  // launched blocks not yet done
    reg [NJOB*2-1:0] status_reg;
    reg [NJOB*4-1:0] cause_reg;
    reg [NJOB-1:0] sat_reg;
    reg [NJOB*8-1:0] aexp_reg;
    reg [NJOB*5-1:0] rnsat_reg;
    reg [NJOB*32-1:0] jobid_reg;
    reg [NJOB*32-1:0] resaddr_reg;
    reg [NJOB*`BRQ_NCODE-1:0] codes_reg;

    // DESCRIPTOR SLOTS
    // The job being granted and the next one, picked by the low bit of the job number.
    reg [2*`BRQ_EPOCH_W-1:0] epoch_reg;
    reg [2*`BRQ_SPAN_W-1:0] span_reg;
    reg [2*`BRQ_NC_W-1:0] nc_reg;
    reg [11:0] ncell_reg;
    reg [9:0] nsat_reg;
    reg [1:0] sign_reg;
    reg [2*`BRQ_THR_W-1:0] thr_reg;
    reg [7:0] nclog_reg;
    reg [2*JBW-1:0] num_reg;

    // POINTERS
    reg [JBW-1:0] alloc_num_reg;  // number of the next job
    reg [JBW-1:0] fetch_num_reg;
    reg fetch_job_reg;
    reg [JBW-1:0] gnt_num_reg;  // oldest job that may still have slots to grant
    reg [JBW-1:0] rec_ptr_reg;
    reg [NJOB-1:0] rec_at_reg;  // rec_ptr_reg one-hot
    reg [15:0] rec_index_reg;
    reg enable_last_reg;
    reg want_reg;
    reg [16:0] used_reg;
    reg head_step_reg;  // rring_head advanced, used_reg not yet updated

    wire alloc_slot = alloc_num_reg[0];

    // PER-JOB CONDITIONS
    wire [NJOB-1:0] killed = abt_reg | ftg_reg | gtg_reg;
    wire [NJOB-1:0] ended;
    wire [NJOB-1:0] hold_job;
    wire [NJOB-1:0] bout_zero;
    // A geometry failure comes before the job's last grant, so the launch queue holds no
    // block of a later job and the kill need not wait for it
    wire [NJOB-1:0] hard_target = (abt_reg | gtg_reg) & acc_reg & ~cmt_reg & ~kd_reg & occ_reg;
    wire [NJOB-1:0] fail_target = ftg_reg & ~kd_reg & occ_reg;

    genvar j;
    generate
        for (j = 0; j < NJOB; j = j + 1) begin : g_job
            localparam [JBW-1:0] NUM = j;

            // The count takes a launch a cycle after the block has left the launch queue, so
            // the launch event itself keeps the job from looking finished in that cycle.
            assign bout_zero[j] = (bout_reg[5*j+:5] == 5'd0)
                & ~(launch_blk_valid & (launch_blk_jid == {ME, NUM}));
            // The grant unit holds an entry for the job at its cursor, named by slot
            assign hold_job[j] = hold_slots[j%2] & (num_reg[JBW*(j%2)+:JBW] == NUM);

            // Ready to leave once every unit has let go of the job
            assign ended[j] = occ_reg[j] & killed[j] & (acc_reg[j] | rej_reg[j])
                & (kd_reg[j] | ~acc_reg[j] | cmt_reg[j])
                & bout_zero[j] & ~job_queued[j] & ~hold_job[j] & release_empty & ~cd_hold[j];
        end
    endgenerate

    // KILL REQUEST
    // A refused span kills its job only once the context has nothing left in the launch queue,
    // because fold drops every unlaunched block of the context.
    wire hard_any = |hard_target;
    reg  hard_any_reg;  // hard_any, formed a cycle ahead
    reg  fail_any_reg;  // any fail target, formed a cycle ahead
    assign kill_mask = hard_target | (fail_target & {NJOB{hard_any | ~ctx_queued}});
    // Equal to the OR of kill_mask
    assign kill_req  = hard_any_reg | (fail_any_reg & ~ctx_queued);

    // KILL HOLD
    // Set from every cause of a kill request one cycle earlier, so it covers the request of
    // this cycle without its logic. The writer holds the context's summaries on it.
    always @(posedge clk) begin
        if (!rst_n) begin
            kill_hold <= 1'b0;
        end else begin
            kill_hold <= kill_req | (|fail_target) | abort | here_span | here_cd_fail;
        end
    end

    // GRANT POINTER
    wire [JBW-1:0] gp = gnt_num_reg;
    wire [JBW-1:0] gp_after = gnt_num_reg + ONE;
    wire gp_move = (~occ_reg[gp] | gdone_reg[gp]) & occ_reg[gp_after];
    assign gnt_job = gp[0];
    assign gnt_active = occ_reg[gp] & acc_reg[gp] & ~gdone_reg[gp] & ~killed[gp] & ~(|fail_target);

    // RECORD REQUEST
    wire [JBW-1:0] rp = rec_ptr_reg;
    // The request is read through the one-hot pointer, which keeps the decode of rec_ptr_reg
    // off the writer's pick and its acceptance of summaries.
    assign rec_req   = |(occ_reg & fin_reg & rec_at_reg);
    assign rec_index = rec_index_reg;

    wire [`BRQ_AXI_DW-1:0] word0_build;
    assign word0_build[`BRQ_R0_JOBID] = jobid_reg[32*rp+:32];
    assign word0_build[`BRQ_R0_STATUS] = status_reg[2*rp+:2];
    assign word0_build[35:34] = 2'd0;
    assign word0_build[`BRQ_R0_CAUSE] = cause_reg[4*rp+:4];
    assign word0_build[`BRQ_R0_SAT] = sat_reg[rp];
    assign word0_build[47:41] = 7'd0;
    assign word0_build[`BRQ_R0_NSAT] = rnsat_reg[5*rp+:5];
    assign word0_build[55:53] = 3'd0;
    assign word0_build[`BRQ_R0_AEXP] = aexp_reg[8*rp+:8];
    assign rec_word0 = word0_build;

    // WORD DECODE
    wire [`BRQ_NC_W-1:0] word_nc = word_data[`BRQ_D0_NC];

    // FETCH ELIGIBILITY
    // The slot of the next job is free once the job two numbers back has every slot granted,
    // its kill issued and its entry dropped, so its cursor is gone.
    wire [JBW-1:0] slot_prev = alloc_num_reg - TWO;
    wire slot_free = ~occ_reg[slot_prev] | (gdone_reg[slot_prev] & ~hold_job[slot_prev]
        & ~hard_target[slot_prev] & ~fail_target[slot_prev]);

    // A record write frees its job in the cycle that rring_head advances, but used_reg takes
    // the new head a cycle later. The step bit counts the written record in that cycle.
    reg [3:0] occ_count;
    integer n;
    always @(*) begin
        occ_count = 4'd0;
        for (n = 0; n < NJOB; n = n + 1) begin
            occ_count = occ_count + {3'd0, occ_reg[n]};
        end
    end
    wire [3:0] taken = occ_count + {3'd0, head_step_reg};
    wire [8:0] ring_size = 9'd1 << ((rring_log2 > 4'd8) ? 4'd8 : rring_log2);
    wire record_free = (used_reg[16:9] == 8'd0) & ({used_reg[8:0]} + {5'd0, taken} < ring_size);

    always @(posedge clk) begin
        if (!rst_n) begin
            want_reg      <= 1'b0;
            used_reg      <= 17'd0;
            head_step_reg <= 1'b0;
        end else begin
            used_reg <= {1'b0, rring_head - rring_tail};
            head_step_reg <= here_rec & ~record_err;
            want_reg      <= (dring_head != dring_tail) & ~occ_reg[alloc_num_reg] & slot_free
                & record_free & ~here_alloc;
        end
    end

    // Enable, drain and error act in the cycle they change, so no fetch starts once they stop it
    assign fetch_want = want_reg & enable & ~drain & ~error;
    assign alloc_job  = alloc_slot;

    // LATE RECORD FIELDS
    // The fields of a refused span and of a summary reach the job table a cycle after the
    // event, which keeps the launch queue's discard and the writer's acceptance off these
    // registers. The job is marked failed or committed at once, and nothing reads the fields
    // before its record. An abort, CD failure or result of the refusal's own cycle still wins.
    // The commit's clear of the abort mark comes a cycle late as well. No accepted summary has
    // that mark set, because an abort holds the summary back until the kill has dropped it.
    wire [NJOB-1:0] span_lost;
    wire [NJOB-1:0] commit_hit;
    reg [NJOB-1:0] span_late_reg;
    reg [NJOB-1:0] commit_hit_reg;
    reg commit_late_reg;
    reg [JBW-1:0] commit_num_reg;
    reg [13:0] commit_fields_reg;  // NSAT, A, saturation

    generate
        for (j = 0; j < NJOB; j = j + 1) begin : g_span
            localparam [JBW-1:0] NUM = j;

            assign span_hit[j] = fail_valid & (fail_jid == {ME, NUM}) & ~killed[j];
            assign span_lost[j] = (cd_fail_valid & (cd_fail_jid == {ME, NUM}) & ~killed[j]
                & ~cmt_reg[j]) | (abort & occ_reg[j] & acc_reg[j] & ~cmt_reg[j] & ~killed[j])
                | (result_valid & (result_jid == {ME, NUM}));
            assign commit_hit[j] = (commit_valid & (commit_jid == {ME, NUM}) & ~commit_cd)
                | (cd_commit_valid & (cd_commit_jid == {ME, NUM}));
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            span_late_reg     <= {NJOB{1'b0}};
            commit_hit_reg    <= {NJOB{1'b0}};
            commit_late_reg   <= 1'b0;
            commit_num_reg    <= {JBW{1'b0}};
            commit_fields_reg <= 14'd0;
        end else begin
            span_late_reg     <= span_hit & ~span_lost;
            commit_hit_reg    <= commit_hit;
            commit_late_reg   <= commit_valid & (commit_jid[`BRQ_CTX_W+JBW-1:JBW] == ME);
            commit_num_reg    <= commit_jid[JBW-1:0];
            commit_fields_reg <= commit_fields;
        end
    end

    // VALIDATED JOB
    wire [JBW-1:0] val_num = num_reg[JBW*val_job+:JBW];

    // KILL FLAGS
    // The flags behind a kill request are formed as next values, so the request can leave
    // from registers. This keeps the job table off the grant's kill pick and the launch
    // queue's discard. The updates keep the order of the job state below.
    reg [NJOB-1:0] occ_next;
    reg [NJOB-1:0] acc_next;
    reg [NJOB-1:0] cmt_next;
    reg [NJOB-1:0] abt_next;
    reg [NJOB-1:0] ftg_next;
    reg [NJOB-1:0] gtg_next;
    reg [NJOB-1:0] kd_next;
    integer f;
    always @(*) begin
        occ_next = occ_reg;
        acc_next = acc_reg;
        cmt_next = cmt_reg;
        abt_next = abt_reg & ~commit_hit_reg;
        ftg_next = ftg_reg;
        gtg_next = gtg_reg;
        kd_next  = kd_reg;

        if (here_alloc) begin
            occ_next[alloc_num_reg] = 1'b1;
            acc_next[alloc_num_reg] = 1'b0;
            cmt_next[alloc_num_reg] = 1'b0;
            abt_next[alloc_num_reg] = 1'b0;
            ftg_next[alloc_num_reg] = 1'b0;
            gtg_next[alloc_num_reg] = 1'b0;
            kd_next[alloc_num_reg]  = 1'b0;
        end
        if (here_ferr) begin
            occ_next[fetch_num_reg] = 1'b0;
        end
        if (here_val) begin
            acc_next[val_num] = val_ok;
        end

        for (f = 0; f < NJOB; f = f + 1) begin
            if (span_hit[f]) begin
                ftg_next[f] = 1'b1;
            end
            if (cd_fail_valid && cd_fail_jid == {ME, f[JBW-1:0]} && !killed[f] && !cmt_reg[f]) begin
                ftg_next[f] = (cd_fail_cause != `BRQ_CAUSE_GEOMETRY);
                gtg_next[f] = (cd_fail_cause == `BRQ_CAUSE_GEOMETRY);
            end
            if (abort && occ_reg[f] && acc_reg[f] && !cmt_reg[f] && !killed[f]) begin
                abt_next[f] = 1'b1;
            end
            if (here_kill && kill_jobs[f]) begin
                kd_next[f] = 1'b1;
            end
            if (commit_hit[f]) begin
                cmt_next[f] = 1'b1;
            end
        end

        if (here_rec) begin
            occ_next[rp] = 1'b0;
            acc_next[rp] = 1'b0;
        end
    end

    wire [NJOB-1:0] hard_next = (abt_next | gtg_next) & acc_next & ~cmt_next & ~kd_next & occ_next;
    wire [NJOB-1:0] fail_next = ftg_next & ~kd_next & occ_next;
    always @(posedge clk) begin
        if (!rst_n) begin
            hard_any_reg <= 1'b0;
            fail_any_reg <= 1'b0;
        end else begin
            hard_any_reg <= |hard_next;
            fail_any_reg <= |fail_next;
        end
    end

    // JOB STATE
    integer k;
    always @(posedge clk) begin
        if (!rst_n) begin
            occ_reg         <= {NJOB{1'b0}};
            acc_reg         <= {NJOB{1'b0}};
            rej_reg         <= {NJOB{1'b0}};
            gdone_reg       <= {NJOB{1'b0}};
            cmt_reg         <= {NJOB{1'b0}};
            abt_reg         <= {NJOB{1'b0}};
            ftg_reg         <= {NJOB{1'b0}};
            gtg_reg         <= {NJOB{1'b0}};
            kd_reg          <= {NJOB{1'b0}};
            fin_reg         <= {NJOB{1'b0}};
            bout_reg        <= {NJOB * 5{1'b0}};
            status_reg      <= {NJOB * 2{1'b0}};
            cause_reg       <= {NJOB * 4{1'b0}};
            sat_reg         <= {NJOB{1'b0}};
            aexp_reg        <= {NJOB * 8{1'b0}};
            rnsat_reg       <= {NJOB * 5{1'b0}};
            jobid_reg       <= {NJOB * 32{1'b0}};
            resaddr_reg     <= {NJOB * 32{1'b0}};
            codes_reg       <= {NJOB * `BRQ_NCODE{1'b0}};
            epoch_reg       <= {2 * `BRQ_EPOCH_W{1'b0}};
            span_reg        <= {2 * `BRQ_SPAN_W{1'b0}};
            nc_reg          <= {2 * `BRQ_NC_W{1'b0}};
            ncell_reg       <= 12'd0;
            nsat_reg        <= 10'd0;
            sign_reg        <= 2'b00;
            thr_reg         <= {2 * `BRQ_THR_W{1'b0}};
            nclog_reg       <= 8'd0;
            num_reg         <= {2 * JBW{1'b0}};
            alloc_num_reg   <= {JBW{1'b0}};
            fetch_num_reg   <= {JBW{1'b0}};
            fetch_job_reg   <= 1'b0;
            gnt_num_reg     <= {JBW{1'b0}};
            rec_ptr_reg     <= {JBW{1'b0}};
            rec_at_reg      <= {{(NJOB - 1) {1'b0}}, 1'b1};
            rec_index_reg   <= 16'd0;
            enable_last_reg <= 1'b0;
            error           <= 1'b0;
            err_info        <= 17'd0;
            dring_tail      <= 16'd0;
            rring_head      <= 16'd0;
            ev_record       <= 1'b0;
            ev_error        <= 1'b0;
        end else begin
            ev_record       <= 1'b0;
            ev_error        <= 1'b0;
            enable_last_reg <= enable;
            occ_reg         <= occ_next;
            acc_reg         <= acc_next;
            cmt_reg         <= cmt_next;
            abt_reg         <= abt_next;
            ftg_reg         <= ftg_next;
            gtg_reg         <= gtg_next;
            kd_reg          <= kd_next;

            if (enable && !enable_last_reg) begin
                error <= 1'b0;
            end

            if (gp_move) begin
                gnt_num_reg <= gp_after;
            end

            // LATE FIELDS
            // Written ahead of this cycle's events, which all follow the late ones
            for (k = 0; k < NJOB; k = k + 1) begin
                if (span_late_reg[k]) begin
                    status_reg[2*k+:2] <= `BRQ_STATUS_FAILED;
                    cause_reg[4*k+:4]  <= `BRQ_CAUSE_SPAN;
                    sat_reg[k]         <= 1'b0;
                    aexp_reg[8*k+:8]   <= 8'd0;
                end
            end
            if (commit_late_reg) begin
                sat_reg[commit_num_reg]        <= commit_fields_reg[0];
                aexp_reg[8*commit_num_reg+:8]  <= commit_fields_reg[8:1];
                rnsat_reg[5*commit_num_reg+:5] <= commit_fields_reg[13:9];
            end

            // ALLOCATION
            if (here_alloc) begin
                rej_reg[alloc_num_reg]       <= 1'b0;
                gdone_reg[alloc_num_reg]     <= 1'b0;
                fin_reg[alloc_num_reg]       <= 1'b0;
                fetch_job_reg                <= alloc_slot;
                fetch_num_reg                <= alloc_num_reg;
                alloc_num_reg                <= alloc_num_reg + ONE;
                num_reg[JBW*alloc_slot+:JBW] <= alloc_num_reg;
            end

            // DESCRIPTOR WORDS 0 AND 1
            if (here_word && !word_index) begin
                epoch_reg[`BRQ_EPOCH_W*fetch_job_reg+:`BRQ_EPOCH_W] <= word_data[`BRQ_D0_EPOCH];
                span_reg[`BRQ_SPAN_W*fetch_job_reg+:`BRQ_SPAN_W]    <= word_data[`BRQ_D0_SPAN];
                nc_reg[`BRQ_NC_W*fetch_job_reg+:`BRQ_NC_W]          <= word_nc;
                ncell_reg[6*fetch_job_reg+:6]                       <= word_data[`BRQ_D0_NCELL];
                nsat_reg[5*fetch_job_reg+:5]                        <= word_data[`BRQ_D0_NSAT];
                sign_reg[fetch_job_reg]                             <= word_data[`BRQ_D0_SIGN];
                thr_reg[`BRQ_THR_W*fetch_job_reg+:`BRQ_THR_W]       <= word_data[`BRQ_D0_THR];
                rnsat_reg[5*fetch_num_reg+:5]                       <= word_data[`BRQ_D0_NSAT];
            end
            if (here_word && word_index) begin
                jobid_reg[32*fetch_num_reg+:32]   <= word_data[`BRQ_D1_JOBID];
                resaddr_reg[32*fetch_num_reg+:32] <= word_data[`BRQ_D1_RESADDR];
            end

            // FETCH END
            if (here_fdone) begin
                dring_tail <= dring_tail + 16'd1;
            end
            if (here_ferr) begin
                alloc_num_reg <= fetch_num_reg;
                error         <= 1'b1;
                err_info      <= {1'b0, dring_tail};
                ev_error      <= 1'b1;
            end

            // VALIDATION RESULT
            // Everything is loaded whatever the answer, which keeps val_ok off the write
            // enables. The allocation cleared the flags, every record field of an accepted job
            // is written again before its record, and a rejected job's slot is never granted.
            if (here_val) begin
                rej_reg[val_num]                          <= ~val_ok;
                gdone_reg[val_num]                        <= ~val_ok;
                fin_reg[val_num]                          <= ~val_ok;
                codes_reg[`BRQ_NCODE*val_num+:`BRQ_NCODE] <= val_codes;
                status_reg[2*val_num+:2]                  <= `BRQ_STATUS_REJECTED;
                cause_reg[4*val_num+:4]                   <= val_cause;
                sat_reg[val_num]                          <= 1'b0;
                aexp_reg[8*val_num+:8]                    <= 8'd0;
                nclog_reg[4*val_job+:4]                   <= val_nclog;
            end

            for (k = 0; k < NJOB; k = k + 1) begin
                // LAST GRANT
                if (gnt_last_valid && gnt_last_jid == {ME, k[JBW-1:0]}) begin
                    gdone_reg[k] <= 1'b1;
                end

                // LAUNCHED BLOCKS
                case ({
                    launch_blk_valid && launch_blk_jid == {ME, k[JBW-1:0]},
                    done_valid && done_jid == {ME, k[JBW-1:0]}
                })
                    2'b10:   bout_reg[5*k+:5] <= bout_reg[5*k+:5] + 5'd1;
                    2'b01:   bout_reg[5*k+:5] <= bout_reg[5*k+:5] - 5'd1;
                    default: bout_reg[5*k+:5] <= bout_reg[5*k+:5];
                endcase

                // REFUSED SPAN
                if (span_hit[k]) begin
                    gdone_reg[k] <= 1'b1;
                end

                // CD JOB FAILED
                if (cd_fail_valid && cd_fail_jid == {ME, k[JBW-1:0]} && !killed[k] && !cmt_reg[k])
                begin
                    gdone_reg[k]       <= 1'b1;
                    status_reg[2*k+:2] <= `BRQ_STATUS_FAILED;
                    cause_reg[4*k+:4]  <= cd_fail_cause;
                    sat_reg[k]         <= 1'b0;
                    aexp_reg[8*k+:8]   <= 8'd0;
                end

                // ABORT
                if (abort && occ_reg[k] && acc_reg[k] && !cmt_reg[k] && !killed[k]) begin
                    gdone_reg[k]       <= 1'b1;
                    status_reg[2*k+:2] <= `BRQ_STATUS_ABORTED;
                    cause_reg[4*k+:4]  <= `BRQ_CAUSE_NONE;
                    sat_reg[k]         <= 1'b0;
                    aexp_reg[8*k+:8]   <= 8'd0;
                end

                // RESULTS WRITTEN
                if (result_valid && result_jid == {ME, k[JBW-1:0]}) begin
                    fin_reg[k]         <= 1'b1;
                    status_reg[2*k+:2] <= result_err ? `BRQ_STATUS_FAILED : `BRQ_STATUS_DONE;
                    cause_reg[4*k+:4]  <= result_err ? `BRQ_CAUSE_RESULT : `BRQ_CAUSE_NONE;
                    if (result_err) begin
                        aexp_reg[8*k+:8] <= 8'd0;
                    end
                end
            end

            // ABNORMAL END
            // A job leaves only once its entries are released, so its codes stay in use until then
            if (ended[rp] && !fin_reg[rp]) begin
                fin_reg[rp] <= 1'b1;
            end

            // RECORD WRITTEN
            if (here_rec) begin
                codes_reg[`BRQ_NCODE*rp+:`BRQ_NCODE] <= {`BRQ_NCODE{1'b0}};
                rec_ptr_reg                          <= rp + ONE;
                rec_at_reg                           <= {rec_at_reg[NJOB-2:0], rec_at_reg[NJOB-1]};
                rec_index_reg                        <= rec_index_reg + 16'd1;
            end
            if (here_rec && !record_err) begin
                rring_head <= rring_head + 16'd1;
                ev_record  <= 1'b1;
            end

            // A failed record leaves rring_head, so the next record of the context takes the same
            // ring slot. The jobs behind it still go on to their own records in the error state.
            if (here_rec && record_err) begin
                error    <= 1'b1;
                err_info <= {1'b1, jobid_reg[32*rp+:16]};
                ev_error <= 1'b1;
            end
        end
    end

    // OUTPUTS
    assign job_epoch = epoch_reg;
    assign job_span = span_reg;
    assign job_nc = nc_reg;
    assign job_ncell = ncell_reg;
    assign job_nsat = nsat_reg;
    assign job_sign = sign_reg;
    assign job_thr = thr_reg;
    assign job_nclog = nclog_reg;
    assign job_num = num_reg;
    assign job_resaddr = resaddr_reg;
    assign job_sats = rnsat_reg;
    assign job_dead = killed;

    reg [`BRQ_NCODE-1:0] codes_any;
    reg [3:0] accepted;
    always @(*) begin
        codes_any = {`BRQ_NCODE{1'b0}};
        accepted  = 4'd0;
        for (n = 0; n < NJOB; n = n + 1) begin
            codes_any = codes_any
                | (codes_reg[`BRQ_NCODE*n+:`BRQ_NCODE] & {`BRQ_NCODE{occ_reg[n] & acc_reg[n]}});
            accepted = accepted + {3'd0, occ_reg[n] & acc_reg[n]};
        end
    end
    assign codes_used = codes_any;
    assign busy = |occ_reg;

    // Backlogged as the host sees it. A full record ring is the one wait that does not count.
    wire job_left = |(occ_reg & acc_reg & ~gdone_reg & ~killed);
    assign backlog = job_left
        | (enable & ~drain & ~error & (dring_head != dring_tail) & record_free);
    assign aborting = |(abt_reg & occ_reg);
    assign jobs = accepted;

endmodule

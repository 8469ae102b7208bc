// CD job flow of the scheduler: scan states, geometry events, scan slot grants and CD failures
`include "brq_defs.vh"

module brq_sched_cd (
    input wire clk,
    input wire rst_n,

    // VALIDATION
    input wire                           val_valid,
    input wire [         `BRQ_CTX_W-1:0] val_ctx,
    input wire                           val_job,
    input wire [         `BRQ_JOB_W-1:0] val_num,
    input wire                           val_ok,
    input wire                           val_cd,
    input wire [      3*`BRQ_AXI_DW-1:0] val_grid,
    input wire [        `BRQ_CELL_W-1:0] val_cell,
    input wire [                   11:0] val_scans,
    input wire [      2*`BRQ_NCTX*5-1:0] job_nsat,
    input wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_dead,

    // GRANTS
    input wire                             push_valid,
    // Only the kind, context, job and first-block fields mark a job's start
    input wire [           `BRQ_TAG_W-1:0] push_tag,
    input wire                             gnt_last_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] gnt_last_jid,
    input wire                             scan_gnt_valid,
    input wire [           `BRQ_CTX_W-1:0] scan_gnt_ctx,

    // SCAN SLOTS IN THE CHAIN
    input wire                  launch_valid,
    // Only the kind, context and job fields count a scan slot
    input wire [`BRQ_TAG_W-1:0] launch_tag,
    input wire                  scan_done_valid,
    input wire [`BRQ_TAG_W-1:0] scan_done_tag,

    // PEAKS WRITTEN
    input wire                             peaks_valid,
    input wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] peaks_jid,
    input wire                             peaks_err,

    // CD UNIT
    output reg                      job_valid,
    output reg  [   `BRQ_CTX_W-1:0] job_ctx,
    output reg  [   `BRQ_JOB_W-1:0] job_job,
    output reg                      job_state,
    output reg  [     `BRQ_SAT_W:0] job_k,
    output reg  [  `BRQ_CELL_W-1:0] job_cell,
    output reg  [3*`BRQ_AXI_DW-1:0] job_grid,
    input  wire                     geo_done_valid,
    input  wire [   `BRQ_CTX_W-1:0] geo_done_ctx,
    input  wire                     geo_done_state,
    input  wire                     geo_done_err,

    // JOB FLAGS
    output wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_cd,
    output wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_hold,
    output wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_peaks,

    // SCAN GRANTS
    output wire [            `BRQ_NCTX-1:0] scan_phase,
    output wire [            `BRQ_NCTX-1:0] scan_avail,
    output wire [            `BRQ_NCTX-1:0] scan_wait,
    output wire [          `BRQ_NCTX*3-1:0] scan_bits,        // SFIRST, SLAST, SSTATE
    output reg                              scan_last_valid,
    output reg  [`BRQ_CTX_W+`BRQ_JOB_W-1:0] scan_last_jid,

    // FAILURES
    output reg                             fail_valid,
    output reg [`BRQ_CTX_W+`BRQ_JOB_W-1:0] fail_jid,
    output reg [                      3:0] fail_cause
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam JBW = `BRQ_JOB_W;
    localparam JW = CW + JBW;
    localparam NJOB = `BRQ_NJOB;
    localparam NALL = NCTX * NJOB;
    localparam NSLOT = 2 * NCTX;
    localparam GW = 3 * `BRQ_AXI_DW;

    // PER JOB
    reg [NALL-1:0] cd_reg;
    reg [NALL-1:0] state_reg;  // scan state taken at acceptance
    reg [NALL-1:0] owed_reg;  // geometry done not yet seen
    reg [NALL-1:0] geo_ok_reg;
    reg [NALL-1:0] peaks_reg;
    reg [NALL*3-1:0] out_reg;  // scan slots launched and not yet at ncacc

    // PER DESCRIPTOR SLOT
    reg [NSLOT*GW-1:0] grid_reg;
    reg [NSLOT*5-1:0] cell_reg;
    reg [NSLOT*12-1:0] scans_reg;

    // PER CONTEXT
    reg [NCTX-1:0] next_state_reg;
    reg [NCTX-1:0] phase_reg;  // blocks granted, scan slots left
    reg [NCTX*JBW-1:0] phase_job_reg;
    reg [NCTX*12-1:0] left_reg;
    reg [NCTX-1:0] first_reg;

    // GEOMETRY ORDER PER CONTEXT AND STATE
    // cd answers the reads of a state in the order of their jobs, at most two deep.
    reg [NSLOT*JBW-1:0] geo_head_reg;
    reg [NSLOT*JBW-1:0] geo_next_reg;
    reg [NSLOT*2-1:0] geo_count_reg;

    reg pk_fail_reg;
    reg [JW-1:0] pk_fail_jid_reg;

    // EVENT DECODE
    wire [JW-1:0] val_jid = {val_ctx, val_num};
    wire [CW:0] val_slot = {val_ctx, val_job};
    wire val_take = val_valid & val_ok & val_cd;

    // JOB START
    // The first block grant is looked up over two cycles to keep the job table off the grant
    // path. A job that has ended by then is not sent, so a kill always follows its job_valid.
    reg lead_reg;
    reg [JW-1:0] lead_jid_reg;
    reg go_reg;
    reg [JW-1:0] go_jid_reg;
    reg go_state_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            lead_reg     <= 1'b0;
            lead_jid_reg <= {JW{1'b0}};
            go_reg       <= 1'b0;
            go_jid_reg   <= {JW{1'b0}};
            go_state_reg <= 1'b0;
        end else begin
            lead_reg <= push_valid & (push_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK)
                & push_tag[`BRQ_TAG_JFIRST];
            lead_jid_reg <= {push_tag[`BRQ_TAG_CTX], push_tag[`BRQ_TAG_JOB]};
            go_reg <= lead_reg & cd_reg[lead_jid_reg];
            go_jid_reg <= lead_jid_reg;
            go_state_reg <= state_reg[lead_jid_reg];
        end
    end
    wire start = go_reg & ~job_dead[go_jid_reg];
    wire [JW-1:0] start_jid = go_jid_reg;
    wire [CW:0] start_slot = {go_jid_reg[JW-1:JBW], go_jid_reg[0]};
    wire [CW:0] start_queue = {go_jid_reg[JW-1:JBW], go_state_reg};

    wire [CW:0] done_queue = {geo_done_ctx, geo_done_state};
    wire [JBW-1:0] done_num = geo_head_reg[done_queue*JBW+:JBW];
    wire [JW-1:0] done_jid = {geo_done_ctx, done_num};
    wire geo_fail = geo_done_valid & geo_done_err & ~job_dead[done_jid];

    wire [CW:0] last_slot = {gnt_last_jid[JW-1:JBW], gnt_last_jid[0]};
    wire scan_start = gnt_last_valid & cd_reg[gnt_last_jid];

    wire [JW-1:0] scan_jid = {scan_gnt_ctx, phase_job_reg[scan_gnt_ctx*JBW+:JBW]};

    wire launch_scan = launch_valid & (launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_SCAN);
    wire [JW-1:0] launch_jid = {launch_tag[`BRQ_TAG_CTX], launch_tag[`BRQ_TAG_JOB]};
    wire done_scan = scan_done_valid & (scan_done_tag[`BRQ_TAG_KIND] == `BRQ_KIND_SCAN);
    wire [JW-1:0] scan_done_jid = {scan_done_tag[`BRQ_TAG_CTX], scan_done_tag[`BRQ_TAG_JOB]};

    integer n;
    integer q;
    always @(posedge clk) begin
        if (!rst_n) begin
            cd_reg          <= {NALL{1'b0}};
            state_reg       <= {NALL{1'b0}};
            owed_reg        <= {NALL{1'b0}};
            geo_ok_reg      <= {NALL{1'b0}};
            peaks_reg       <= {NALL{1'b0}};
            out_reg         <= {NALL * 3{1'b0}};
            grid_reg        <= {NSLOT * GW{1'b0}};
            cell_reg        <= {NSLOT * 5{1'b0}};
            scans_reg       <= {NSLOT * 12{1'b0}};
            next_state_reg  <= {NCTX{1'b0}};
            phase_reg       <= {NCTX{1'b0}};
            phase_job_reg   <= {NCTX * JBW{1'b0}};
            left_reg        <= {NCTX * 12{1'b0}};
            first_reg       <= {NCTX{1'b0}};
            geo_head_reg    <= {NSLOT * JBW{1'b0}};
            geo_next_reg    <= {NSLOT * JBW{1'b0}};
            geo_count_reg   <= {NSLOT * 2{1'b0}};
            pk_fail_reg     <= 1'b0;
            pk_fail_jid_reg <= {JW{1'b0}};
            job_valid       <= 1'b0;
            job_ctx         <= {CW{1'b0}};
            job_job         <= {JBW{1'b0}};
            job_state       <= 1'b0;
            job_k           <= {(`BRQ_SAT_W + 1) {1'b0}};
            job_cell        <= {`BRQ_CELL_W{1'b0}};
            job_grid        <= {GW{1'b0}};
            scan_last_valid <= 1'b0;
            scan_last_jid   <= {JW{1'b0}};
            fail_valid      <= 1'b0;
            fail_jid        <= {JW{1'b0}};
            fail_cause      <= 4'd0;
        end else begin
            job_valid       <= 1'b0;
            scan_last_valid <= 1'b0;
            fail_valid      <= 1'b0;

            // ACCEPTANCE
            // The context's CD jobs take scan states 0 and 1 in turn
            if (val_valid) begin
                cd_reg[val_jid]     <= val_take;
                peaks_reg[val_jid]  <= 1'b0;
                geo_ok_reg[val_jid] <= 1'b0;
                state_reg[val_jid]  <= next_state_reg[val_ctx];
            end
            if (val_take) begin
                next_state_reg[val_ctx] <= ~next_state_reg[val_ctx];
            end
            // A rejected CD descriptor writes its slot too, which keeps the cause off the write
            // enable of these 209 bits per slot. The slot is free from the fetch on.
            if (val_valid && val_cd) begin
                grid_reg[val_slot*GW+:GW]  <= val_grid;
                cell_reg[val_slot*5+:5]    <= val_cell;
                scans_reg[val_slot*12+:12] <= val_scans;
            end

            // FIRST BLOCK GRANTED
            if (start) begin
                job_valid             <= 1'b1;
                job_ctx               <= go_jid_reg[JW-1:JBW];
                job_job               <= go_jid_reg[JBW-1:0];
                job_state             <= go_state_reg;
                job_k                 <= job_nsat[start_slot*5+:5];
                job_cell              <= cell_reg[start_slot*5+:5];
                job_grid              <= grid_reg[start_slot*GW+:GW];
                owed_reg[start_jid]   <= 1'b1;
                geo_ok_reg[start_jid] <= 1'b0;
            end

            // GEOMETRY DONE
            if (geo_done_valid) begin
                owed_reg[done_jid]   <= 1'b0;
                geo_ok_reg[done_jid] <= ~geo_done_err;
            end

            // Queue of each state: the head answers the next geometry done
            for (q = 0; q < NSLOT; q = q + 1) begin
                case ({
                    start && start_queue == q[CW:0], geo_done_valid && done_queue == q[CW:0]
                })
                    2'b10: begin
                        if (geo_count_reg[2*q+:2] == 2'd0) begin
                            geo_head_reg[q*JBW+:JBW] <= go_jid_reg[JBW-1:0];
                        end else begin
                            geo_next_reg[q*JBW+:JBW] <= go_jid_reg[JBW-1:0];
                        end
                        geo_count_reg[2*q+:2] <= geo_count_reg[2*q+:2] + 2'd1;
                    end
                    2'b01: begin
                        geo_head_reg[q*JBW+:JBW] <= geo_next_reg[q*JBW+:JBW];
                        geo_count_reg[2*q+:2]    <= geo_count_reg[2*q+:2] - 2'd1;
                    end
                    2'b11: begin
                        if (geo_count_reg[2*q+:2] == 2'd1) begin
                            geo_head_reg[q*JBW+:JBW] <= go_jid_reg[JBW-1:0];
                        end else begin
                            geo_head_reg[q*JBW+:JBW] <= geo_next_reg[q*JBW+:JBW];
                            geo_next_reg[q*JBW+:JBW] <= go_jid_reg[JBW-1:0];
                        end
                    end
                    default: begin
                    end
                endcase
            end

            // SCAN SLOTS IN THE CHAIN
            for (n = 0; n < NALL; n = n + 1) begin
                case ({
                    launch_scan && launch_jid == n[JW-1:0], done_scan && scan_done_jid == n[JW-1:0]
                })
                    2'b10:   out_reg[3*n+:3] <= out_reg[3*n+:3] + 3'd1;
                    2'b01:   out_reg[3*n+:3] <= out_reg[3*n+:3] - 3'd1;
                    default: out_reg[3*n+:3] <= out_reg[3*n+:3];
                endcase
            end

            // SCAN GRANTS
            if (scan_start) begin
                phase_reg[gnt_last_jid[JW-1:JBW]]              <= 1'b1;
                phase_job_reg[gnt_last_jid[JW-1:JBW]*JBW+:JBW] <= gnt_last_jid[JBW-1:0];
                left_reg[gnt_last_jid[JW-1:JBW]*12+:12]        <= scans_reg[last_slot*12+:12];
                first_reg[gnt_last_jid[JW-1:JBW]]              <= 1'b1;
            end
            if (scan_gnt_valid) begin
                left_reg[scan_gnt_ctx*12+:12] <= left_reg[scan_gnt_ctx*12+:12] - 12'd1;
                first_reg[scan_gnt_ctx]       <= 1'b0;
                if (left_reg[scan_gnt_ctx*12+:12] == 12'd1) begin
                    phase_reg[scan_gnt_ctx] <= 1'b0;
                    scan_last_valid         <= 1'b1;
                    scan_last_jid           <= scan_jid;
                end
            end
            // A killed or failed job grants no more scan slots
            for (n = 0; n < NCTX; n = n + 1) begin
                if (phase_reg[n] && job_dead[{n[CW-1:0], phase_job_reg[n*JBW+:JBW]}]) begin
                    phase_reg[n] <= 1'b0;
                end
            end

            // PEAKS WRITTEN
            if (peaks_valid && !peaks_err) begin
                peaks_reg[peaks_jid] <= 1'b1;
            end

            // FAILURES
            // A geometry error goes first, and a result error of the same cycle follows it.
            if (peaks_valid && peaks_err) begin
                pk_fail_reg     <= 1'b1;
                pk_fail_jid_reg <= peaks_jid;
            end
            if (geo_fail) begin
                fail_valid <= 1'b1;
                fail_jid   <= done_jid;
                fail_cause <= `BRQ_CAUSE_GEOMETRY;
            end else if (pk_fail_reg) begin
                fail_valid  <= 1'b1;
                fail_jid    <= pk_fail_jid_reg;
                fail_cause  <= `BRQ_CAUSE_RESULT;
                pk_fail_reg <= peaks_valid & peaks_err;
            end
        end
    end

    // OUTPUTS
    genvar c;
    genvar j;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
            wire [JW-1:0] jid = {c[CW-1:0], phase_job_reg[c*JBW+:JBW]};
            wire live = phase_reg[c] & ~job_dead[jid];
            // The context takes the last scan grant as its job's last grant a cycle after the
            // phase ends, so the phase is held over that cycle to keep the cell loader off
            assign scan_phase[c] = phase_reg[c]
                | (scan_last_valid & (scan_last_jid[JW-1:JBW] == c[CW-1:0]));
            assign scan_avail[c] = live & geo_ok_reg[jid];
            assign scan_wait[c] = live & ~geo_ok_reg[jid];
            assign scan_bits[3*c] = first_reg[c];
            assign scan_bits[3*c+1] = (left_reg[c*12+:12] == 12'd1);
            assign scan_bits[3*c+2] = state_reg[jid];
        end
        for (j = 0; j < NALL; j = j + 1) begin : g_job
            assign job_hold[j] = owed_reg[j] | (out_reg[3*j+:3] != 3'd0);
        end
    endgenerate

    assign job_cd    = cd_reg;
    assign job_peaks = peaks_reg;

endmodule

// Result block and record writes through the memory write client
`include "brq_defs.vh"

module brq_sched_write #(
    parameter CD_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // RECORDS
    input wire [            `BRQ_NCTX-1:0] rec_req,
    input wire [`BRQ_NCTX*`BRQ_AXI_DW-1:0] rec_word0,
    input wire [         `BRQ_NCTX*16-1:0] rec_index,
    input wire [`BRQ_NCTX*`BRQ_AXI_AW-1:0] rring_base,
    input wire [          `BRQ_NCTX*4-1:0] rring_log2,
    input wire [         `BRQ_NCTX*16-1:0] rring_head,

    // RESULTS FROM DETECTION
    input  wire                              res_valid,
    output wire                              res_ready,
    input  wire [           `BRQ_AXI_DW-1:0] res_data,
    input  wire                              res_last,
    input  wire [            `BRQ_CTX_W-1:0] res_ctx,
    input  wire [            `BRQ_JOB_W-1:0] res_job,
    input  wire                              res_cd,
    input  wire [`BRQ_NCTX*`BRQ_NJOB*32-1:0] job_resaddr,
    input  wire [ `BRQ_NCTX*`BRQ_NJOB*5-1:0] job_sats,

    // COLLECTIVE RESULTS FROM CD
    input  wire                           cres_valid,
    output wire                           cres_ready,
    input  wire [        `BRQ_AXI_DW-1:0] cres_data,
    input  wire                           cres_last,
    input  wire [         `BRQ_CTX_W-1:0] cres_ctx,
    input  wire [         `BRQ_JOB_W-1:0] cres_job,
    input  wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_dead,
    input  wire [`BRQ_NCTX*`BRQ_NJOB-1:0] job_peaks,

    // KILL
    input wire                  kill_next,
    input wire [`BRQ_CTX_W-1:0] kill_next_ctx,
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // ABORT
    input wire [          `BRQ_NCTX-1:0] ctx_abort,
    input wire [`BRQ_NCTX*`BRQ_NJOB-1:0] kill_mask,
    input wire [          `BRQ_NCTX-1:0] kill_hold,

    // WRITE CLIENT
    output wire                   wr_req_valid,
    input  wire                   wr_req_ready,
    output wire [`BRQ_AXI_AW-1:0] wr_req_addr,
    output wire [            3:0] wr_req_len,
    output wire                   wr_data_valid,
    input  wire                   wr_data_ready,
    output wire [`BRQ_AXI_DW-1:0] wr_data,
    output wire                   wr_data_last,
    input  wire                   wr_done_valid,
    input  wire                   wr_done_err,

    // EVENTS
    output wire                             commit_valid,
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] commit_jid,
    output wire                             commit_cd,
    output wire                             cd_commit_valid,
    output wire [`BRQ_CTX_W+`BRQ_JOB_W-1:0] cd_commit_jid,
    output reg                              peaks_valid,
    output reg  [`BRQ_CTX_W+`BRQ_JOB_W-1:0] peaks_jid,
    output reg                              peaks_err,
    output reg                              result_valid,
    output reg  [`BRQ_CTX_W+`BRQ_JOB_W-1:0] result_jid,
    output reg                              result_err,
    output wire                             record_valid,
    output wire [           `BRQ_CTX_W-1:0] record_ctx,
    output wire                             record_err
);

    localparam NCTX = `BRQ_NCTX;
    localparam CW = `BRQ_CTX_W;
    localparam JW = CW + `BRQ_JOB_W;
    localparam NALL = NCTX * `BRQ_NJOB;

    localparam [3:0] W_IDLE = 4'd0;
    localparam [3:0] W_RADDR = 4'd1;
    localparam [3:0] W_RADDR_HI = 4'd2;
    localparam [3:0] W_RREQ = 4'd3;
    localparam [3:0] W_RDATA = 4'd4;
    localparam [3:0] W_BLOAD = 4'd5;
    localparam [3:0] W_BLEN = 4'd6;
    localparam [3:0] W_BREQ = 4'd7;
    localparam [3:0] W_BDATA = 4'd8;
    localparam [3:0] W_BWAIT = 4'd9;
    localparam [3:0] W_BADD = 4'd10;
    localparam [3:0] W_DRAIN = 4'd11;
    localparam [3:0] W_COFF = 4'd12;
    localparam [3:0] W_CADD = 4'd13;

    genvar c;

    reg     [   3:0] state_reg;
    reg     [CW-1:0] ctx_reg;
    reg     [JW-1:0] jid_reg;
    reg     [CW-1:0] last_ctx_reg;
    reg     [  15:0] addr_lo_reg;
    reg     [  15:0] addr_hi_reg;
    reg              carry_reg;
    reg     [   7:0] left_reg;  // result words still to write
    reg     [   4:0] len_reg;  // beats of the burst
    reg     [   4:0] beat_reg;
    reg              err_reg;
    reg              last_seen_reg;
    reg              rec_pending_reg;  // record sent, response not yet seen
    reg              peaks_cd_reg;  // peaks of a CD job, ahead of its commit point
    reg              src_cd_reg;  // collective result from cd
    reg              cut_reg;  // a kill stopped the peaks, the burst is padded

    // RECORD PICK
    reg     [CW-1:0] pick;
    integer          i;
    always @(*) begin
        pick = last_ctx_reg;
        for (i = NCTX; i >= 1; i = i - 1) begin
            if (rec_req[(last_ctx_reg+i[CW-1:0])%NCTX]) begin
                pick = last_ctx_reg + i[CW-1:0];
            end
        end
    end
    wire pick_any = |rec_req;

    // RECORD ADDRESS
    // The ring base is 16-byte aligned, so its low four bits are not read. The low sum of
    // every context is formed ahead of the mux on ctx_reg, which keeps that mux off the adder.
    wire [13*NCTX-1:0] ring_lo;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_ring
            wire [3:0] r_log2 = rring_log2[c*4+:4];
            wire [7:0] r_head = rring_head[c*16+:8];
            wire [7:0] r_mask = (r_log2 >= 4'd8) ? 8'hFF : ((8'd1 << r_log2) - 8'd1);
            assign ring_lo[13*c+:13] = {1'b0, rring_base[c*`BRQ_AXI_AW+4+:12]}
                + {5'd0, r_head & r_mask};
        end
    endgenerate
    wire [12:0] r_lo = ring_lo[13*ctx_reg+:13];
    wire [15:0] r_hi = rring_base[ctx_reg*`BRQ_AXI_AW+16+:16];

    // SUMMARY ACCEPTANCE
    wire [JW-1:0] res_jid = {res_ctx, res_job};
    // An abort wins over a summary offered in its own cycle or while its kill waits, so the
    // commit point always follows the abort. The kill then drops the result in detection.
    // A summary waits while its context holds for a kill, a registered cover of every job's
    // kill mask and of a kill that starts in this cycle. It keeps the kill requests off the
    // acceptance, at the cost of a short wait for the other jobs of that context.
    wire kill_here = kill_hold[res_ctx] | (kill_valid & (kill_ctx == res_ctx));
    wire abort_here = ctx_abort[res_ctx];
    // One record at a time waits for its response. A result burst may be issued meanwhile,
    // because responses return in request order and the record's comes first.
    wire pick_go = pick_any & ~rec_pending_reg;
    wire take_summary = (state_reg == W_IDLE) & ~pick_go & res_valid & ~kill_here & ~abort_here;

    // The collective result is the commit point of a CD job, taken only behind its peaks.
    // The job and context are decoded into registers a cycle ahead and read only while the
    // hand-off still names the same job, which keeps cd's job register off the table lookups.
    // cd sets its job at least two cycles before it offers the result, so no cycle is lost.
    wire [JW-1:0] cres_jid = {cres_ctx, cres_job};
    reg [JW-1:0] cres_jid_reg;
    reg [NCTX-1:0] cres_ctx_at_reg;
    reg [NALL-1:0] cres_at_reg;
    always @(posedge clk) begin
        if (!rst_n) begin
            cres_jid_reg    <= {JW{1'b0}};
            cres_ctx_at_reg <= {NCTX{1'b0}};
            cres_at_reg     <= {NALL{1'b0}};
        end else begin
            cres_jid_reg    <= cres_jid;
            cres_ctx_at_reg <= {{(NCTX - 1) {1'b0}}, 1'b1} << cres_ctx;
            cres_at_reg     <= {{(NALL - 1) {1'b0}}, 1'b1} << cres_jid;
        end
    end

    wire [NCTX-1:0] ctx_stop;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_stop
            localparam [CW-1:0] CTX = c;
            assign ctx_stop[c] = ctx_abort[c] | (kill_next & (kill_next_ctx == CTX))
                | (kill_valid & (kill_ctx == CTX));
        end
    endgenerate
    wire cres_same = (cres_jid == cres_jid_reg);
    wire cres_stop = |(ctx_stop & cres_ctx_at_reg);
    wire cres_ok = |(job_peaks & ~kill_mask & ~job_dead & cres_at_reg);
    wire take_cd = (CD_BUILD != 0) & (state_reg == W_IDLE) & ~pick_go & ~take_summary
        & cres_valid & cres_same & ~cres_stop & cres_ok;

    // A kill of a CD job stops det's words of its peaks without a last word. W_COFF still
    // holds the flag loaded in W_IDLE, which belongs to no summary.
    wire cut_now = peaks_cd_reg & (state_reg != W_IDLE) & (state_reg != W_COFF) & kill_valid
        & (kill_ctx == jid_reg[JW-1:`BRQ_JOB_W]) & kill_jobs[jid_reg[`BRQ_JOB_W-1:0]];

    // STREAM SOURCE
    wire s_valid = src_cd_reg ? cres_valid : res_valid;
    wire [`BRQ_AXI_DW-1:0] s_data = src_cd_reg ? cres_data : res_data;
    wire s_last = src_cd_reg ? cres_last : res_last;

    // BURST LENGTH
    wire [9:0] to_page = 10'd512 - {1'b0, addr_lo_reg[11:3]};
    wire [7:0] len_a = (left_reg > 8'd16) ? 8'd16 : left_reg;
    wire [4:0] len_b = (to_page < {2'b00, len_a}) ? to_page[4:0] : len_a[4:0];

    // FIRST BURST OF A SUMMARY
    wire [31:0] job_addr = job_resaddr[jid_reg*32+:32];
    wire [4:0] job_nsat = job_sats[jid_reg*5+:5];
    wire [9:0] first_to_page = 10'd512 - {1'b0, job_addr[11:3]};
    wire [7:0] first_left = {job_nsat, 3'd0};
    wire [7:0] first_a = (first_left > 8'd16) ? 8'd16 : first_left;
    wire [4:0] first_len = (first_to_page < {2'b00, first_a}) ? first_to_page[4:0] : first_a[4:0];

    // RESULT STREAM
    wire in_burst = (state_reg == W_BDATA);
    // The drain takes words only until the job's last one, so the next job's summary is left
    // waiting in detection
    wire draining = (state_reg == W_DRAIN) & ~last_seen_reg & ~cut_reg;
    wire beat_out = in_burst & (s_valid | cut_reg) & wr_data_ready;
    wire s_take = (beat_out & ~cut_reg) | (draining & s_valid);
    wire res_take = take_summary | (s_take & ~src_cd_reg);
    wire [16:0] step_lo = {1'b0, addr_lo_reg} + {9'd0, len_reg, 3'd0};
    wire [16:0] coff_lo = {1'b0, addr_lo_reg} + {6'd0, left_reg[4:0], 6'd0};

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg       <= W_IDLE;
            ctx_reg         <= {CW{1'b0}};
            jid_reg         <= {JW{1'b0}};
            last_ctx_reg    <= {CW{1'b1}};
            addr_lo_reg     <= 16'd0;
            addr_hi_reg     <= 16'd0;
            carry_reg       <= 1'b0;
            left_reg        <= 8'd0;
            len_reg         <= 5'd0;
            beat_reg        <= 5'd0;
            err_reg         <= 1'b0;
            last_seen_reg   <= 1'b0;
            rec_pending_reg <= 1'b0;
            peaks_cd_reg    <= 1'b0;
            src_cd_reg      <= 1'b0;
            cut_reg         <= 1'b0;
            peaks_valid     <= 1'b0;
            peaks_jid       <= {JW{1'b0}};
            peaks_err       <= 1'b0;
            result_valid    <= 1'b0;
            result_jid      <= {JW{1'b0}};
            result_err      <= 1'b0;
        end else begin
            result_valid <= 1'b0;
            peaks_valid  <= 1'b0;

            if (cut_now) begin
                cut_reg <= 1'b1;
            end

            if (state_reg == W_RDATA && wr_data_ready && beat_reg == 5'd1) begin
                rec_pending_reg <= 1'b1;
            end else if (wr_done_valid) begin
                rec_pending_reg <= 1'b0;
            end

            if ((res_take && res_last) || (s_take && src_cd_reg && cres_last)) begin
                last_seen_reg <= 1'b1;
            end

            case (state_reg)
                W_IDLE: begin
                    // A summary's flags are loaded in every idle cycle, so that only the state
                    // and the job wait for the acceptance. A record leaves these registers
                    // unread, and a CD result sets its own in W_COFF.
                    err_reg       <= 1'b0;
                    last_seen_reg <= res_last;
                    peaks_cd_reg  <= (CD_BUILD != 0) & res_cd & ~pick_go;
                    src_cd_reg    <= 1'b0;
                    cut_reg       <= 1'b0;
                    // jid_reg is read only by a summary or a CD result, so it loads whatever
                    // the pick. That keeps the kill checks of take_cd off its enable.
                    jid_reg       <= (take_summary || CD_BUILD == 0) ? res_jid : cres_jid;
                    if (pick_go) begin
                        ctx_reg      <= pick;
                        last_ctx_reg <= pick;
                        state_reg    <= W_RADDR;
                    end else if (take_summary) begin
                        state_reg <= W_BLOAD;
                    end else if (take_cd) begin
                        state_reg <= W_COFF;
                    end
                end

                // A summary's first burst is set up from the job table with jid_reg, in place of
                // W_BLEN. Reading the table with the result port's job number would put that
                // select between the port and these registers.
                W_BLOAD: begin
                    addr_lo_reg <= job_addr[15:0];
                    addr_hi_reg <= job_addr[31:16];
                    left_reg    <= first_left;
                    len_reg     <= first_len;
                    beat_reg    <= 5'd0;
                    state_reg   <= (job_nsat == 5'd0) ? W_DRAIN : W_BREQ;
                end

                // The collective result follows the peaks at RESADDR + 64 NSAT. The job table
                // is read in W_COFF and the offset added in W_CADD, which keeps the table's
                // select off the adder. left_reg holds NSAT in between.
                W_COFF: begin
                    addr_lo_reg   <= job_addr[15:0];
                    addr_hi_reg   <= job_addr[31:16];
                    left_reg      <= {3'd0, job_nsat};
                    last_seen_reg <= 1'b0;
                    peaks_cd_reg  <= 1'b0;
                    src_cd_reg    <= 1'b1;
                    state_reg     <= W_CADD;
                end
                W_CADD: begin
                    addr_lo_reg <= coff_lo[15:0];
                    carry_reg   <= coff_lo[16];
                    left_reg    <= left_reg + 8'd32;
                    state_reg   <= W_BADD;
                end

                // Record address, upper half a cycle later with the carry
                W_RADDR: begin
                    addr_lo_reg <= {r_lo[11:0], 4'd0};
                    carry_reg   <= r_lo[12];
                    state_reg   <= W_RADDR_HI;
                end
                W_RADDR_HI: begin
                    addr_hi_reg <= r_hi + {15'd0, carry_reg};
                    beat_reg    <= 5'd0;
                    state_reg   <= W_RREQ;
                end
                W_RREQ: begin
                    if (wr_req_ready) begin
                        state_reg <= W_RDATA;
                    end
                end
                W_RDATA: begin
                    if (wr_data_ready) begin
                        beat_reg <= beat_reg + 5'd1;
                        if (beat_reg == 5'd1) begin
                            state_reg <= W_IDLE;
                        end
                    end
                end

                W_BLEN: begin
                    len_reg   <= len_b;
                    beat_reg  <= 5'd0;
                    state_reg <= (left_reg == 8'd0 || cut_reg) ? W_DRAIN : W_BREQ;
                end
                W_BREQ: begin
                    if (wr_req_ready) begin
                        state_reg <= W_BDATA;
                    end
                end
                W_BDATA: begin
                    if (beat_out) begin
                        beat_reg <= beat_reg + 5'd1;
                        if (beat_reg == len_reg - 5'd1) begin
                            state_reg <= W_BWAIT;
                        end
                    end
                end
                W_BWAIT: begin
                    if (wr_done_valid && !rec_pending_reg) begin
                        err_reg     <= err_reg | wr_done_err;
                        left_reg    <= left_reg - {3'd0, len_reg};
                        addr_lo_reg <= step_lo[15:0];
                        carry_reg   <= step_lo[16];
                        state_reg   <= W_BADD;
                    end
                end
                W_BADD: begin
                    addr_hi_reg <= addr_hi_reg + {15'd0, carry_reg};
                    if (err_reg || left_reg == 8'd0 || cut_reg) begin
                        state_reg <= W_DRAIN;
                    end else begin
                        state_reg <= W_BLEN;
                    end
                end

                // Words left after an error are taken from detection and dropped
                // The peaks of a CD job end without a record, which follows the collective result
                W_DRAIN: begin
                    if (last_seen_reg || cut_reg || (s_valid && s_last)) begin
                        result_valid <= ~peaks_cd_reg;
                        result_jid   <= jid_reg;
                        result_err   <= err_reg;
                        peaks_valid  <= peaks_cd_reg & ~cut_reg & ~cut_now;
                        peaks_jid    <= jid_reg;
                        peaks_err    <= err_reg;
                        peaks_cd_reg <= 1'b0;
                        src_cd_reg   <= 1'b0;
                        cut_reg      <= 1'b0;
                        state_reg    <= W_IDLE;
                    end
                end

                default: state_reg <= W_IDLE;
            endcase
        end
    end

    // OUTPUTS
    wire rec_phase = (state_reg == W_RREQ) | (state_reg == W_RDATA);

    assign wr_req_valid = (state_reg == W_RREQ) | (state_reg == W_BREQ);
    assign wr_req_addr = {addr_hi_reg, addr_lo_reg};
    assign wr_req_len = rec_phase ? 4'd1 : len_reg[3:0] - 4'd1;
    assign wr_data_valid = (state_reg == W_RDATA) | (in_burst & (s_valid | cut_reg));
    assign wr_data        = (state_reg == W_RDATA)
        ? ((beat_reg == 5'd0) ? rec_word0[ctx_reg*`BRQ_AXI_DW+:`BRQ_AXI_DW]
                              : {48'd0, rec_index[ctx_reg*16+:16]})
        : (cut_reg ? {`BRQ_AXI_DW{1'b0}} : s_data);
    assign wr_data_last   = (state_reg == W_RDATA) ? (beat_reg == 5'd1) : (beat_reg == len_reg - 5'd1);

    // The record event is seen by the context in the cycle of the response, so the next pick
    // already sees the ring advanced
    assign record_valid = rec_pending_reg & wr_done_valid;
    assign record_ctx = ctx_reg;
    assign record_err = wr_done_err;

    assign res_ready = take_summary | (~src_cd_reg & ~cut_reg & ((in_burst & wr_data_ready) | draining));
    assign cres_ready = src_cd_reg & ((in_burst & wr_data_ready) | draining);
    assign commit_valid = take_summary;
    assign commit_jid = res_jid;
    assign commit_cd = (CD_BUILD != 0) & res_cd;
    assign cd_commit_valid = take_cd;
    assign cd_commit_jid = cres_jid;

endmodule

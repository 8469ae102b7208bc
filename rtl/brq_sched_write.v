// Result block and record writes through the memory write client
`include "brq_defs.vh"

module brq_sched_write (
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
    input  wire [`BRQ_NCTX*`BRQ_NJOB*32-1:0] job_resaddr,
    input  wire [ `BRQ_NCTX*`BRQ_NJOB*5-1:0] job_sats,

    // KILL
    input wire                  kill_next,
    input wire [`BRQ_CTX_W-1:0] kill_next_ctx,
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,

    // ABORT
    input wire [`BRQ_NCTX-1:0] ctx_abort,
    input wire [`BRQ_NCTX*`BRQ_NJOB-1:0] kill_mask,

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

    localparam [3:0] W_IDLE = 4'd0;
    localparam [3:0] W_RADDR = 4'd1;
    localparam [3:0] W_RADDR_HI = 4'd2;
    localparam [3:0] W_RREQ = 4'd3;
    localparam [3:0] W_RDATA = 4'd4;
    localparam [3:0] W_BLEN = 4'd6;
    localparam [3:0] W_BREQ = 4'd7;
    localparam [3:0] W_BDATA = 4'd8;
    localparam [3:0] W_BWAIT = 4'd9;
    localparam [3:0] W_BADD = 4'd10;
    localparam [3:0] W_DRAIN = 4'd11;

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

    // RECORD PICK
    reg     [CW-1:0] pick;
    reg              pick_any;
    integer          i;
    always @(*) begin
        pick     = last_ctx_reg;
        pick_any = 1'b0;
        for (i = NCTX; i >= 1; i = i - 1) begin
            if (rec_req[(last_ctx_reg+i[CW-1:0])%NCTX]) begin
                pick     = last_ctx_reg + i[CW-1:0];
                pick_any = 1'b1;
            end
        end
    end

    // RECORD ADDRESS
    // The ring base is 16-byte aligned, so its low four bits are not read
    wire [27:0] r_base = rring_base[ctx_reg*`BRQ_AXI_AW+4+:28];
    wire [3:0] r_log2 = rring_log2[ctx_reg*4+:4];
    wire [7:0] r_head = rring_head[ctx_reg*16+:8];
    wire [7:0] r_mask = (r_log2 >= 4'd8) ? 8'hFF : ((8'd1 << r_log2) - 8'd1);
    wire [12:0] r_lo = {1'b0, r_base[11:0]} + {5'd0, r_head & r_mask};

    // SUMMARY ACCEPTANCE
    wire [JW-1:0] res_jid = {res_ctx, res_job};
    // An abort wins over a summary offered in its own cycle or while its kill waits, so the
    // commit point always follows the abort. The kill then drops the result in detection.
    wire kill_here = (kill_next & (kill_next_ctx == res_ctx)) | (kill_valid & (kill_ctx == res_ctx));
    wire abort_here = ctx_abort[res_ctx] | kill_mask[res_jid];
    // One record at a time waits for its response. A result burst may be issued meanwhile,
    // because responses return in request order and the record's comes first.
    wire pick_go = pick_any & ~rec_pending_reg;
    wire take_summary = (state_reg == W_IDLE) & ~pick_go & res_valid & ~kill_here & ~abort_here;

    // BURST LENGTH
    wire [9:0] to_page = 10'd512 - {1'b0, addr_lo_reg[11:3]};
    wire [7:0] len_a = (left_reg > 8'd16) ? 8'd16 : left_reg;
    wire [4:0] len_b = (to_page < {2'b00, len_a}) ? to_page[4:0] : len_a[4:0];

    // RESULT STREAM
    wire in_burst = (state_reg == W_BDATA);
    // The drain takes words only until the job's last one, so the next job's summary is left
    // waiting in detection
    wire draining = (state_reg == W_DRAIN) & ~last_seen_reg;
    wire beat_out = in_burst & res_valid & wr_data_ready;
    wire res_take = take_summary | beat_out | (draining & res_valid);
    wire [16:0] step_lo = {1'b0, addr_lo_reg} + {9'd0, len_reg, 3'd0};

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
            result_valid    <= 1'b0;
            result_jid      <= {JW{1'b0}};
            result_err      <= 1'b0;
        end else begin
            result_valid <= 1'b0;

            if (state_reg == W_RDATA && wr_data_ready && beat_reg == 5'd1) begin
                rec_pending_reg <= 1'b1;
            end else if (wr_done_valid) begin
                rec_pending_reg <= 1'b0;
            end

            if (res_take && res_last) begin
                last_seen_reg <= 1'b1;
            end

            case (state_reg)
                W_IDLE: begin
                    if (pick_go) begin
                        ctx_reg      <= pick;
                        last_ctx_reg <= pick;
                        state_reg    <= W_RADDR;
                    end else if (take_summary) begin
                        jid_reg       <= res_jid;
                        addr_lo_reg   <= job_resaddr[res_jid*32+:16];
                        addr_hi_reg   <= job_resaddr[res_jid*32+16+:16];
                        left_reg      <= {job_sats[res_jid*5+:5], 3'd0};
                        err_reg       <= 1'b0;
                        last_seen_reg <= res_last;
                        state_reg     <= W_BLEN;
                    end
                end

                // Record address, upper half a cycle later with the carry
                W_RADDR: begin
                    addr_lo_reg <= {r_lo[11:0], 4'd0};
                    carry_reg   <= r_lo[12];
                    state_reg   <= W_RADDR_HI;
                end
                W_RADDR_HI: begin
                    addr_hi_reg <= r_base[27:12] + {15'd0, carry_reg};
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
                    state_reg <= (left_reg == 8'd0) ? W_DRAIN : W_BREQ;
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
                    if (err_reg || left_reg == 8'd0) begin
                        state_reg <= W_DRAIN;
                    end else begin
                        state_reg <= W_BLEN;
                    end
                end

                // Words left after an error are taken from detection and dropped
                W_DRAIN: begin
                    if (last_seen_reg || (res_valid && res_last)) begin
                        result_valid <= 1'b1;
                        result_jid   <= jid_reg;
                        result_err   <= err_reg;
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
    assign wr_data_valid = (state_reg == W_RDATA) | (in_burst & res_valid);
    assign wr_data        = (state_reg == W_RDATA)
        ? ((beat_reg == 5'd0) ? rec_word0[ctx_reg*`BRQ_AXI_DW+:`BRQ_AXI_DW]
                              : {48'd0, rec_index[ctx_reg*16+:16]}) : res_data;
    assign wr_data_last   = (state_reg == W_RDATA) ? (beat_reg == 5'd1) : (beat_reg == len_reg - 5'd1);

    // The record event is seen by the context in the cycle of the response, so the next pick
    // already sees the ring advanced
    assign record_valid = rec_pending_reg & wr_done_valid;
    assign record_ctx = ctx_reg;
    assign record_err = wr_done_err;

    assign res_ready = take_summary | (in_burst & wr_data_ready) | draining;
    assign commit_valid = take_summary;
    assign commit_jid = res_jid;

endmodule

// Spectrum reservation in acceptance order across contexts
`include "brq_defs.vh"

module brq_sched_resv (
    input wire clk,
    input wire rst_n,

    // ACCEPTED JOBS
    input wire                     val_valid,
    input wire                     val_ok,
    input wire [   `BRQ_CTX_W-1:0] val_ctx,
    input wire                     val_job,
    input wire [2*`BRQ_NCTX*5-1:0] job_nsat,

    // KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [           1:0] kill_slots,

    // RETRY EVENTS
    input wire done_last,
    input wire rel_sched_valid,

    // DESCRIPTOR STORE
    output wire                   st_valid,
    output wire [            9:0] st_addr,
    input  wire                   st_ready,
    // Satellite words carry bits that no field uses
    input  wire [`BRQ_AXI_DW-1:0] st_rdata,

    // CODE UNIT
    output wire                              res_req_valid,
    input  wire                              res_req_ready,
    output wire [            `BRQ_CTX_W-1:0] res_req_ctx,
    output wire [            `BRQ_JOB_W-1:0] res_req_job,
    input  wire [2*`BRQ_NCTX*`BRQ_JOB_W-1:0] job_num,
    output wire [              `BRQ_SAT_W:0] res_req_nsat,
    output wire [ `BRQ_NSAT*`BRQ_CODE_W-1:0] res_req_codes,
    output wire [ `BRQ_NSAT*`BRQ_RATE_W-1:0] res_req_rates,
    input  wire                              res_rsp_valid,
    input  wire                              res_rsp_ok,
    input  wire [`BRQ_NSAT*`BRQ_ENTRY_W-1:0] res_rsp_entries,

    // RESULT
    output wire                                          rsv_ok_valid,
    output wire [                          `BRQ_CTX_W:0] rsv_ok_jid,
    output wire                                          busy_valid,
    output wire [                          `BRQ_CTX_W:0] busy_jid,
    output wire [2*`BRQ_NCTX*`BRQ_NSAT*`BRQ_ENTRY_W-1:0] job_entries,
    output wire [           2*`BRQ_NCTX*`BRQ_NENTRY-1:0] job_entry_mask
);

    localparam NJOB = 2 * `BRQ_NCTX;
    localparam JW = `BRQ_CTX_W + 1;
    localparam NSAT = `BRQ_NSAT;
    localparam EW = `BRQ_ENTRY_W;
    localparam ENTRIES_W = NSAT * EW;
    localparam RETRY_CYCLES = 1024;

    localparam [2:0] ST_IDLE = 3'd0;
    localparam [2:0] ST_LOAD = 3'd1;
    localparam [2:0] ST_REQ = 3'd2;
    localparam [2:0] ST_RSP = 3'd3;
    localparam [2:0] ST_MASK = 3'd4;
    localparam [2:0] ST_WAIT = 3'd5;

    // ACCEPTANCE ORDER
    // older_reg[i] holds the jobs that were waiting when job i was accepted.
    reg     [     NJOB-1:0] waiting_reg;
    reg     [NJOB*NJOB-1:0] older_reg;
    reg     [     NJOB-1:0] oldest;
    wire    [       JW-1:0] push_jid = {val_ctx, val_job};
    wire                    push = val_valid & val_ok;

    reg     [     NJOB-1:0] kill_hit;
    integer                 i;
    always @(*) begin
        for (i = 0; i < NJOB; i = i + 1) begin
            oldest[i]   = waiting_reg[i] & ~|(older_reg[i*NJOB+:NJOB] & waiting_reg);
            kill_hit[i] = kill_valid & (kill_ctx == i[JW-1:1]) & kill_slots[i%2];
        end
    end

    reg [JW-1:0] head_jid;
    reg          head_any;
    always @(*) begin
        head_jid = {JW{1'b0}};
        head_any = 1'b0;
        for (i = NJOB - 1; i >= 0; i = i - 1) begin
            if (oldest[i]) begin
                head_jid = i[JW-1:0];
                head_any = 1'b1;
            end
        end
    end

    // STATE
    reg [2:0] state_reg;
    reg [JW-1:0] jid_reg;
    reg killed_reg;
    reg [4:0] nsat_reg;
    reg [4:0] issue_reg;  // next satellite word to read
    reg [4:0] fill_reg;  // next satellite word to arrive
    reg read_wait_reg;
    reg [NSAT*`BRQ_CODE_W-1:0] codes_reg;
    reg [NSAT*`BRQ_RATE_W-1:0] rates_reg;
    reg [ENTRIES_W-1:0] rsp_entries_reg;
    reg [`BRQ_NENTRY-1:0] mask_build_reg;
    reg retry_reg;
    reg [10:0] timer_reg;
    reg ok_pulse_reg;

    reg [NJOB*ENTRIES_W-1:0] entries_reg;
    reg [NJOB*`BRQ_NENTRY-1:0] mask_reg;

    wire [4:0] head_nsat = job_nsat[head_jid*5+:5];
    wire jid_killed = kill_hit[jid_reg];
    wire load_read = (state_reg == ST_LOAD) & (issue_reg < nsat_reg) & ~killed_reg;
    wire [EW-1:0] mask_entry = rsp_entries_reg[issue_reg[3:0]*EW+:EW];

    always @(posedge clk) begin
        if (!rst_n) begin
            waiting_reg     <= {NJOB{1'b0}};
            older_reg       <= {NJOB * NJOB{1'b0}};
            state_reg       <= ST_IDLE;
            jid_reg         <= {JW{1'b0}};
            killed_reg      <= 1'b0;
            nsat_reg        <= 5'd0;
            issue_reg       <= 5'd0;
            fill_reg        <= 5'd0;
            read_wait_reg   <= 1'b0;
            codes_reg       <= {NSAT * `BRQ_CODE_W{1'b0}};
            rates_reg       <= {NSAT * `BRQ_RATE_W{1'b0}};
            rsp_entries_reg <= {ENTRIES_W{1'b0}};
            mask_build_reg  <= {`BRQ_NENTRY{1'b0}};
            retry_reg       <= 1'b0;
            timer_reg       <= 11'd0;
            ok_pulse_reg    <= 1'b0;
            entries_reg     <= {NJOB * ENTRIES_W{1'b0}};
            mask_reg        <= {NJOB * `BRQ_NENTRY{1'b0}};
        end else begin
            ok_pulse_reg <= 1'b0;

            // WAITING SET
            for (i = 0; i < NJOB; i = i + 1) begin
                if (kill_hit[i]) begin
                    waiting_reg[i] <= 1'b0;
                end
                if (push) begin
                    older_reg[i*NJOB+{{(32-JW) {1'b0}}, push_jid}] <= 1'b0;
                end
            end
            if (push) begin
                waiting_reg[push_jid]          <= 1'b1;
                older_reg[push_jid*NJOB+:NJOB] <= waiting_reg & ~kill_hit;
            end

            if (state_reg != ST_IDLE && jid_killed) begin
                killed_reg <= 1'b1;
            end

            // RETRY EVENTS
            if (done_last || rel_sched_valid || timer_reg == RETRY_CYCLES[10:0]) begin
                retry_reg <= 1'b1;
            end
            timer_reg <= (state_reg == ST_WAIT) ? timer_reg + 11'd1 : 11'd0;

            case (state_reg)
                ST_IDLE: begin
                    if (head_any && !kill_hit[head_jid]) begin
                        state_reg     <= ST_LOAD;
                        jid_reg       <= head_jid;
                        killed_reg    <= 1'b0;
                        nsat_reg      <= head_nsat;
                        issue_reg     <= 5'd0;
                        fill_reg      <= 5'd0;
                        read_wait_reg <= 1'b0;
                        codes_reg     <= {NSAT * `BRQ_CODE_W{1'b0}};
                        rates_reg     <= {NSAT * `BRQ_RATE_W{1'b0}};
                    end
                end

                ST_LOAD: begin
                    if (killed_reg || jid_killed) begin
                        if (!read_wait_reg) begin
                            state_reg <= ST_IDLE;
                        end
                    end else if (fill_reg == nsat_reg) begin
                        state_reg <= ST_REQ;
                        retry_reg <= 1'b0;
                    end
                    if (load_read && st_ready) begin
                        issue_reg <= issue_reg + 5'd1;
                    end
                    read_wait_reg <= load_read & st_ready;
                    if (read_wait_reg) begin
                        codes_reg[fill_reg[3:0]*`BRQ_CODE_W+:`BRQ_CODE_W] <= st_rdata[`BRQ_DS_CODE];
                        rates_reg[fill_reg[3:0]*`BRQ_RATE_W+:`BRQ_RATE_W] <= st_rdata[`BRQ_DS_RATE];
                        fill_reg <= fill_reg + 5'd1;
                    end
                end

                ST_REQ: begin
                    if (res_req_ready) begin
                        state_reg <= ST_RSP;
                    end
                end

                ST_RSP: begin
                    if (res_rsp_valid) begin
                        if (res_rsp_ok) begin
                            state_reg       <= ST_MASK;
                            rsp_entries_reg <= res_rsp_entries;
                            mask_build_reg  <= {`BRQ_NENTRY{1'b0}};
                            issue_reg       <= 5'd0;
                        end else if (killed_reg || jid_killed) begin
                            state_reg <= ST_IDLE;
                        end else begin
                            state_reg <= ST_WAIT;
                        end
                    end
                end

                // Entry mask built one satellite per cycle
                ST_MASK: begin
                    if (issue_reg == nsat_reg) begin
                        state_reg                                  <= ST_IDLE;
                        entries_reg[jid_reg*ENTRIES_W+:ENTRIES_W]  <= rsp_entries_reg;
                        mask_reg[jid_reg*`BRQ_NENTRY+:`BRQ_NENTRY] <= mask_build_reg;
                        waiting_reg[jid_reg]                       <= 1'b0;
                        ok_pulse_reg                               <= 1'b1;
                    end else begin
                        issue_reg <= issue_reg + 5'd1;
                        mask_build_reg <= mask_build_reg | ({{(`BRQ_NENTRY - 1) {1'b0}}, 1'b1} << mask_entry);
                    end
                end

                default: begin
                    if (killed_reg || jid_killed) begin
                        state_reg <= ST_IDLE;
                    end else if (retry_reg) begin
                        state_reg <= ST_REQ;
                        retry_reg <= 1'b0;
                    end
                end
            endcase
        end
    end

    // OUTPUTS
    assign st_valid = load_read;
    assign st_addr = {jid_reg, 1'b0, issue_reg};

    assign res_req_valid = (state_reg == ST_REQ);
    assign res_req_ctx = jid_reg[JW-1:1];
    assign res_req_job = job_num[jid_reg*`BRQ_JOB_W+:`BRQ_JOB_W];
    assign res_req_nsat = nsat_reg;
    assign res_req_codes = codes_reg;
    assign res_req_rates = rates_reg;

    assign rsv_ok_valid = ok_pulse_reg;
    assign rsv_ok_jid = jid_reg;
    assign busy_valid      = (state_reg == ST_REQ) | (state_reg == ST_RSP) | (state_reg == ST_MASK)
        | ok_pulse_reg;
    assign busy_jid = jid_reg;
    assign job_entries = entries_reg;
    assign job_entry_mask = mask_reg;

endmodule

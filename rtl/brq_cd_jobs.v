// Job table of the scan states, geometry reads and their completion events.
`include "brq_defs.vh"

module brq_cd_jobs (
    input wire clk,
    input wire rst_n,

    // JOB START
    input wire                     job_valid,
    input wire [   `BRQ_CTX_W-1:0] job_ctx,
    input wire [   `BRQ_JOB_W-1:0] job_job,
    input wire                     job_state,
    input wire [     `BRQ_SAT_W:0] job_k,
    input wire [  `BRQ_CELL_W-1:0] job_cell,
    input wire [3*`BRQ_AXI_DW-1:0] job_grid,

    // JOB KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // STATES
    input  wire        handoff_done,   // last result word of a state accepted
    input  wire [ 3:0] handoff_state,
    output wire [15:0] state_killed,   // occupant killed in this cycle
    output wire [15:0] clear_states,   // a job takes the state

    // JOB FIELDS BY STATE
    output wire [16*`BRQ_JOB_W-1:0] table_job,
    output wire [16*(`BRQ_SAT_W+1)-1:0] table_k,
    output wire [16*`BRQ_CELL_W-1:0] table_cell,
    output wire [16*3*`BRQ_AXI_DW-1:0] table_grid,

    // MEAN LOOKUP
    input  wire                  mean_valid,
    input  wire [`BRQ_CTX_W-1:0] mean_ctx,
    input  wire [`BRQ_JOB_W-1:0] mean_job,
    output wire                  mean_hit,
    output wire [           3:0] mean_state,

    // SCAN SLOT CHECK
    input  wire [`BRQ_TAG_W-1:0] scan_tag,
    output wire                  scan_ok,
    output wire [           3:0] scan_state,

    // GEOMETRY READ CLIENT
    output wire                   geo_rd_req_valid,
    input  wire                   geo_rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] geo_rd_req_addr,
    output wire [            3:0] geo_rd_req_len,
    input  wire                   geo_rd_valid,
    output wire                   geo_rd_ready,
    input  wire                   geo_rd_last,
    input  wire                   geo_rd_err,
    input  wire                   geo_mem_block,
    output wire                   geo_mem_we,
    output wire [            7:0] geo_mem_addr,

    // GEOMETRY DONE
    output wire                  geo_done_valid,
    output wire [`BRQ_CTX_W-1:0] geo_done_ctx,
    output wire                  geo_done_state,
    output wire                  geo_done_err
);

    localparam JW = `BRQ_JOB_W;
    localparam KW = `BRQ_SAT_W + 1;
    localparam CELLW = `BRQ_CELL_W;
    localparam GRID_W = 3 * `BRQ_AXI_DW;
    localparam PAIRS = `BRQ_NCTX * `BRQ_NJOB;

    localparam [1:0] QUEUED = 2'd0;
    localparam [1:0] READING = 2'd1;
    localparam [1:0] ARRIVED = 2'd2;
    localparam [1:0] FAILED = 2'd3;

    integer index;

    // The grid is kept without the bits that no field uses.
    wire [112:0] job_packed = {
        job_grid[31:7],
        job_grid[35:32],
        job_grid[43:40],
        job_grid[55:48],
        job_grid[64+:16],
        job_grid[80+:8],
        job_grid[96+:9],
        job_grid[128+:16],
        job_grid[144+:3],
        job_grid[152+:8],
        job_grid[160+:3],
        job_grid[168+:6],
        job_grid[176+:3]
    };
    wire unused_bits = ^{
        job_grid[191:179],
        job_grid[175:174],
        job_grid[167:163],
        job_grid[151:147],
        job_grid[127:105],
        job_grid[95:88],
        job_grid[63:56],
        job_grid[47:44],
        job_grid[39:36],
        job_grid[6:0],
        scan_tag[71:68],
        scan_tag[66:65],
        scan_tag[63:8]
    };

    function [GRID_W-1:0] unpack_grid;
        input [112:0] packed_grid;
        begin
            unpack_grid = {
                13'd0,
                packed_grid[2:0],
                2'd0,
                packed_grid[8:3],
                5'd0,
                packed_grid[11:9],
                packed_grid[19:12],
                5'd0,
                packed_grid[22:20],
                packed_grid[38:23],
                23'd0,
                packed_grid[47:39],
                8'd0,
                packed_grid[55:48],
                packed_grid[71:56],
                8'd0,
                packed_grid[79:72],
                4'd0,
                packed_grid[83:80],
                4'd0,
                packed_grid[87:84],
                packed_grid[112:88],
                7'd0
            };
        end
    endfunction

    // GENERATIONS
    reg [PAIRS-1:0] gen_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            gen_reg <= {PAIRS{1'b0}};
        end else if (kill_valid) begin
            gen_reg[kill_ctx*`BRQ_NJOB+:`BRQ_NJOB] <= gen_reg[kill_ctx*`BRQ_NJOB+:`BRQ_NJOB] ^ kill_jobs;
        end
    end

    // TABLE
    reg [15:0] occ_valid_reg;
    reg [15:0] occ_alive_reg;
    reg [1:0] occ_geo_reg[0:15];
    reg [JW-1:0] occ_job_reg[0:15];
    reg [KW-1:0] occ_k_reg[0:15];
    reg [CELLW-1:0] occ_cell_reg[0:15];
    reg [112:0] occ_grid_reg[0:15];
    reg [15:0] pend_valid_reg;
    reg [JW-1:0] pend_job_reg[0:15];
    reg [KW-1:0] pend_k_reg[0:15];
    reg [CELLW-1:0] pend_cell_reg[0:15];
    reg [112:0] pend_grid_reg[0:15];

    wire [3:0] new_state = {job_ctx, job_state};

    // ENTRY REGISTERS
    // A new job's fields reach the table a cycle after job_valid, which keeps the input ports
    // off the wide table enables. In that cycle the job is read from these registers.
    reg entry_valid_reg;
    reg entry_take_reg;  // running job, else waiting job
    reg [3:0] entry_state_reg;
    reg [JW-1:0] entry_job_reg;
    reg [KW-1:0] entry_k_reg;
    reg [CELLW-1:0] entry_cell_reg;
    reg [112:0] entry_grid_reg;
    reg [15:0] entry_occ_reg;  // state of a new running job
    reg [15:0] entry_pend_reg;  // state of a new waiting job
    reg [JW-1:0] occ_job_now[0:15];
    reg [JW-1:0] pend_job_now[0:15];

    always @(*) begin
        for (index = 0; index < 16; index = index + 1) begin
            occ_job_now[index]  = entry_occ_reg[index] ? entry_job_reg : occ_job_reg[index];
            pend_job_now[index] = entry_pend_reg[index] ? entry_job_reg : pend_job_reg[index];
        end
    end

    // KILL MATCH
    // The job numbers are decoded from registers, so that kill_jobs meets each state's job in
    // an AND-OR rather than passing through a select by the job number.
    reg [`BRQ_NJOB-1:0] occ_job_hot [0:15];
    reg [`BRQ_NJOB-1:0] pend_job_hot[0:15];
    reg [`BRQ_NCTX-1:0] kill_here;

    always @(*) begin
        for (index = 0; index < 16; index = index + 1) begin
            occ_job_hot[index]  = {{(`BRQ_NJOB - 1) {1'b0}}, 1'b1} << occ_job_now[index];
            pend_job_hot[index] = {{(`BRQ_NJOB - 1) {1'b0}}, 1'b1} << pend_job_now[index];
        end
        for (index = 0; index < `BRQ_NCTX; index = index + 1) begin
            kill_here[index] = kill_valid && kill_ctx == index[`BRQ_CTX_W-1:0];
        end
    end

    reg [15:0] occ_hit;
    reg [15:0] pend_hit;
    reg [15:0] freed;
    reg [15:0] promote;

    // Read engine, declared here for the table updates
    reg [1:0] rd_phase_reg;
    reg [3:0] rd_state_reg;
    reg rd_err_reg;
    reg [3:0] rd_beat_reg;

    localparam [1:0] RD_IDLE = 2'd0;
    localparam [1:0] RD_REQ = 2'd1;
    localparam [1:0] RD_DATA = 2'd2;

    wire beat = rd_phase_reg == RD_DATA && geo_rd_valid && !geo_mem_block;
    wire read_end = beat && geo_rd_last;

    always @(*) begin
        for (index = 0; index < 16; index = index + 1) begin
            occ_hit[index] = kill_here[index[3:1]] && occ_valid_reg[index] && occ_alive_reg[index] &&
                |(kill_jobs & occ_job_hot[index]);
            pend_hit[index] = kill_here[index[3:1]] && pend_valid_reg[index] &&
                |(kill_jobs & pend_job_hot[index]);
            freed[index] = occ_valid_reg[index] && (
                handoff_done && handoff_state == index[3:0] ||
                occ_hit[index] && occ_geo_reg[index] != READING ||
                read_end && rd_state_reg == index[3:0] && !(occ_alive_reg[index] && !occ_hit[index]));
            promote[index] = !occ_valid_reg[index] && pend_valid_reg[index] && !pend_hit[index];
        end
    end

    // READ QUEUE
    // A promoted job waits in a flag until the queue takes it, at most one per cycle, because
    // a kill and a hand-off can free several states at once. An entry is struck off when its
    // job is killed, so that a job that takes the freed state is read in its own turn.
    // The strike is made a cycle after the kill from killed_reg, which keeps kill_jobs off the
    // 16 entry selects. An entry pushed in the cycle of the kill is struck with the others.
    // The head test masks the head with the pending strike, and a slot written for a new job
    // in the kill's cycle is spared. Neither changes what the queue does, since a killed state
    // is not alive in the next cycle and a spared slot is beyond the tail or holds a free
    // state. They keep each live bit, less its pending strike, equal to an immediate strike's.
    reg [15:0] killed_reg;  // states whose job was killed in the cycle before
    reg [15:0] fresh_reg;  // slot written by a new job in the cycle before
    reg [15:0] struck;
    reg [3:0] queue_reg[0:15];
    reg [15:0] queue_live_reg;
    reg [4:0] queue_head_reg;
    reg [4:0] queue_tail_reg;
    reg [15:0] push_reg;
    reg [3:0] push_state;
    reg push_any;

    always @(*) begin
        push_any   = 1'b0;
        push_state = 4'd0;
        for (index = 15; index >= 0; index = index - 1) begin
            if (push_reg[index]) begin
                push_any   = 1'b1;
                push_state = index[3:0];
            end
        end
    end

    // A new job goes straight in when its state is free. A waiting job moves in the cycle after
    // the state is freed.
    wire take_now = job_valid && !pend_valid_reg[new_state] && !occ_valid_reg[new_state];
    wire wait_now = job_valid && !take_now;

    always @(posedge clk) begin
        if (!rst_n) begin
            entry_valid_reg <= 1'b0;
            entry_occ_reg   <= 16'd0;
            entry_pend_reg  <= 16'd0;
        end else begin
            entry_valid_reg <= job_valid;
            entry_occ_reg   <= take_now ? 16'd1 << new_state : 16'd0;
            entry_pend_reg  <= wait_now ? 16'd1 << new_state : 16'd0;
        end
    end

    always @(posedge clk) begin
        entry_take_reg  <= take_now;
        entry_state_reg <= new_state;
        entry_job_reg   <= job_job;
        entry_k_reg     <= job_k;
        entry_cell_reg  <= job_cell;
        entry_grid_reg  <= job_packed;
    end

    // The new job's state is written behind a promoted one whether or not the job takes its
    // state, so that job_ctx reaches no write enable. Only the tail depends on take_now, and a
    // slot that would overwrite an unread entry is not written.
    wire queue_empty = queue_head_reg == queue_tail_reg;
    wire pop = rd_phase_reg == RD_IDLE && !queue_empty;
    wire [4:0] queue_count = queue_tail_reg - queue_head_reg;
    wire [3:0] new_slot = queue_tail_reg[3:0] + {3'd0, push_any};
    wire new_room = queue_count[4] == 1'b0 && !(push_any && queue_count[3:0] == 4'd15);

    always @(*) begin
        for (index = 0; index < 16; index = index + 1) begin
            struck[index] = killed_reg[queue_reg[index]] && !fresh_reg[index];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            queue_head_reg <= 5'd0;
            queue_tail_reg <= 5'd0;
            queue_live_reg <= 16'd0;
            push_reg       <= 16'd0;
            killed_reg     <= 16'd0;
            fresh_reg      <= 16'd0;
        end else begin
            killed_reg <= occ_hit;
            fresh_reg <= job_valid && new_room ? 16'd1 << new_slot : 16'd0;
            push_reg <= (push_reg & ~(push_any ? 16'd1 << push_state : 16'd0) & ~occ_hit) | promote;
            queue_live_reg <= queue_live_reg & ~struck;
            if (push_any) begin
                queue_reg[queue_tail_reg[3:0]] <= push_state;
                queue_live_reg[queue_tail_reg[3:0]] <= 1'b1;
            end
            if (job_valid && new_room) begin
                queue_reg[new_slot] <= new_state;
                queue_live_reg[new_slot] <= 1'b1;
            end
            queue_tail_reg <= queue_tail_reg + {4'd0, push_any} + {4'd0, take_now};
            if (pop) begin
                queue_head_reg <= queue_head_reg + 5'd1;
            end
        end
    end

    // HEAD OF THE QUEUE
    // The head entry is held in a register, with this cycle's writes passed through, which keeps
    // the 16:1 read of the queue off the pop and the geometry state updates.
    reg  [3:0] head_state_reg;
    wire [3:0] head_slot = queue_head_reg[3:0] + {3'd0, pop};

    always @(posedge clk) begin
        if (job_valid && new_room && new_slot == head_slot) begin
            head_state_reg <= new_state;
        end else if (push_any && queue_tail_reg[3:0] == head_slot) begin
            head_state_reg <= push_state;
        end else begin
            head_state_reg <= queue_reg[head_slot];
        end
    end

    wire [3:0] head_state = head_state_reg;

    // The head's kill is decoded on its own so that kill_jobs meets the pop late.
    wire [`BRQ_NJOB-1:0] head_job_hot = occ_job_hot[head_state];
    wire head_hit = kill_here[head_state[3:1]] && |(kill_jobs & head_job_hot);
    wire head_queued = queue_live_reg[queue_head_reg[3:0]] && !struck[queue_head_reg[3:0]] &&
        occ_valid_reg[head_state] && occ_alive_reg[head_state] && occ_geo_reg[head_state] == QUEUED;
    wire head_live = head_queued && !head_hit;

    // The geometry state is read only while its state holds a job, so it is written without
    // regard to a kill in the same cycle, which keeps kill_jobs off these registers. A job
    // killed as it is promoted, popped or sent its last beat leaves its state free.
    always @(posedge clk) begin
        if (!rst_n) begin
            occ_valid_reg  <= 16'd0;
            occ_alive_reg  <= 16'd0;
            pend_valid_reg <= 16'd0;
        end else begin
            for (index = 0; index < 16; index = index + 1) begin
                if (!occ_valid_reg[index] && pend_valid_reg[index]) begin
                    occ_geo_reg[index] <= QUEUED;
                end
                if (occ_hit[index]) begin
                    occ_alive_reg[index] <= 1'b0;
                end
                if (pend_hit[index]) begin
                    pend_valid_reg[index] <= 1'b0;
                end
                if (freed[index]) begin
                    occ_valid_reg[index] <= 1'b0;
                    occ_alive_reg[index] <= 1'b0;
                end
                if (promote[index]) begin
                    occ_valid_reg[index]  <= 1'b1;
                    occ_alive_reg[index]  <= 1'b1;
                    pend_valid_reg[index] <= 1'b0;
                end
            end
            if (take_now) begin
                occ_valid_reg[new_state] <= 1'b1;
                occ_alive_reg[new_state] <= 1'b1;
                occ_geo_reg[new_state]   <= QUEUED;
            end
            if (wait_now) begin
                pend_valid_reg[new_state] <= 1'b1;
            end
            if (pop && head_queued) begin
                occ_geo_reg[head_state] <= READING;
            end
            if (read_end && occ_valid_reg[rd_state_reg]) begin
                occ_geo_reg[rd_state_reg] <= (rd_err_reg || geo_rd_err) ? FAILED : ARRIVED;
            end
        end
    end

    // TABLE FIELDS
    // A waiting job can be promoted in the cycle after its job_valid, before its fields have
    // left the entry registers. The fields are copied without regard to a kill in that cycle,
    // which keeps kill_jobs off the copy enables. A killed job's fields lie in a free state.
    wire [15:0] promote_fields = ~occ_valid_reg & pend_valid_reg;

    always @(posedge clk) begin
        for (index = 0; index < 16; index = index + 1) begin
            if (promote_fields[index]) begin
                occ_job_reg[index] <= pend_job_now[index];
                occ_k_reg[index] <= entry_pend_reg[index] ? entry_k_reg : pend_k_reg[index];
                occ_cell_reg[index] <= entry_pend_reg[index] ? entry_cell_reg : pend_cell_reg[index];
                occ_grid_reg[index] <= entry_pend_reg[index] ? entry_grid_reg : pend_grid_reg[index];
            end
        end
        if (entry_valid_reg && entry_take_reg) begin
            occ_job_reg[entry_state_reg]  <= entry_job_reg;
            occ_k_reg[entry_state_reg]    <= entry_k_reg;
            occ_cell_reg[entry_state_reg] <= entry_cell_reg;
            occ_grid_reg[entry_state_reg] <= entry_grid_reg;
        end
        if (entry_valid_reg && !entry_take_reg) begin
            pend_job_reg[entry_state_reg]  <= entry_job_reg;
            pend_k_reg[entry_state_reg]    <= entry_k_reg;
            pend_cell_reg[entry_state_reg] <= entry_cell_reg;
            pend_grid_reg[entry_state_reg] <= entry_grid_reg;
        end
    end

    // READ ENGINE
    reg [`BRQ_AXI_AW-1:0] rd_addr_reg;
    reg [3:0] rd_len_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_phase_reg <= RD_IDLE;
        end else begin
            case (rd_phase_reg)
                RD_IDLE: begin
                    if (pop && head_live) begin
                        rd_phase_reg <= RD_REQ;
                    end
                end
                RD_REQ: begin
                    if (geo_rd_req_ready) begin
                        rd_phase_reg <= RD_DATA;
                    end
                end
                RD_DATA: begin
                    if (read_end) begin
                        rd_phase_reg <= RD_IDLE;
                    end
                end
                default: rd_phase_reg <= RD_IDLE;
            endcase
        end
    end

    wire head_entry = entry_occ_reg[head_state];
    wire [KW-1:0] head_k = head_entry ? entry_k_reg : occ_k_reg[head_state];
    wire [KW-1:0] head_k_less = head_k - {{(KW - 1) {1'b0}}, 1'b1};
    wire [112:0] head_grid = head_entry ? entry_grid_reg : occ_grid_reg[head_state];

    wire unused_head = ^{head_k_less[4], head_grid[87:0]};

    always @(posedge clk) begin
        if (pop) begin
            rd_state_reg <= head_state;
            rd_addr_reg  <= {head_grid[112:88], 7'd0};
            rd_len_reg   <= head_k_less[3:0];
            rd_err_reg   <= 1'b0;
            rd_beat_reg  <= 4'd0;
        end else if (beat) begin
            rd_err_reg  <= rd_err_reg || geo_rd_err;
            rd_beat_reg <= rd_beat_reg + 4'd1;
        end
    end

    assign geo_rd_req_valid = rd_phase_reg == RD_REQ;
    assign geo_rd_req_addr  = rd_addr_reg;
    assign geo_rd_req_len   = rd_len_reg;
    assign geo_rd_ready     = rd_phase_reg == RD_DATA && !geo_mem_block;
    assign geo_mem_we       = beat && occ_alive_reg[rd_state_reg];
    assign geo_mem_addr     = {rd_state_reg, rd_beat_reg};

    // COMPLETION EVENTS
    // A job may owe its event as running or as waiting job of a state, so each state has two
    // flags, sent one per cycle.
    reg [15:0] owe_run_reg;
    reg [15:0] owe_err_reg;
    reg [15:0] owe_wait_reg;
    reg [15:0] owe_run_next;
    reg [15:0] owe_err_next;
    reg [15:0] owe_wait_next;
    reg send_valid;
    reg send_wait;
    reg [3:0] send_state;

    always @(*) begin
        owe_run_next  = owe_run_reg;
        owe_err_next  = owe_err_reg;
        owe_wait_next = owe_wait_reg | pend_hit;
        for (index = 0; index < 16; index = index + 1) begin
            if (occ_hit[index] && occ_geo_reg[index] == QUEUED) begin
                owe_run_next[index] = 1'b1;
                owe_err_next[index] = 1'b0;
            end
        end
        for (index = 0; index < 16; index = index + 1) begin
            if (read_end && rd_state_reg == index[3:0]) begin
                owe_run_next[index] = 1'b1;
                owe_err_next[index] = occ_alive_reg[index] && !occ_hit[index] &&
                    (rd_err_reg || geo_rd_err);
            end
        end
        send_valid = 1'b0;
        send_wait  = 1'b0;
        send_state = 4'd0;
        for (index = 15; index >= 0; index = index - 1) begin
            if (owe_run_reg[index]) begin
                send_valid = 1'b1;
                send_wait  = 1'b0;
                send_state = index[3:0];
            end else if (owe_wait_reg[index]) begin
                send_valid = 1'b1;
                send_wait  = 1'b1;
                send_state = index[3:0];
            end
        end
        if (send_valid && !send_wait) begin
            owe_run_next[send_state] = 1'b0;
        end
        if (send_valid && send_wait) begin
            owe_wait_next[send_state] = 1'b0;
        end
    end

    reg done_valid_reg;
    reg [3:0] done_state_reg;
    reg done_err_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            owe_run_reg    <= 16'd0;
            owe_err_reg    <= 16'd0;
            owe_wait_reg   <= 16'd0;
            done_valid_reg <= 1'b0;
        end else begin
            owe_run_reg    <= owe_run_next;
            owe_err_reg    <= owe_err_next;
            owe_wait_reg   <= owe_wait_next;
            done_valid_reg <= send_valid;
        end
    end

    always @(posedge clk) begin
        done_state_reg <= send_state;
        done_err_reg   <= !send_wait && owe_err_reg[send_state];
    end

    assign geo_done_valid = done_valid_reg;
    assign geo_done_ctx   = done_state_reg[3:1];
    assign geo_done_state = done_state_reg[0];
    assign geo_done_err   = done_err_reg;

    // LOOKUPS
    reg [15:0] ready;  // geometry present, job alive

    always @(*) begin
        for (index = 0; index < 16; index = index + 1) begin
            ready[index] = occ_valid_reg[index] && occ_alive_reg[index] && occ_geo_reg[index] == ARRIVED;
        end
    end

    assign state_killed = occ_hit;
    assign clear_states = promote | entry_occ_reg;

    genvar state;
    generate
        for (state = 0; state < 16; state = state + 1) begin : g_table
            assign table_job[state*JW+:JW] = occ_job_reg[state];
            assign table_k[state*KW+:KW] = occ_k_reg[state];
            assign table_cell[state*CELLW+:CELLW] = occ_cell_reg[state];
            assign table_grid[state*GRID_W+:GRID_W] = unpack_grid(occ_grid_reg[state]);
        end
    endgenerate

    wire [3:0] mean_base = {mean_ctx, 1'b0};
    wire [3:0] mean_other = {mean_ctx, 1'b1};
    wire mean_first = occ_valid_reg[mean_base] && occ_alive_reg[mean_base] &&
        occ_job_now[mean_base] == mean_job || pend_valid_reg[mean_base] &&
        pend_job_now[mean_base] == mean_job;
    wire mean_second = occ_valid_reg[mean_other] && occ_alive_reg[mean_other] &&
        occ_job_now[mean_other] == mean_job || pend_valid_reg[mean_other] &&
        pend_job_now[mean_other] == mean_job;

    assign mean_hit   = mean_valid && (mean_first || mean_second);
    assign mean_state = {mean_ctx, !mean_first};

    wire [3:0] tag_state = {scan_tag[`BRQ_TAG_CTX], scan_tag[`BRQ_TAG_SSTATE]};
    wire [JW-1:0] tag_job = scan_tag[`BRQ_TAG_JOB];
    wire tag_gen = gen_reg[{scan_tag[`BRQ_TAG_CTX], tag_job}];

    assign scan_ok = scan_tag[`BRQ_TAG_KIND] == `BRQ_KIND_SCAN && scan_tag[`BRQ_TAG_GEN] == tag_gen &&
        ready[tag_state] && occ_job_now[tag_state] == tag_job;
    assign scan_state = tag_state;

endmodule

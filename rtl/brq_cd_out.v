// Hand-off of finished collective results from the result memory.
`include "brq_defs.vh"

module brq_cd_out (
    input wire clk,
    input wire rst_n,

    // FINISHED SCANS
    input wire                         finished_valid,
    input wire [                  3:0] finished_state,
    input wire [                 15:0] state_killed,
    input wire [    16*`BRQ_JOB_W-1:0] table_job,
    input wire [16*(`BRQ_SAT_W+1)-1:0] table_k,

    // RESULT MEMORY
    input  wire         mem_busy,
    output wire         mem_en,
    output wire [  7:0] mem_addr,
    input  wire [255:0] mem_rdata,

    // RESULTS
    output wire                   m_res_valid,
    input  wire                   m_res_ready,
    output wire [`BRQ_AXI_DW-1:0] m_res_data,
    output wire                   m_res_last,
    output wire [ `BRQ_CTX_W-1:0] m_res_ctx,
    output wire [ `BRQ_JOB_W-1:0] m_res_job,
    output wire                   done_valid,
    output wire [            3:0] done_state
);

    localparam KW = `BRQ_SAT_W + 1;
    localparam LIST_WORDS = 6'd32;

    localparam [1:0] IDLE = 2'd0;
    localparam [1:0] READ = 2'd1;
    localparam [1:0] WAIT = 2'd2;
    localparam [1:0] SEND = 2'd3;

    integer index;

    // QUEUE
    // An entry is struck off when its job is killed, because by its turn the state can hold a
    // job that was waiting for it. The strike is made a cycle after the kill from killed_reg,
    // which keeps state_killed off the 16 entry selects, and until then the head test masks
    // the head with killed_reg. An entry written in the cycle of the kill is struck with the
    // others in the next cycle.
    reg [3:0] queue_reg[0:15];
    reg [15:0] live_reg;
    reg [15:0] killed_reg;  // state_killed of the cycle before
    reg [4:0] head_reg;
    reg [4:0] tail_reg;
    reg [1:0] phase_reg;

    wire pop = phase_reg == IDLE && head_reg != tail_reg;
    wire [3:0] head_state = queue_reg[head_reg[3:0]];
    wire [15:0] head_hot = 16'd1 << head_state;
    wire head_live = live_reg[head_reg[3:0]] && !(|((state_killed | killed_reg) & head_hot));

    always @(posedge clk) begin
        if (!rst_n) begin
            live_reg   <= 16'd0;
            killed_reg <= 16'd0;
            head_reg   <= 5'd0;
            tail_reg   <= 5'd0;
        end else begin
            killed_reg <= state_killed;
            for (index = 0; index < 16; index = index + 1) begin
                if (killed_reg[queue_reg[index]]) begin
                    live_reg[index] <= 1'b0;
                end
            end
            if (finished_valid) begin
                queue_reg[tail_reg[3:0]] <= finished_state;
                live_reg[tail_reg[3:0]]  <= 1'b1;
                tail_reg                 <= tail_reg + 5'd1;
            end
            if (pop) begin
                head_reg <= head_reg + 5'd1;
            end
        end
    end

    // WORDS
    reg [3:0] state_reg;
    reg [`BRQ_JOB_W-1:0] job_reg;
    reg [3:0] word_reg;
    reg [1:0] sub_reg;
    reg [5:0] left_reg;
    reg [255:0] buffer_reg;

    wire [KW-1:0] head_k = table_k[head_state*KW+:KW];
    wire [15:0] state_hot = 16'd1 << state_reg;
    wire cut = |(state_killed & state_hot);
    wire take = phase_reg == SEND && m_res_ready;
    wire last = left_reg == 6'd1;

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= IDLE;
        end else begin
            case (phase_reg)
                IDLE: begin
                    if (pop && head_live) begin
                        phase_reg <= READ;
                    end
                end
                READ: begin
                    if (cut) begin
                        phase_reg <= IDLE;
                    end else if (!mem_busy) begin
                        phase_reg <= WAIT;
                    end
                end
                WAIT: phase_reg <= cut ? IDLE : SEND;
                SEND: begin
                    if (cut) begin
                        phase_reg <= IDLE;
                    end else if (take && last) begin
                        phase_reg <= IDLE;
                    end else if (take && sub_reg == 2'd3) begin
                        phase_reg <= READ;
                    end
                end
                default: phase_reg <= IDLE;
            endcase
        end
    end

    always @(posedge clk) begin
        // A state keeps its job until the hand-off ends or the job is killed, so the job can
        // be taken from the table at the pop.
        if (pop) begin
            state_reg <= head_state;
            job_reg   <= table_job[head_state*`BRQ_JOB_W+:`BRQ_JOB_W];
            word_reg  <= 4'd0;
            left_reg  <= LIST_WORDS + {1'b0, head_k};
        end
        if (phase_reg == WAIT) begin
            buffer_reg <= mem_rdata;
            sub_reg    <= 2'd0;
        end
        if (take) begin
            left_reg <= left_reg - 6'd1;
            sub_reg  <= sub_reg + 2'd1;
            if (sub_reg == 2'd3) begin
                word_reg <= word_reg + 4'd1;
            end
        end
    end

    assign mem_en      = phase_reg == READ && !mem_busy && !cut;
    assign mem_addr    = {state_reg, word_reg};
    assign m_res_valid = phase_reg == SEND;
    assign m_res_data  = buffer_reg[sub_reg*64+:64];
    assign m_res_last  = last;
    assign m_res_ctx   = state_reg[3:1];
    assign m_res_job   = job_reg;
    assign done_valid  = take && last && !cut;
    assign done_state  = state_reg;

endmodule

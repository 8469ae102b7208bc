// Ring read sequencer and prefetch FIFO of the fold stream
`include "brq_defs.vh"

module brq_snap_read #(
    parameter FIFO_DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire cancel,

    // CHECKED SPANS
    input  wire                      span_valid,
    output wire                      span_ready,
    input  wire                      span_ok,
    input  wire [`BRQ_RING_MS_W-1:0] span_slot,
    input  wire [`BRQ_WIN_LEN_W-1:0] span_len,

    // RING PORT
    input  wire                        port_busy,
    output wire                        ram_rd,
    output wire [    `BRQ_RING_AW-1:0] ram_addr,
    input  wire [`BRQ_RING_WORD_W-1:0] ram_rdata,

    // WORD STREAM
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [`BRQ_RING_WORD_W-1:0] m_data,
    output wire                        m_last,
    output wire                        m_err
);

    localparam WORD_W = `BRQ_RING_WORD_W;
    localparam AW = `BRQ_RING_AW;
    localparam RING_W = `BRQ_RING_MS_W;
    localparam LEN_W = `BRQ_WIN_LEN_W;
    localparam WORD_SHIFT = AW - RING_W;  // words of one millisecond, as a power of two
    localparam LEFT_W = LEN_W + WORD_SHIFT;
    localparam PTR_W = (FIFO_DEPTH > 1) ? $clog2(FIFO_DEPTH) : 1;
    localparam COUNT_W = PTR_W + 1;
    localparam [COUNT_W-1:0] DEPTH_COUNT = FIFO_DEPTH;

    // ACTIVE SPAN
    reg job_valid_reg;
    reg job_err_reg;
    reg [AW-1:0] job_addr_reg;
    reg [LEFT_W-1:0] job_left_reg;

    // FIFO
    reg [WORD_W-1:0] fifo_data_reg[0:FIFO_DEPTH-1];
    reg [FIFO_DEPTH-1:0] fifo_last_reg;
    reg [FIFO_DEPTH-1:0] fifo_err_reg;
    reg [PTR_W-1:0] wr_ptr_reg;
    reg [PTR_W-1:0] rd_ptr_reg;
    reg [COUNT_W-1:0] count_reg;
    reg issued_reg;  // ring read at the macro in this cycle
    reg issued_last_reg;
    reg pending_reg;  // ring read whose word arrives in this cycle
    reg pending_last_reg;

    wire job_last = job_left_reg == {{(LEFT_W - 1) {1'b0}}, 1'b1};
    // The ring port is registered, so a word arrives two cycles after its read.
    wire [COUNT_W:0] used = {1'b0, count_reg} + {{COUNT_W{1'b0}}, pending_reg}
        + {{COUNT_W{1'b0}}, issued_reg};
    wire room = used < {1'b0, DEPTH_COUNT};

    // An error beat waits for the ring words ahead of it, so the two never meet on the FIFO.
    wire send_err = job_valid_reg && job_err_reg && room && !pending_reg && !issued_reg;
    wire send_read = job_valid_reg && !job_err_reg && room && !port_busy;
    wire push = pending_reg || send_err;
    wire pop = m_valid && m_ready;

    wire take = span_valid && span_ready && !cancel;
    wire take_ok = span_ok && span_len != {LEN_W{1'b0}};

    // SPAN SEQUENCER
    always @(posedge clk) begin
        if (!rst_n || cancel) begin
            job_valid_reg    <= 1'b0;
            job_err_reg      <= 1'b0;
            job_addr_reg     <= {AW{1'b0}};
            job_left_reg     <= {LEFT_W{1'b0}};
            issued_reg       <= 1'b0;
            issued_last_reg  <= 1'b0;
            pending_reg      <= 1'b0;
            pending_last_reg <= 1'b0;
        end else begin
            if (take) begin
                job_valid_reg <= 1'b1;
                job_err_reg   <= !take_ok;
                job_addr_reg  <= {span_slot, {WORD_SHIFT{1'b0}}};
                job_left_reg  <= {span_len, {WORD_SHIFT{1'b0}}};
            end else if (send_err || (send_read && job_last)) begin
                job_valid_reg <= 1'b0;
            end else if (send_read) begin
                job_addr_reg <= job_addr_reg + 1'b1;
                job_left_reg <= job_left_reg - 1'b1;
            end
            issued_reg       <= send_read;
            issued_last_reg  <= send_read && job_last;
            pending_reg      <= issued_reg;
            pending_last_reg <= issued_last_reg;
        end
    end

    // FIFO
    always @(posedge clk) begin
        if (push) begin
            fifo_data_reg[wr_ptr_reg] <= pending_reg ? ram_rdata : {WORD_W{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (!rst_n || cancel) begin
            fifo_last_reg <= {FIFO_DEPTH{1'b0}};
            fifo_err_reg  <= {FIFO_DEPTH{1'b0}};
            wr_ptr_reg    <= {PTR_W{1'b0}};
            rd_ptr_reg    <= {PTR_W{1'b0}};
            count_reg     <= {COUNT_W{1'b0}};
        end else begin
            if (push) begin
                fifo_last_reg[wr_ptr_reg] <= pending_reg ? pending_last_reg : 1'b1;
                fifo_err_reg[wr_ptr_reg]  <= !pending_reg;
                wr_ptr_reg                <= wr_ptr_reg + 1'b1;
            end
            if (pop) begin
                rd_ptr_reg <= rd_ptr_reg + 1'b1;
            end
            if (push && !pop) begin
                count_reg <= count_reg + 1'b1;
            end else if (pop && !push) begin
                count_reg <= count_reg - 1'b1;
            end
        end
    end

    assign span_ready = !job_valid_reg;
    assign ram_rd     = send_read;
    assign ram_addr   = job_addr_reg;
    assign m_valid    = count_reg != {COUNT_W{1'b0}};
    assign m_data     = fifo_data_reg[rd_ptr_reg];
    assign m_last     = fifo_last_reg[rd_ptr_reg];
    assign m_err      = fifo_err_reg[rd_ptr_reg];

endmodule

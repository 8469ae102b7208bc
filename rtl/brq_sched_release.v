// Spectrum entry releases for satellites that will never reach the multiply
`include "brq_defs.vh"

module brq_sched_release #(
    parameter PORTS = 5,
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [             PORTS-1:0] push_valid,
    input wire [PORTS*`BRQ_ENTRY_W-1:0] push_entries,

    // Room for a kill and every other release of its cycle
    output wire room,
    output wire empty,

    output reg                    rel_sched_valid,
    output reg [`BRQ_ENTRY_W-1:0] rel_sched_entry
);

    localparam EW = `BRQ_ENTRY_W;
    localparam CW = $clog2(DEPTH + 1);
    localparam integer ROOM_LIMIT = DEPTH - 2 * PORTS;

    reg [DEPTH*EW-1:0] fifo_reg;
    reg [CW-1:0] count_reg;

    // COMPACTION
    reg [DEPTH*EW-1:0] next_fifo;
    integer at;
    integer p;
    always @(*) begin
        next_fifo = fifo_reg;
        at = 0;
        if (count_reg != {CW{1'b0}}) begin
            next_fifo = fifo_reg >> EW;
            at = count_reg - 1;
        end else begin
            at = 0;
        end
        for (p = 0; p < PORTS; p = p + 1) begin
            if (push_valid[p]) begin
                next_fifo[at*EW+:EW] = push_entries[p*EW+:EW];
                at = at + 1;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            fifo_reg        <= {DEPTH * EW{1'b0}};
            count_reg       <= {CW{1'b0}};
            rel_sched_valid <= 1'b0;
            rel_sched_entry <= {EW{1'b0}};
        end else begin
            fifo_reg        <= next_fifo;
            count_reg       <= at[CW-1:0];
            rel_sched_valid <= (count_reg != {CW{1'b0}});
            rel_sched_entry <= fifo_reg[EW-1:0];
        end
    end

    assign room  = (count_reg <= ROOM_LIMIT[CW-1:0]);
    assign empty = (count_reg == {CW{1'b0}}) & ~rel_sched_valid;

endmodule

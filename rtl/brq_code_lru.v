// Release order of the spectrum cache entries and oldest-candidate pick
`include "brq_defs.vh"

module brq_code_lru (
    input wire clk,
    input wire rst_n,

    input wire [`BRQ_NENTRY-1:0] released,

    input  wire [`BRQ_NENTRY-1:0] candidates,
    output wire [`BRQ_NENTRY-1:0] oldest_onehot
);

    localparam NENTRY = `BRQ_NENTRY;
    localparam NPAIR = NENTRY * (NENTRY - 1) / 2;

    // Bit (i, j) with i < j is set while entry i was released before entry j
    reg  [        NPAIR-1:0] age_reg;
    reg  [        NPAIR-1:0] age_next;
    wire [NENTRY*NENTRY-1:0] older;

    genvar row;
    genvar col;
    generate
        for (row = 0; row < NENTRY; row = row + 1) begin : g_row
            for (col = 0; col < NENTRY; col = col + 1) begin : g_col
                if (row < col) begin : g_upper
                    assign older[row*NENTRY+col] = age_reg[row*NENTRY-(row*(row+1))/2+col-row-1];
                end else if (row > col) begin : g_lower
                    assign older[row*NENTRY+col] = ~age_reg[col*NENTRY-(col*(col+1))/2+row-col-1];
                end else begin : g_diag
                    assign older[row*NENTRY+col] = 1'b1;
                end
            end
        end
    endgenerate

    // AGE UPDATE
    // Entries released in the same cycle keep their order among themselves.
    generate
        for (row = 0; row < NENTRY; row = row + 1) begin : g_age_row
            for (col = row + 1; col < NENTRY; col = col + 1) begin : g_age_col
                localparam integer PAIR = row * NENTRY - (row * (row + 1)) / 2 + col - row - 1;

                always @(*) begin
                    if (released[row] && !released[col]) begin
                        age_next[PAIR] = 1'b0;
                    end else if (released[col] && !released[row]) begin
                        age_next[PAIR] = 1'b1;
                    end else begin
                        age_next[PAIR] = age_reg[PAIR];
                    end
                end
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            age_reg <= {NPAIR{1'b1}};
        end else begin
            age_reg <= age_next;
        end
    end

    // OLDEST CANDIDATE
    wire [NENTRY-1:0] pick;

    generate
        for (row = 0; row < NENTRY; row = row + 1) begin : g_pick
            assign pick[row] = candidates[row] & (&(~candidates | older[row*NENTRY+:NENTRY]));
        end
    endgenerate

    assign oldest_onehot = pick;

endmodule

// Spectrum cache release order against a ranked list of the entries
`include "brq_defs.vh"

module brq_code_lru_formal (
    input logic                   clk,
    input logic [`BRQ_NENTRY-1:0] released,
    input logic [`BRQ_NENTRY-1:0] candidates
);

    localparam int NENTRY = `BRQ_NENTRY;
    localparam int EW = `BRQ_ENTRY_W;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    logic [NENTRY-1:0] oldest_onehot;

    brq_code_lru dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .released     (released),
        .candidates   (candidates),
        .oldest_onehot(oldest_onehot)
    );

    // RANKED LIST
    // Rank 0 is the entry released longest ago. Entries released in one cycle move behind
    // the others and keep their order among themselves. Reset ranks the entries by index.
    logic [EW-1:0] rank      [NENTRY];
    logic [EW-1:0] rank_next [NENTRY];
    logic [EW:0]   kept;

    always_comb begin
        kept = '0;
        for (int e = 0; e < NENTRY; e++) kept = kept + (EW + 1)'(!released[e]);
        for (int e = 0; e < NENTRY; e++) begin
            rank_next[e] = released[e] ? EW'(kept) : '0;
            for (int f = 0; f < NENTRY; f++) begin
                if (released[f] == released[e] && rank[f] < rank[e])
                    rank_next[e] = rank_next[e] + EW'(1);
            end
        end
    end

    always_ff @(posedge clk) begin
        for (int e = 0; e < NENTRY; e++) rank[e] <= rst_n ? rank_next[e] : EW'(e);
    end

    // EXPECTED PICK
    logic [NENTRY-1:0] expected;
    logic [NENTRY*NENTRY-1:0] order_match;
    always_comb begin
        for (int e = 0; e < NENTRY; e++) begin
            expected[e] = candidates[e];
            for (int f = 0; f < NENTRY; f++) begin
                if (candidates[f] && rank[f] < rank[e]) expected[e] = 1'b0;
                order_match[e*NENTRY+f] = e == f || dut.older[e*NENTRY+f] == (rank[e] < rank[f]);
            end
        end
    end

    a_oldest : assert property (@(posedge clk) !rst_n || oldest_onehot == expected);

    // INDUCTION INVARIANT
    // The order matrix of the unit is the order of the ranks, which stay distinct.
    logic ranks_distinct;
    always_comb begin
        ranks_distinct = 1'b1;
        for (int e = 0; e < NENTRY; e++) begin
            for (int f = e + 1; f < NENTRY; f++) if (rank[e] == rank[f]) ranks_distinct = 1'b0;
        end
    end

    a_order : assert property (@(posedge clk) !rst_n || (order_match == '1 && ranks_distinct));

endmodule

// Weighted shares of two contexts that are backlogged with a slot to grant at every decision
`include "brq_defs.vh"

module brq_sched_arb_formal (
    input logic                   clk,
    input logic                   start,
    input logic [ `BRQ_CTX_W-1:0] first_pick,
    input logic [ `BRQ_CTX_W-1:0] second_pick,
    input logic [            8:0] first_quota_pick,
    input logic [`BRQ_NCTX*9-1:0] other_quota
);

    localparam int NCTX = `BRQ_NCTX;
    localparam int CW = `BRQ_CTX_W;

    // RESET
    logic init = 1'b1;
    logic rst_n;
    always_ff @(posedge clk) init <= 1'b0;
    assign rst_n = !init;

    // CONTEXTS AND QUOTAS
    // Two contexts, first below second, are picked in the reset cycle with the quota of the
    // first. They are the only members, so their quotas are at least one and sum to 256.
    // The quotas of the other contexts are left free, because they are never backlogged.
    logic [CW-1:0] first;
    logic [CW-1:0] second;
    logic [8:0]    first_quota;
    logic [8:0]    second_quota;

    always_ff @(posedge clk) begin
        if (init) begin
            first       <= first_pick;
            second      <= second_pick;
            first_quota <= first_quota_pick;
        end
    end

    assign second_quota = 9'd256 - first_quota;

    logic [NCTX-1:0]   pair;
    logic [NCTX*9-1:0] quota;
    always_comb begin
        pair = '0;
        pair[first] = 1'b1;
        pair[second] = 1'b1;
        quota = other_quota;
        quota[first*9+:9] = first_quota;
        quota[second*9+:9] = second_quota;
    end

    logic          done;
    logic [CW-1:0] winner;

    brq_sched_arb dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .start  (start),
        .backlog(pair),
        .live   (pair),
        .quota  (quota),
        .done   (done),
        .winner (winner)
    );

    // DECISIONS
    // Grant starts a decision only once the one before is done.
    logic [4:0] pending;
    always_ff @(posedge clk) begin
        if (!rst_n) pending <= '0;
        else pending <= {pending[3:0], start};
    end

    always_comb begin
        if (!rst_n) assume (!start);
        else assume (!start || pending == '0);
        if (rst_n) assume (first < second && first_quota != 9'd0 && first_quota < 9'd256);
    end

    // LEDGER
    // Every decision credits the first context its quota and each grant to it debits a frame.
    // With ties to the lower index the ledger stays in [-128, 128), a range of one frame, so
    // any 256 consecutive decisions grant the first context exactly its quota.
    logic signed [11:0] ledger;
    always_ff @(posedge clk) begin
        if (!rst_n) ledger <= '0;
        else if (done) ledger <= ledger + 12'(first_quota) - (winner == first ? 12'sd256 : 12'sd0);
    end

    // DEFICITS
    // Between decisions the first context's deficit is the ledger, the second's its negation
    // and every other deficit zero, which makes the ledger range inductive.
    logic signed [11:0] first_deficit;
    logic signed [11:0] second_deficit;
    logic [NCTX*12-1:0] other_deficits;
    always_comb begin
        first_deficit = dut.deficit_reg[first*12+:12];
        second_deficit = dut.deficit_reg[second*12+:12];
        other_deficits = dut.deficit_reg & ~(NCTX*12)'(12'hfff << (first*12))
            & ~(NCTX*12)'(12'hfff << (second*12));
    end

    a_stages : assert property (@(posedge clk) !rst_n
        || {dut.s4_reg, dut.s3_reg, dut.s2_reg, dut.s1_reg} == pending[3:0]);
    a_deficits : assert property (@(posedge clk) !rst_n || pending != '0
        || (first_deficit == ledger && second_deficit == -ledger && other_deficits == '0));
    a_done : assert property (@(posedge clk) !rst_n || done == pending[4]);
    a_winner : assert property (@(posedge clk) !rst_n || !done || winner == first || winner == second);
    a_ledger : assert property (@(posedge clk) !rst_n || (ledger >= -12'sd128 && ledger < 12'sd128));

endmodule

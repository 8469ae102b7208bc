// Arbiter stand-in that names any live context five cycles after the start
module brq_sched_arb (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [  `BRQ_NCTX-1:0] backlog,
    input  logic [  `BRQ_NCTX-1:0] live,
    input  logic [`BRQ_NCTX*9-1:0] quota,
    output logic                   done,
    output logic [ `BRQ_CTX_W-1:0] winner
);

    // The choice comes from quota bits, which the harness leaves free in every cycle
    wire [`BRQ_CTX_W-1:0] pick = quota[`BRQ_CTX_W-1:0];
    logic [3:0] stages;
    logic [`BRQ_NCTX-1:0] live_kept;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            stages <= '0;
            done   <= 1'b0;
            winner <= '0;
        end else begin
            stages <= {stages[2:0], start};
            done   <= stages[3];
            if (stages[3]) winner <= pick;
        end
        if (start) live_kept <= live;
    end

    always_comb begin
        if (rst_n && stages[3]) assume (live_kept[pick]);
    end

endmodule

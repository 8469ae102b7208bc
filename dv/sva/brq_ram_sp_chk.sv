// Address checks on every single-port RAM
module brq_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

    // The wrapper has no reset, and an owner may hold en high through reset with its address
    // counter still unknown. The checks start at the first edge with a known address.
    logic armed = 1'b0;

    always_ff @(posedge clk) begin
        if (!$isunknown({en, addr})) begin
            armed <= 1'b1;
        end
    end

    a_known: assert property (@(posedge clk) armed && en |-> !$isunknown({we, addr}));
    a_in_range: assert property (@(posedge clk) armed && en |-> int'(addr) < DEPTH);

endmodule

bind brq_ram_sp brq_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

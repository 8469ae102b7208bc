// Saturating 32-bit event counter in two halves with a registered carry
module brq_snap_counter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        inc,
    output wire [31:0] count
);

    localparam HALF_W = 16;
    localparam [HALF_W-1:0] HALF_ONES = {HALF_W{1'b1}};
    localparam [HALF_W-1:0] HALF_ONES_LESS_ONE = HALF_ONES - 1'b1;

    reg  [HALF_W-1:0] low_reg;
    reg  [HALF_W-1:0] high_reg;
    reg               low_full_reg;  // low half is all ones
    reg               high_full_reg;  // high half is all ones

    wire              step = inc && !(low_full_reg && high_full_reg);

    // A clear is applied before an increment of the same cycle, so the count then reads one.
    always @(posedge clk) begin
        if (!rst_n) begin
            low_reg       <= {HALF_W{1'b0}};
            high_reg      <= {HALF_W{1'b0}};
            low_full_reg  <= 1'b0;
            high_full_reg <= 1'b0;
        end else if (clear) begin
            low_reg       <= {{(HALF_W - 1) {1'b0}}, inc};
            high_reg      <= {HALF_W{1'b0}};
            low_full_reg  <= 1'b0;
            high_full_reg <= 1'b0;
        end else if (step) begin
            low_reg      <= low_reg + 1'b1;
            low_full_reg <= low_reg == HALF_ONES_LESS_ONE;
            if (low_full_reg) begin
                high_reg      <= high_reg + 1'b1;
                high_full_reg <= high_reg == HALF_ONES_LESS_ONE;
            end
        end
    end

    assign count = {high_reg, low_reg};

endmodule

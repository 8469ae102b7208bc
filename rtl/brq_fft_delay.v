// Fixed delay of DEPTH cycles for the transform commutators
module brq_fft_delay #(
    parameter DEPTH = 4,
    parameter WIDTH = 64
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

    localparam FLOP_MAX_BITS = 4096;

    generate
        if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_shift

            // SHIFT REGISTER
            reg     [WIDTH-1:0] stage_reg[0:DEPTH-1];
            integer             index;

            always @(posedge clk) begin
                stage_reg[0] <= din;
                for (index = 1; index < DEPTH; index = index + 1) begin
                    stage_reg[index] <= stage_reg[index-1];
                end
            end

            assign dout = stage_reg[DEPTH-1];

            // Reset is only needed by the memory form.
            wire unused_rst_n = rst_n;

        end else begin : g_ram

            // PAIRED WORDS IN A SINGLE-PORT RAM
            // Two consecutive words share one RAM word of DEPTH/2 entries: the pair is written
            // on odd cycles and the oldest pair is read on even cycles, so the single port
            // sustains one word per cycle each way. DEPTH must be a power of two of 8 or more.
            localparam PAIRS = DEPTH / 2;
            localparam PAIR_AW = $clog2(PAIRS);

            reg                odd_reg;
            reg  [PAIR_AW-1:0] pair_reg;
            reg  [PAIR_AW-1:0] ram_addr_reg;  // write pair_reg when odd, read pair_reg + 1
            reg                ram_we_reg;  // equal to odd_reg, for the macro pins
            reg  [  WIDTH-1:0] hold_reg;  // even word waiting for its pair
            reg  [  WIDTH-1:0] late_reg;  // odd word of the pair being sent
            reg  [  WIDTH-1:0] dout_reg;
            wire [2*WIDTH-1:0] ram_rdata;

            // Address and write enable are registered so that flip-flops of their own drive the
            // macro pins.
            always @(posedge clk) begin
                if (!rst_n) begin
                    odd_reg      <= 1'b0;
                    ram_we_reg   <= 1'b0;
                    pair_reg     <= {PAIR_AW{1'b0}};
                    ram_addr_reg <= {{(PAIR_AW - 1) {1'b0}}, 1'b1};
                end else begin
                    odd_reg    <= ~odd_reg;
                    ram_we_reg <= ~odd_reg;
                    if (odd_reg) begin
                        pair_reg     <= pair_reg + 1'b1;
                        ram_addr_reg <= pair_reg + {{(PAIR_AW - 2) {1'b0}}, 2'd2};
                    end else begin
                        ram_addr_reg <= pair_reg;
                    end
                end
            end

            brq_ram_sp #(
                .DEPTH(PAIRS),
                .WIDTH(2 * WIDTH)
            ) u_ram (
                .clk  (clk),
                .en   (1'b1),
                .we   (ram_we_reg),
                .addr (ram_addr_reg),
                .wdata({din, hold_reg}),
                .rdata(ram_rdata)
            );

            // SERIALIZE
            always @(posedge clk) begin
                if (odd_reg) begin
                    dout_reg <= ram_rdata[WIDTH-1:0];
                    late_reg <= ram_rdata[2*WIDTH-1:WIDTH];
                end else begin
                    hold_reg <= din;
                    dout_reg <= late_reg;
                end
            end

            assign dout = dout_reg;

        end
    endgenerate

endmodule

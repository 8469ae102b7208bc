// Satellite and cell words of every context's running and next job
`include "brq_defs.vh"

module brq_sched_store (
    input wire clk,
    input wire rst_n,

    // GRANT READS
    input wire       a_valid,
    input wire [9:0] a_addr,

    // FETCH WRITES
    input  wire                   w_valid,
    input  wire [            9:0] w_addr,
    input  wire [`BRQ_AXI_DW-1:0] w_data,
    output wire                   w_ready,

    output wire [`BRQ_AXI_DW-1:0] rdata
);

    localparam DEPTH = 1024;
    localparam BW = 10 + `BRQ_AXI_DW;

    // WRITE BUFFER
    // Fetch writes wait in two registers, so the fetch handshake never depends on the readers.
    reg  [   1:0] count_reg;
    reg  [BW-1:0] slot0_reg;
    reg  [BW-1:0] slot1_reg;

    // PORT ARBITRATION
    // Grant reads always win, so that port has no ready
    wire          drain = (count_reg != 2'd0) & ~a_valid;
    wire          push = w_valid & (count_reg != 2'd2);
    assign w_ready = (count_reg != 2'd2);

    always @(posedge clk) begin
        if (!rst_n) begin
            count_reg <= 2'd0;
            slot0_reg <= {BW{1'b0}};
            slot1_reg <= {BW{1'b0}};
        end else begin
            case ({
                push, drain
            })
                2'b10: begin
                    count_reg <= count_reg + 2'd1;
                    if (count_reg == 2'd0) begin
                        slot0_reg <= {w_addr, w_data};
                    end else begin
                        slot1_reg <= {w_addr, w_data};
                    end
                end
                2'b01: begin
                    count_reg <= count_reg - 2'd1;
                    slot0_reg <= slot1_reg;
                end
                2'b11: begin
                    if (count_reg == 2'd1) begin
                        slot0_reg <= {w_addr, w_data};
                    end else begin
                        slot0_reg <= slot1_reg;
                        slot1_reg <= {w_addr, w_data};
                    end
                end
                default: begin
                end
            endcase
        end
    end

    wire       ram_en = a_valid | drain;
    wire [9:0] ram_addr = a_valid ? a_addr : slot0_reg[BW-1-:10];

    brq_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(`BRQ_AXI_DW)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (drain),
        .addr (ram_addr),
        .wdata(slot0_reg[`BRQ_AXI_DW-1:0]),
        .rdata(rdata)
    );

endmodule

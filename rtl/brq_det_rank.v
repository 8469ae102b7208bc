// Ranked peak list of one satellite, kept in the job's result area.
`include "brq_defs.vh"

module brq_det_rank #(
    parameter AREAS = 16
) (
    input wire clk,
    input wire rst_n,

    // LIST STEPS
    input wire clear,
    input wire load,
    input wire store,
    input wire busy,
    input wire [1:0] slot,
    input wire rank_take,
    input wire [`BRQ_AREA_W-1:0] area,
    input wire [`BRQ_SAT_W-1:0] sat,
    input wire [`BRQ_PEAKS*`BRQ_AREA_DATA_W-1:0] fresh,  // candidates of this pass

    // HAND-OFF READS
    input  wire                        area_rd_valid,
    input  wire [    `BRQ_AREA_AW-1:0] area_rd_addr,
    output wire                        area_rd_grant,
    output wire [`BRQ_PEAK_DATA_W-1:0] area_rd_data
);

    localparam ENTRY_W = `BRQ_AREA_DATA_W;
    localparam NPEAK = `BRQ_PEAKS;
    localparam SORT_W = 1 + `BRQ_ACC_W + `BRQ_CELL_W + `BRQ_PHASE_W;
    localparam AREA_DEPTH = AREAS << (`BRQ_AREA_AW - `BRQ_AREA_W);

    integer                       index;

    // RANKING
    // Key {valid, value, inverted ordinal, inverted index}: the larger value wins, then the
    // earlier cell, then the lower index. An empty entry has a zero key.
    reg     [  NPEAK*ENTRY_W-1:0] list_reg;
    wire    [  NPEAK*ENTRY_W-1:0] ranked;
    wire    [   NPEAK*SORT_W-1:0] ranked_key;
    reg     [2*NPEAK*ENTRY_W-1:0] rank_data;
    wire    [ 2*NPEAK*SORT_W-1:0] rank_key;

    always @(*) begin
        for (index = 0; index < NPEAK; index = index + 1) begin
            rank_data[index*ENTRY_W+:ENTRY_W] = list_reg[index*ENTRY_W+:ENTRY_W];
            rank_data[(NPEAK+index)*ENTRY_W+:ENTRY_W] = fresh[index*ENTRY_W+:ENTRY_W];
        end
    end

    genvar key;
    generate
        for (key = 0; key < 2 * NPEAK; key = key + 1) begin : g_key
            wire [ENTRY_W-1:0] entry = rank_data[key*ENTRY_W+:ENTRY_W];
            wire unused_entry = ^entry;

            assign rank_key[key*SORT_W+:SORT_W] = !entry[`BRQ_P0_VALID] ? {SORT_W{1'b0}} : {
                1'b1, entry[`BRQ_P0_VALUE], ~entry[`BRQ_P0_ORD], ~entry[`BRQ_AREA_INDEX+:`BRQ_PHASE_W]
            };
        end
    endgenerate

    wire unused_ranked_key = ^ranked_key;

    brq_det_top4 #(
        .KEY_W (SORT_W),
        .DATA_W(ENTRY_W)
    ) u_top4 (
        .clk   (clk),
        .s_key (rank_key),
        .s_data(rank_data),
        .m_key (ranked_key),
        .m_data(ranked)
    );

    // RESULT AREAS
    // Loads and stores of the list come first, and the hand-off reads in any other cycle.
    wire [`BRQ_AREA_AW-1:0] list_addr = {area, sat, slot};
    wire [     ENTRY_W-1:0] area_rdata;

    brq_ram_sp #(
        .DEPTH(AREA_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_area (
        .clk  (clk),
        .en   (load || store || (area_rd_valid && !busy)),
        .we   (store),
        .addr (busy ? list_addr : area_rd_addr),
        .wdata(list_reg[slot*ENTRY_W+:ENTRY_W]),
        .rdata(area_rdata)
    );

    assign area_rd_grant = area_rd_valid && !busy;
    assign area_rd_data  = area_rdata[`BRQ_PEAK_DATA_W-1:0];

    // LIST
    reg       load_reg;
    reg [1:0] load_slot_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            load_reg <= 1'b0;
        end else begin
            load_reg <= load;
        end
        load_slot_reg <= slot;
    end

    always @(posedge clk) begin
        if (clear) begin
            list_reg <= {(NPEAK * ENTRY_W) {1'b0}};
        end else if (load_reg) begin
            list_reg[load_slot_reg*ENTRY_W+:ENTRY_W] <= area_rdata;
        end else if (rank_take) begin
            list_reg <= ranked;
        end
    end

endmodule

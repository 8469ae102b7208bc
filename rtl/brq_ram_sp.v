// Single-port RAM with read data registered one cycle after the read
module brq_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

    localparam ADDR_W = $clog2(DEPTH);
    localparam FLOP_MAX_BITS = 4096;
    localparam NMACRO = 15;

    // MACRO TABLE
    // Area is the footprint with a 2 um placement halo on every side, in units of 0.01 um2.
    function integer macro_depth;
        input integer index;
        begin
            case (index)
                0: macro_depth = 128;
                1: macro_depth = 2048;
                2: macro_depth = 256;
                3: macro_depth = 256;
                4: macro_depth = 256;
                5: macro_depth = 64;
                6: macro_depth = 64;
                7: macro_depth = 64;
                8: macro_depth = 64;
                9: macro_depth = 256;
                10: macro_depth = 256;
                11: macro_depth = 32;
                12: macro_depth = 512;
                13: macro_depth = 64;
                default: macro_depth = 64;
            endcase
        end
    endfunction

    function integer macro_width;
        input integer index;
        begin
            case (index)
                0: macro_width = 64;
                1: macro_width = 39;
                2: macro_width = 256;
                3: macro_width = 32;
                4: macro_width = 34;
                5: macro_width = 21;
                6: macro_width = 25;
                7: macro_width = 256;
                8: macro_width = 28;
                9: macro_width = 128;
                10: macro_width = 64;
                11: macro_width = 46;
                12: macro_width = 8;
                13: macro_width = 20;
                default: macro_width = 22;
            endcase
        end
    endfunction

    function integer macro_area;
        input integer index;
        begin
            case (index)
                0: macro_area = 53043;
                1: macro_area = 415070;
                2: macro_area = 327800;
                3: macro_area = 56856;
                4: macro_area = 59478;
                5: macro_area = 14455;
                6: macro_area = 17110;
                7: macro_area = 189230;
                8: macro_area = 18630;
                9: macro_area = 182336;
                10: macro_area = 95312;
                11: macro_area = 15322;
                12: macro_area = 37628;
                13: macro_area = 14166;
                default: macro_area = 15033;
            endcase
        end
    endfunction

    function integer macro_tiles;
        input integer index;
        input integer depth;
        input integer width;
        begin
            macro_tiles = ((depth + macro_depth(index) - 1) / macro_depth(index)) *
                ((width + macro_width(index) - 1) / macro_width(index));
        end
    endfunction

    // Smallest total area wins, and the first entry wins a tie.
    function integer macro_pick;
        input integer depth;
        input integer width;
        integer index;
        integer cost;
        integer best_cost;
        begin
            macro_pick = 0;
            best_cost  = macro_tiles(0, depth, width) * macro_area(0);
            for (index = 1; index < NMACRO; index = index + 1) begin
                cost = macro_tiles(index, depth, width) * macro_area(index);
                if (cost < best_cost) begin
                    macro_pick = index;
                    best_cost  = cost;
                end
            end
        end
    endfunction

    generate
        if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

            // FLIP-FLOP ARRAY
            // The array is rounded up to a power of two so that no read can pass its end. Words past
            // DEPTH are never written, so synthesis removes them.
            reg [WIDTH-1:0] mem_reg[0:(1<<ADDR_W)-1];
            reg [WIDTH-1:0] rdata_reg;

            wire in_range = {1'b0, addr} < DEPTH[ADDR_W:0];

            always @(posedge clk) begin
                if (en && we && in_range) begin
                    mem_reg[addr] <= wdata;
                end
                if (en && !we) begin
                    rdata_reg <= mem_reg[addr];
                end
            end

            assign rdata = rdata_reg;

        end else begin : g_macros

            localparam MACRO = macro_pick(DEPTH, WIDTH);
            localparam MACRO_DEPTH = macro_depth(MACRO);
            localparam MACRO_WIDTH = macro_width(MACRO);
            localparam MACRO_AW = $clog2(MACRO_DEPTH);
            localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
            localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
            localparam WIDE_W = COLS * MACRO_WIDTH;
            localparam WIDE_AW = (ADDR_W > MACRO_AW ? ADDR_W : MACRO_AW) + 1;

            // ADDRESS SPLIT
            reg     [         WIDE_AW-1:0] addr_wide;
            reg     [          WIDE_W-1:0] wdata_wide;
            wire    [        MACRO_AW-1:0] macro_addr;
            wire    [WIDE_AW-MACRO_AW-1:0] row;
            reg     [            ROWS-1:0] row_sel_reg;
            wire    [            ROWS-1:0] row_hit;
            wire    [     ROWS*WIDE_W-1:0] rdata_rows;
            reg     [          WIDE_W-1:0] rdata_wide;
            integer                        row_count;

            always @(*) begin
                addr_wide = {WIDE_AW{1'b0}};
                addr_wide[ADDR_W-1:0] = addr;
                wdata_wide = {WIDE_W{1'b0}};
                wdata_wide[WIDTH-1:0] = wdata;
            end

            assign macro_addr = addr_wide[MACRO_AW-1:0];
            assign row = addr_wide[WIDE_AW-1:MACRO_AW];

            // TILES
            genvar row_index;
            genvar col_index;
            for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
                localparam [WIDE_AW-MACRO_AW-1:0] ROW_ID = row_index;

                assign row_hit[row_index] = row == ROW_ID;

                always @(posedge clk) begin
                    if (en && !we) begin
                        row_sel_reg[row_index] <= row_hit[row_index];
                    end
                end

                for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
                    brq_ram_macro #(
                        .DEPTH(MACRO_DEPTH),
                        .WIDTH(MACRO_WIDTH)
                    ) u_tile (
                        .clk  (clk),
                        .ce   (en && row_hit[row_index]),
                        .we   (we),
                        .addr (macro_addr),
                        .wdata(wdata_wide[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
                        .rdata(rdata_rows[row_index*WIDE_W+col_index*MACRO_WIDTH+:MACRO_WIDTH])
                    );
                end
            end

            // READ ROW SELECT
            always @(*) begin
                rdata_wide = {WIDE_W{1'b0}};
                for (row_count = 0; row_count < ROWS; row_count = row_count + 1) begin
                    rdata_wide = rdata_wide |
                        (rdata_rows[row_count*WIDE_W+:WIDE_W] & {WIDE_W{row_sel_reg[row_count]}});
                end
            end

            assign rdata = rdata_wide[WIDTH-1:0];

            if (WIDE_W > WIDTH) begin : g_pad
                wire unused_pad = ^rdata_wide[WIDE_W-1:WIDTH];
            end

        end
    endgenerate

endmodule

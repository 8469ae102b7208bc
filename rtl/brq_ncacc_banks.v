// Accumulator banks with their port arbitration and the detection read path.
`include "brq_defs.vh"

module brq_ncacc_banks (
    input wire clk,
    input wire rst_n,

    // ROW CACHE PORTS, ONE PER ROW PARITY
    input  wire [                   1:0] op_valid,
    input  wire [                   1:0] op_we,
    input  wire [                   3:0] op_bank,
    input  wire [                  15:0] op_addr,
    output wire [                   1:0] op_grant,
    input  wire [16*`BRQ_LANE_ACC_W-1:0] wb_data,
    output wire [16*`BRQ_LANE_ACC_W-1:0] ld_data,

    // DETECTION READS
    input  wire                    rd_valid,
    input  wire [ `BRQ_CELL_W-1:0] rd_cell,
    input  wire [`BRQ_PHASE_W-1:0] rd_phase,
    output wire                    rd_rsp_valid,
    output wire [  `BRQ_ACC_W-1:0] rd_rsp_data,

    // SCAN READS, ONE PER BANK
    input  wire [                 `BRQ_LANES-1:0] scan_rd_valid,
    input  wire [     `BRQ_LANES*`BRQ_CELL_W-1:0] scan_rd_cell,
    input  wire [`BRQ_LANES*(`BRQ_PHASE_W-3)-1:0] scan_rd_row,
    output wire [   `BRQ_LANES*16*`BRQ_ACC_W-1:0] scan_rd_data
);

    localparam ACC_W = `BRQ_ACC_W;
    localparam LANES = `BRQ_LANES;
    localparam BANKS = 4;
    localparam ROW_W = 8 * ACC_W;
    localparam LINE_W = LANES * ROW_W;
    localparam DEPTH = 256;
    localparam CELL_W = `BRQ_CELL_W;
    localparam ROWS_W = `BRQ_PHASE_W - 3;

    genvar bank;
    genvar parity;
    genvar quarter;

    // DETECTION REQUEST
    // A read is registered before it meets the grant, which keeps the request inputs off the row
    // caches. The answer follows four cycles after the read.
    reg                    request_valid_reg;
    reg [      CELL_W-1:0] request_cell_reg;
    reg [`BRQ_PHASE_W-1:0] request_phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            request_valid_reg <= 1'b0;
        end else begin
            request_valid_reg <= rd_valid;
        end
        request_cell_reg  <= rd_cell;
        request_phase_reg <= rd_phase;
    end

    // ARBITRATION
    // A detection read takes its macro, and the stream operation that wanted the same bank and
    // parity waits a cycle. Scan reads are not arbitrated, because they come only in the scan
    // budget, where neither of the others may come (the checker asserts that). Keeping them off
    // the grant keeps the row caches' grant path as it was.
    wire [1:0] rd_bank = request_cell_reg[1:0];
    wire       rd_parity = request_phase_reg[3];

    assign op_grant[0] = op_valid[0] &&
        !(request_valid_reg && !rd_parity && rd_bank == op_bank[1:0]);
    assign op_grant[1] = op_valid[1] &&
        !(request_valid_reg && rd_parity && rd_bank == op_bank[3:2]);

    // REGISTERED ACCESSES
    reg [ 1:0] access_valid_reg;
    reg [ 1:0] access_we_reg;
    reg [ 3:0] access_bank_reg;
    reg [15:0] access_addr_reg;
    reg [ 3:0] data_bank_reg;

    reg        det_valid_reg;
    reg [ 1:0] det_bank_reg;
    reg        det_parity_reg;
    reg [ 1:0] det_quarter_reg;
    reg [ 7:0] det_addr_reg;
    reg [ 2:0] det_entry_reg;

    reg        det_data_valid_reg;
    reg [ 4:0] det_data_macro_reg;
    reg [ 2:0] det_data_entry_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            access_valid_reg   <= 2'b00;
            det_valid_reg      <= 1'b0;
            det_data_valid_reg <= 1'b0;
        end else begin
            access_valid_reg   <= op_grant;
            det_valid_reg      <= request_valid_reg;
            det_data_valid_reg <= det_valid_reg;
        end
    end

    always @(posedge clk) begin
        access_we_reg      <= op_we;
        access_bank_reg    <= op_bank;
        access_addr_reg    <= op_addr;
        data_bank_reg      <= access_bank_reg;
        det_bank_reg       <= rd_bank;
        det_parity_reg     <= rd_parity;
        det_quarter_reg    <= request_phase_reg[10:9];
        det_addr_reg       <= {request_cell_reg[4:2], request_phase_reg[8:4]};
        det_entry_reg      <= request_phase_reg[2:0];
        det_data_macro_reg <= {det_bank_reg, det_parity_reg, det_quarter_reg};
        det_data_entry_reg <= det_entry_reg;
    end

    // SCAN READ ROWS
    // Rows r and r + 1 have opposite parities, so each read takes one even and one odd macro of
    // its bank, possibly in different quarters. The request is registered as it comes, and the
    // macro addresses are formed in the access cycle, to keep the row arithmetic off the inputs.
    reg [LANES-1:0] scan_valid_reg;
    reg [LANES*CELL_W-1:0] scan_cell_reg;
    reg [LANES*ROWS_W-1:0] scan_row_reg;
    reg [LANES-1:0] scan_swap_data_reg;
    reg [2*LANES*2-1:0] scan_quarter_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            scan_valid_reg <= {LANES{1'b0}};
        end else begin
            scan_valid_reg <= scan_rd_valid;
        end
        scan_cell_reg <= scan_rd_cell;
        scan_row_reg  <= scan_rd_row;
    end

    // The odd row of the pair is r or r + 1, whichever is odd, and both share r >> 1. The even
    // row is one pair on when r is odd, with 255 wrapping to 0.
    integer lane;
    reg [ROWS_W-2:0] pair;
    reg [ROWS_W-2:0] pair_next;
    reg [CELL_W-3:0] cell_line;
    reg [2*LANES*8-1:0] scan_addr;  // {odd, even} per lane
    reg [2*LANES*2-1:0] scan_quarter;  // {odd, even} per lane
    reg [LANES-1:0] scan_swap;

    always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            cell_line = scan_cell_reg[lane*CELL_W+2+:CELL_W-2];
            pair = scan_row_reg[lane*ROWS_W+1+:ROWS_W-1];
            scan_swap[lane] = scan_row_reg[lane*ROWS_W];
            pair_next = pair + {{(ROWS_W - 2) {1'b0}}, scan_swap[lane]};
            scan_addr[lane*16+:8] = {cell_line, pair_next[4:0]};
            scan_addr[lane*16+8+:8] = {cell_line, pair[4:0]};
            scan_quarter[lane*4+:2] = pair_next[ROWS_W-2:ROWS_W-3];
            scan_quarter[lane*4+2+:2] = pair[ROWS_W-2:ROWS_W-3];
        end
    end

    always @(posedge clk) begin
        scan_swap_data_reg    <= scan_swap;
        scan_quarter_data_reg <= scan_quarter;
    end

    // MACROS
    // Macro index is {bank, parity, quarter}.
    wire [32*ROW_W-1:0] macro_rdata;

    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
            for (parity = 0; parity < 2; parity = parity + 1) begin : g_parity
                for (quarter = 0; quarter < LANES; quarter = quarter + 1) begin : g_quarter
                    localparam MACRO = bank * 8 + parity * 4 + quarter;
                    localparam [1:0] BANK_ID = bank;
                    localparam [0:0] PARITY_ID = parity;
                    localparam [1:0] QUARTER_ID = quarter;

                    wire det_hit = det_valid_reg && det_bank_reg == BANK_ID &&
                        det_parity_reg == PARITY_ID && det_quarter_reg == QUARTER_ID;
                    wire stream_hit = access_valid_reg[parity] &&
                        access_bank_reg[parity*2+:2] == BANK_ID;
                    wire scan_hit = scan_valid_reg[bank] &&
                        scan_quarter[bank*4+parity*2+:2] == QUARTER_ID;
                    wire en = scan_hit || det_hit || stream_hit;
                    wire we = stream_hit && access_we_reg[parity];
                    wire [7:0] addr = det_hit ? det_addr_reg : stream_hit ?
                        access_addr_reg[parity*8+:8] : scan_addr[bank*16+parity*8+:8];

                    brq_ram_sp #(
                        .DEPTH(DEPTH),
                        .WIDTH(ROW_W)
                    ) u_ram (
                        .clk  (clk),
                        .en   (en),
                        .we   (we),
                        .addr (addr),
                        .wdata(wb_data[parity*LINE_W+quarter*ROW_W+:ROW_W]),
                        .rdata(macro_rdata[MACRO*ROW_W+:ROW_W])
                    );

                end
            end
        end
    endgenerate

    // LOAD DATA
    generate
        for (parity = 0; parity < 2; parity = parity + 1) begin : g_load
            localparam [0:0] PARITY_ID = parity;
            wire [2:0] group = {data_bank_reg[parity*2+:2], PARITY_ID};

            assign ld_data[parity*LINE_W+:LINE_W] = macro_rdata[group*LINE_W+:LINE_W];
        end
    endgenerate

    // SCAN DATA
    // Words 0 to 7 of a lane come from row r and words 8 to 15 from row r + 1.
    reg [LANES*2*ROW_W-1:0] scan_data_reg;

    generate
        for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_scan
            localparam [1:0] BANK_ID = bank;
            wire [1:0] quarter_even = scan_quarter_data_reg[bank*4+:2];
            wire [1:0] quarter_odd = scan_quarter_data_reg[bank*4+2+:2];
            wire [ROW_W-1:0] even = macro_rdata[{BANK_ID, 1'b0, quarter_even}*ROW_W+:ROW_W];
            wire [ROW_W-1:0] odd = macro_rdata[{BANK_ID, 1'b1, quarter_odd}*ROW_W+:ROW_W];

            always @(posedge clk) begin
                scan_data_reg[bank*2*ROW_W+:2*ROW_W] <= scan_swap_data_reg[bank] ? {even, odd} :
                    {odd, even};
            end
        end
    endgenerate

    assign scan_rd_data = scan_data_reg;

    // DETECTION RESPONSE
    reg               rsp_valid_reg;
    reg  [ ACC_W-1:0] rsp_data_reg;
    wire [LINE_W-1:0] det_line = macro_rdata[det_data_macro_reg[4:2]*LINE_W+:LINE_W];
    wire [ ROW_W-1:0] det_row = det_line[det_data_macro_reg[1:0]*ROW_W+:ROW_W];

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= det_data_valid_reg;
        end
    end

    always @(posedge clk) begin
        rsp_data_reg <= det_row[det_data_entry_reg*ACC_W+:ACC_W];
    end

    assign rd_rsp_valid = rsp_valid_reg;
    assign rd_rsp_data  = rsp_data_reg;

endmodule

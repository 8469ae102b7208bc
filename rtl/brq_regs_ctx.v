// Configuration registers of one job context
`include "brq_defs.vh"

module brq_regs_ctx (
    input wire clk,
    input wire rst_n,

    // WRITE STROBES
    input wire                    select,
    input wire                    wr_ctrl,
    input wire                    wr_weight,
    input wire                    wr_region,
    input wire                    wr_window,
    input wire                    wr_dring_base,
    input wire                    wr_dring_log2,
    input wire                    wr_dring_head,
    input wire                    wr_rring_base,
    input wire                    wr_rring_log2,
    input wire                    wr_rring_tail,
    input wire [`BRQ_AXIL_DW-1:0] wr_data,
    input wire [   `BRQ_CELL_W:0] wr_region_end,

    // CONFIGURATION
    output wire                      ctx_enable,
    output wire                      ctx_drain,
    output wire                      ctx_abort,
    output wire [ `BRQ_WEIGHT_W-1:0] ctx_weight,
    output wire [   `BRQ_CELL_W-1:0] ctx_region_first,
    output wire [     `BRQ_CELL_W:0] ctx_region_count,
    output wire [     `BRQ_CELL_W:0] ctx_region_end,
    output wire [  `BRQ_EPOCH_W-1:0] ctx_win_start,
    output wire [`BRQ_WIN_LEN_W-1:0] ctx_win_len,
    output wire [   `BRQ_AXI_AW-1:0] dring_base,
    output wire [               3:0] dring_log2,
    output wire [              15:0] dring_head,
    output wire [   `BRQ_AXI_AW-1:0] rring_base,
    output wire [               3:0] rring_log2,
    output wire [              15:0] rring_tail
);

    localparam CELL_W = `BRQ_CELL_W;
    localparam COUNT_W = `BRQ_CELL_W + 1;
    localparam WEIGHT_W = `BRQ_WEIGHT_W;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam WIN_LEN_W = `BRQ_WIN_LEN_W;
    localparam AXI_AW = `BRQ_AXI_AW;

    // FIELDS
    localparam CTX_ENABLE_BIT = 0;
    localparam CTX_ABORT_BIT = 1;
    localparam CTX_DRAIN_BIT = 2;
    localparam REGION_COUNT_LSB = 8;
    localparam WINDOW_LEN_LSB = 16;
    localparam RING_LOG2_W = 4;
    localparam RING_INDEX_W = 16;
    localparam DRING_ALIGN_W = 9;
    localparam RRING_ALIGN_W = 4;
    localparam [WEIGHT_W-1:0] WEIGHT_RESET = 6'd1;

    reg                      enable_reg;
    reg                      drain_reg;
    reg                      abort_reg;
    reg [ `BRQ_WEIGHT_W-1:0] weight_reg;
    reg [   `BRQ_CELL_W-1:0] region_first_reg;
    reg [     `BRQ_CELL_W:0] region_count_reg;
    reg [     `BRQ_CELL_W:0] region_end_reg;
    reg [  `BRQ_EPOCH_W-1:0] win_start_reg;
    reg [`BRQ_WIN_LEN_W-1:0] win_len_reg;
    reg [   `BRQ_AXI_AW-1:0] dring_base_reg;
    reg [               3:0] dring_log2_reg;
    reg [              15:0] dring_head_reg;
    reg [   `BRQ_AXI_AW-1:0] rring_base_reg;
    reg [               3:0] rring_log2_reg;
    reg [              15:0] rring_tail_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            enable_reg <= 1'b0;
            drain_reg <= 1'b0;
            abort_reg <= 1'b0;
            weight_reg <= WEIGHT_RESET;
            region_first_reg <= {CELL_W{1'b0}};
            region_count_reg <= {COUNT_W{1'b0}};
            region_end_reg <= {COUNT_W{1'b0}};
            win_start_reg <= {EPOCH_W{1'b0}};
            win_len_reg <= {WIN_LEN_W{1'b0}};
            dring_base_reg <= {AXI_AW{1'b0}};
            dring_log2_reg <= {RING_LOG2_W{1'b0}};
            dring_head_reg <= {RING_INDEX_W{1'b0}};
            rring_base_reg <= {AXI_AW{1'b0}};
            rring_log2_reg <= {RING_LOG2_W{1'b0}};
            rring_tail_reg <= {RING_INDEX_W{1'b0}};
        end else begin
            abort_reg <= select && wr_ctrl && wr_data[CTX_ABORT_BIT];
            if (select && wr_ctrl) begin
                enable_reg <= wr_data[CTX_ENABLE_BIT];
                drain_reg  <= wr_data[CTX_DRAIN_BIT];
            end
            if (select && wr_weight) begin
                weight_reg <= wr_data[WEIGHT_W-1:0];
            end
            if (select && wr_region) begin
                region_first_reg <= wr_data[CELL_W-1:0];
                region_count_reg <= wr_data[REGION_COUNT_LSB+:COUNT_W];
                region_end_reg   <= wr_region_end;
            end
            if (select && wr_window) begin
                win_start_reg <= wr_data[EPOCH_W-1:0];
                win_len_reg   <= wr_data[WINDOW_LEN_LSB+:WIN_LEN_W];
            end
            if (select && wr_dring_base) begin
                dring_base_reg <= {wr_data[AXI_AW-1:DRING_ALIGN_W], {DRING_ALIGN_W{1'b0}}};
            end
            if (select && wr_dring_log2) begin
                dring_log2_reg <= wr_data[RING_LOG2_W-1:0];
            end
            if (select && wr_dring_head) begin
                dring_head_reg <= wr_data[RING_INDEX_W-1:0];
            end
            if (select && wr_rring_base) begin
                rring_base_reg <= {wr_data[AXI_AW-1:RRING_ALIGN_W], {RRING_ALIGN_W{1'b0}}};
            end
            if (select && wr_rring_log2) begin
                rring_log2_reg <= wr_data[RING_LOG2_W-1:0];
            end
            if (select && wr_rring_tail) begin
                rring_tail_reg <= wr_data[RING_INDEX_W-1:0];
            end
        end
    end

    assign ctx_enable = enable_reg;
    assign ctx_drain = drain_reg;
    assign ctx_abort = abort_reg;
    assign ctx_weight = weight_reg;
    assign ctx_region_first = region_first_reg;
    assign ctx_region_count = region_count_reg;
    assign ctx_region_end = region_end_reg;
    assign ctx_win_start = win_start_reg;
    assign ctx_win_len = win_len_reg;
    assign dring_base = dring_base_reg;
    assign dring_log2 = dring_log2_reg;
    assign dring_head = dring_head_reg;
    assign rring_base = rring_base_reg;
    assign rring_log2 = rring_log2_reg;
    assign rring_tail = rring_tail_reg;

endmodule

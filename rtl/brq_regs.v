// AXI4-Lite register file with configuration checks and the interrupt
`include "brq_defs.vh"

module brq_regs #(
    parameter CD_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SLAVE
    input  wire [`BRQ_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [`BRQ_AXIL_DW-1:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`BRQ_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [`BRQ_AXIL_DW-1:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,

    // CAPTURE
    output wire                      cap_start,
    output wire                      cap_stop,
    output wire                      cap_mode,
    output wire [              15:0] cap_count,
    output wire [  `BRQ_EPOCH_W-1:0] cap_epoch,
    output wire                      cap_dropped_clr,
    output wire                      cap_slips_clr,
    input  wire                      cap_running,
    input  wire                      cap_overflow,
    input  wire                      cap_aligned,
    input  wire [  `BRQ_EPOCH_W-1:0] cap_cur_epoch,
    input  wire [              31:0] cap_dropped,
    input  wire [              31:0] cap_slips,
    input  wire                      ev_cap_overflow,
    input  wire                      ev_cap_slip,
    input  wire                      ev_cap_done,
    output wire [`BRQ_RING_MS_W-1:0] stamp_rd_idx,
    input  wire [  `BRQ_EPOCH_W+1:0] stamp_rd_data,

    // CODE LOAD
    output wire                   code_load_go,
    output wire [`BRQ_CODE_W-1:0] code_load_idx,
    output wire [`BRQ_AXI_AW-1:0] code_load_addr,
    input  wire                   code_busy,
    input  wire [            2:0] code_status,
    input  wire [ `BRQ_NCODE-1:0] code_loaded,
    input  wire                   ev_code_done,
    input  wire                   ev_code_refused,
    input  wire                   ev_code_error,

    // CONTEXT CONFIGURATION
    output wire [                `BRQ_NCTX-1:0] ctx_enable,
    output wire [                `BRQ_NCTX-1:0] ctx_drain,
    output wire [                `BRQ_NCTX-1:0] ctx_abort,
    output wire [  `BRQ_NCTX*`BRQ_WEIGHT_W-1:0] ctx_weight,
    output wire [    `BRQ_NCTX*`BRQ_CELL_W-1:0] ctx_region_first,
    output wire [`BRQ_NCTX*(`BRQ_CELL_W+1)-1:0] ctx_region_count,
    output wire [   `BRQ_NCTX*`BRQ_EPOCH_W-1:0] ctx_win_start,
    output wire [ `BRQ_NCTX*`BRQ_WIN_LEN_W-1:0] ctx_win_len,
    output wire [    `BRQ_NCTX*`BRQ_AXI_AW-1:0] dring_base,
    output wire [              `BRQ_NCTX*4-1:0] dring_log2,
    output wire [             `BRQ_NCTX*16-1:0] dring_head,
    output wire [    `BRQ_NCTX*`BRQ_AXI_AW-1:0] rring_base,
    output wire [              `BRQ_NCTX*4-1:0] rring_log2,
    output wire [             `BRQ_NCTX*16-1:0] rring_tail,

    // CONTEXT STATUS
    input wire [   `BRQ_NCTX-1:0] ctx_busy,
    input wire [   `BRQ_NCTX-1:0] ctx_error,
    input wire [   `BRQ_NCTX-1:0] ctx_aborting,
    input wire [ `BRQ_NCTX*4-1:0] ctx_jobs,
    input wire [`BRQ_NCTX*16-1:0] dring_tail,
    input wire [`BRQ_NCTX*16-1:0] rring_head,
    input wire [`BRQ_NCTX*17-1:0] err_info,
    input wire [   `BRQ_NCTX-1:0] ev_record,
    input wire [   `BRQ_NCTX-1:0] ev_ctx_error,

    output wire irq
);

    localparam NCTX = `BRQ_NCTX;
    localparam CTX_W = `BRQ_CTX_W;
    localparam CELL_W = `BRQ_CELL_W;
    localparam COUNT_W = `BRQ_CELL_W + 1;
    localparam WEIGHT_W = `BRQ_WEIGHT_W;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam WIN_LEN_W = `BRQ_WIN_LEN_W;
    localparam AXI_AW = `BRQ_AXI_AW;
    localparam DW = `BRQ_AXIL_DW;

    // IDENTITY
    localparam [DW-1:0] ID_VALUE = 32'h4252_5131;
    localparam [DW-1:0] BUILD_VALUE = (`BRQ_NCELL << 8) | ((`BRQ_NCTX - 1) << 4) | (CD_BUILD != 0 ? 1 : 0);

    // REGISTER CODES
    localparam REG_W = 5;
    localparam [REG_W-1:0] R_NONE = 5'd0;
    localparam [REG_W-1:0] R_ID = 5'd1;
    localparam [REG_W-1:0] R_BUILD = 5'd2;
    localparam [REG_W-1:0] R_IRQ_STATUS = 5'd3;
    localparam [REG_W-1:0] R_IRQ_ENABLE = 5'd4;
    localparam [REG_W-1:0] R_CAP_CTRL = 5'd5;
    localparam [REG_W-1:0] R_CAP_COUNT = 5'd6;
    localparam [REG_W-1:0] R_CAP_EPOCH = 5'd7;
    localparam [REG_W-1:0] R_CAP_STATUS = 5'd8;
    localparam [REG_W-1:0] R_CAP_DROPPED = 5'd9;
    localparam [REG_W-1:0] R_CAP_SLIPS = 5'd10;
    localparam [REG_W-1:0] R_CODE_CMD = 5'd11;
    localparam [REG_W-1:0] R_CODE_ADDR = 5'd12;
    localparam [REG_W-1:0] R_CODE_STATUS = 5'd13;
    localparam [REG_W-1:0] R_CODE_LOADED = 5'd14;
    localparam [REG_W-1:0] R_CTX_CTRL = 5'd15;
    localparam [REG_W-1:0] R_CTX_STATUS = 5'd16;
    localparam [REG_W-1:0] R_CTX_WEIGHT = 5'd17;
    localparam [REG_W-1:0] R_CTX_REGION = 5'd18;
    localparam [REG_W-1:0] R_CTX_WINDOW = 5'd19;
    localparam [REG_W-1:0] R_DRING_BASE = 5'd20;
    localparam [REG_W-1:0] R_DRING_LOG2 = 5'd21;
    localparam [REG_W-1:0] R_DRING_HEAD = 5'd22;
    localparam [REG_W-1:0] R_DRING_TAIL = 5'd23;
    localparam [REG_W-1:0] R_RRING_BASE = 5'd24;
    localparam [REG_W-1:0] R_RRING_LOG2 = 5'd25;
    localparam [REG_W-1:0] R_RRING_HEAD = 5'd26;
    localparam [REG_W-1:0] R_RRING_TAIL = 5'd27;
    localparam [REG_W-1:0] R_ERR_INFO = 5'd28;
    localparam [REG_W-1:0] R_STAMP = 5'd29;

    // INTERRUPT BITS
    localparam IRQ_RECORD = 0;
    localparam IRQ_ERROR = 8;
    localparam IRQ_CODE_DONE = 16;
    localparam IRQ_CODE_REFUSED = 17;
    localparam IRQ_CODE_ERROR = 18;
    localparam IRQ_CAP_OVERFLOW = 19;
    localparam IRQ_CAP_SLIP = 20;
    localparam IRQ_CAP_DONE = 21;
    localparam IRQ_DRAINED = 24;
    localparam [DW-1:0] IRQ_MASK = 32'hFF3F_FFFF;

    // FIELDS
    localparam CAP_START_BIT = 0;
    localparam CAP_STOP_BIT = 1;
    localparam CAP_MODE_BIT = 2;
    localparam CODE_GO_BIT = 31;
    localparam CTX_ENABLE_BIT = 0;
    localparam REGION_COUNT_LSB = 8;
    localparam WINDOW_LEN_LSB = 16;
    localparam RING_LOG2_W = 4;
    localparam CODE_ALIGN_W = 3;

    // FIELD LIMITS
    localparam [WEIGHT_W-1:0] WEIGHT_MAX = 6'd32;
    localparam [COUNT_W:0] REGION_MAX = 7'd`BRQ_NCELL;
    localparam [WIN_LEN_W-1:0] WIN_LEN_MAX = 8'd`BRQ_RING_MS;
    localparam [3:0] RING_LOG2_MAX = 4'd8;

    // READ STATES
    localparam [1:0] RD_IDLE = 2'd0;
    localparam [1:0] RD_LOCAL = 2'd1;
    localparam [1:0] RD_STAMP = 2'd2;
    localparam [1:0] RD_RESP = 2'd3;

    // Global offsets are [7:0] in page 0, context offsets are [5:0] in pages 1 and 2, and
    // stamps fill pages 4 and 5. Unaligned addresses are outside the map. Context c sits at
    // 0x100 + 0x40 c, so its index is address bits 9, 7 and 6.
    function [REG_W-1:0] reg_decode;
        input [`BRQ_AXIL_AW-1:0] addr;
        begin
            reg_decode = R_NONE;
            if (addr[1:0] == 2'd0) begin
                if (addr[11:8] == 4'h0) begin
                    case (addr[7:0])
                        8'h00:   reg_decode = R_ID;
                        8'h04:   reg_decode = R_BUILD;
                        8'h10:   reg_decode = R_IRQ_STATUS;
                        8'h14:   reg_decode = R_IRQ_ENABLE;
                        8'h20:   reg_decode = R_CAP_CTRL;
                        8'h24:   reg_decode = R_CAP_COUNT;
                        8'h28:   reg_decode = R_CAP_EPOCH;
                        8'h2C:   reg_decode = R_CAP_STATUS;
                        8'h30:   reg_decode = R_CAP_DROPPED;
                        8'h34:   reg_decode = R_CAP_SLIPS;
                        8'h40:   reg_decode = R_CODE_CMD;
                        8'h44:   reg_decode = R_CODE_ADDR;
                        8'h48:   reg_decode = R_CODE_STATUS;
                        8'h4C:   reg_decode = R_CODE_LOADED;
                        default: reg_decode = R_NONE;
                    endcase
                end else if (addr[11:8] == 4'h1 || addr[11:8] == 4'h2) begin
                    case (addr[5:0])
                        6'h00:   reg_decode = R_CTX_CTRL;
                        6'h04:   reg_decode = R_CTX_STATUS;
                        6'h08:   reg_decode = R_CTX_WEIGHT;
                        6'h0C:   reg_decode = R_CTX_REGION;
                        6'h10:   reg_decode = R_CTX_WINDOW;
                        6'h14:   reg_decode = R_DRING_BASE;
                        6'h18:   reg_decode = R_DRING_LOG2;
                        6'h1C:   reg_decode = R_DRING_HEAD;
                        6'h20:   reg_decode = R_DRING_TAIL;
                        6'h24:   reg_decode = R_RRING_BASE;
                        6'h28:   reg_decode = R_RRING_LOG2;
                        6'h2C:   reg_decode = R_RRING_HEAD;
                        6'h30:   reg_decode = R_RRING_TAIL;
                        6'h34:   reg_decode = R_ERR_INFO;
                        default: reg_decode = R_NONE;
                    endcase
                end else if (addr[11:9] == 3'b010) begin
                    reg_decode = R_STAMP;
                end
            end
        end
    endfunction

    // CONFIGURATION STATE
    wire [NCTX*COUNT_W-1:0] region_end;
    reg  [          DW-1:0] irq_status_reg;
    reg  [          DW-1:0] irq_enable_reg;
    reg                     irq_reg;
    reg  [        NCTX-1:0] drained_reg;
    reg                     cap_start_reg;
    reg                     cap_stop_reg;
    reg                     cap_mode_reg;
    reg  [            15:0] cap_count_reg;
    reg  [     EPOCH_W-1:0] cap_epoch_reg;
    reg                     cap_dropped_clr_reg;
    reg                     cap_slips_clr_reg;
    reg                     code_go_reg;
    reg  [ `BRQ_CODE_W-1:0] code_idx_reg;
    reg  [      AXI_AW-1:0] code_addr_reg;

    // WRITE CHANNEL STATE
    reg                     aw_full_reg;
    reg  [       REG_W-1:0] aw_code_reg;
    reg  [       CTX_W-1:0] aw_ctx_reg;
    reg                     w_full_reg;
    reg  [`BRQ_AXIL_DW-1:0] w_data_reg;
    reg                     bvalid_reg;
    reg  [             1:0] bresp_reg;

    // READ CHANNEL STATE
    reg  [             1:0] rd_state_reg;
    reg  [`BRQ_AXIL_AW-1:0] ar_addr_reg;
    reg  [`BRQ_AXIL_DW-1:0] rd_local_reg;
    reg                     rd_stamp_reg;
    reg                     rd_error_reg;
    reg  [`BRQ_AXIL_DW-1:0] rdata_reg;
    reg  [             1:0] rresp_reg;

    // AXI4-LITE HANDSHAKES
    // Readies and valids are gated by rst_n so that nothing is offered in the cycle in which reset is
    // first sampled.
    wire                    aw_take = s_axil_awvalid && s_axil_awready;
    wire                    w_take = s_axil_wvalid && s_axil_wready;
    wire                    b_done = s_axil_bvalid && s_axil_bready;
    wire                    ar_take = s_axil_arvalid && s_axil_arready;
    wire                    r_done = s_axil_rvalid && s_axil_rready;

    assign s_axil_awready = rst_n && !aw_full_reg;
    assign s_axil_wready  = rst_n && !w_full_reg;
    assign s_axil_bvalid  = rst_n && bvalid_reg;
    assign s_axil_bresp   = bresp_reg;
    assign s_axil_arready = rst_n && rd_state_reg == RD_IDLE;
    assign s_axil_rvalid  = rst_n && rd_state_reg == RD_RESP;
    assign s_axil_rdata   = rdata_reg;
    assign s_axil_rresp   = rresp_reg;

    // WRITE DECODE
    wire wr_exec = aw_full_reg && w_full_reg && !bvalid_reg;
    wire [REG_W-1:0] wr_code = aw_code_reg;
    wire [CTX_W-1:0] wr_ctx = aw_ctx_reg;
    wire [`BRQ_AXIL_DW-1:0] wr_data = w_data_reg;
    wire wr_ctx_idle = !ctx_enable[wr_ctx] && !ctx_busy[wr_ctx];

    wire [CELL_W-1:0] wr_first = wr_data[CELL_W-1:0];
    wire [COUNT_W-1:0] wr_count = wr_data[REGION_COUNT_LSB+:COUNT_W];
    wire [COUNT_W:0] wr_end = {2'd0, wr_first} + {1'b0, wr_count};
    wire [WEIGHT_W-1:0] wr_weight = wr_data[WEIGHT_W-1:0];

    // REGION OVERLAP
    // Two regions overlap when each starts before the other ends and neither is empty. An empty
    // region that lies inside another passes the two compares, so the counts are tested too.
    wire [CELL_W-1:0] own_first = ctx_region_first[wr_ctx*CELL_W+:CELL_W];
    wire [COUNT_W-1:0] own_end = region_end[wr_ctx*COUNT_W+:COUNT_W];
    wire own_empty = ctx_region_count[wr_ctx*COUNT_W+:COUNT_W] == 0;
    wire [NCTX-1:0] overlap;

    // WRITE CHECKS
    // Each strobe below takes the check of its own register, so that no strobe waits for the
    // select among all the checks, which only the response needs.
    wire refuse_code_cmd = wr_data[CODE_GO_BIT] && (code_busy || code_go_reg);
    wire refuse_ctx_ctrl = wr_data[CTX_ENABLE_BIT] && !ctx_enable[wr_ctx] && |overlap;
    wire refuse_weight = !wr_ctx_idle || wr_weight == 0 || wr_weight > WEIGHT_MAX;
    wire refuse_region = !wr_ctx_idle || wr_end > REGION_MAX;
    wire refuse_window = !wr_ctx_idle || wr_data[WINDOW_LEN_LSB+:WIN_LEN_W] > WIN_LEN_MAX;
    wire refuse_ring_log2 = !wr_ctx_idle || wr_data[RING_LOG2_W-1:0] > RING_LOG2_MAX;
    reg wr_refuse;

    always @(*) begin
        case (wr_code)
            R_NONE: wr_refuse = 1'b1;
            R_CODE_CMD: wr_refuse = refuse_code_cmd;
            R_CTX_CTRL: wr_refuse = refuse_ctx_ctrl;
            R_CTX_WEIGHT: wr_refuse = refuse_weight;
            R_CTX_REGION: wr_refuse = refuse_region;
            R_CTX_WINDOW: wr_refuse = refuse_window;
            R_DRING_BASE: wr_refuse = !wr_ctx_idle;
            R_DRING_LOG2: wr_refuse = refuse_ring_log2;
            R_RRING_BASE: wr_refuse = !wr_ctx_idle;
            R_RRING_LOG2: wr_refuse = refuse_ring_log2;
            default: wr_refuse = 1'b0;
        endcase
    end

    // WRITE STROBES
    wire wr_cap_count = wr_exec && wr_code == R_CAP_COUNT;
    wire wr_cap_ctrl = wr_exec && wr_code == R_CAP_CTRL;
    wire wr_cap_dropped = wr_exec && wr_code == R_CAP_DROPPED;
    wire wr_cap_epoch = wr_exec && wr_code == R_CAP_EPOCH;
    wire wr_cap_slips = wr_exec && wr_code == R_CAP_SLIPS;
    wire wr_code_addr = wr_exec && wr_code == R_CODE_ADDR;
    wire wr_code_cmd = wr_exec && wr_code == R_CODE_CMD && !refuse_code_cmd;
    wire wr_irq_enable = wr_exec && wr_code == R_IRQ_ENABLE;
    wire wr_irq_status = wr_exec && wr_code == R_IRQ_STATUS;

    // WRITE CHANNEL
    always @(posedge clk) begin
        if (!rst_n) begin
            aw_full_reg <= 1'b0;
            w_full_reg  <= 1'b0;
            bvalid_reg  <= 1'b0;
            bresp_reg   <= `BRQ_AXI_RESP_OKAY;
        end else begin
            if (aw_take) begin
                aw_full_reg <= 1'b1;
            end else if (wr_exec) begin
                aw_full_reg <= 1'b0;
            end
            if (w_take) begin
                w_full_reg <= 1'b1;
            end else if (wr_exec) begin
                w_full_reg <= 1'b0;
            end
            if (wr_exec) begin
                bvalid_reg <= 1'b1;
                bresp_reg  <= wr_refuse ? `BRQ_AXI_RESP_SLVERR : `BRQ_AXI_RESP_OKAY;
            end else if (b_done) begin
                bvalid_reg <= 1'b0;
            end
        end
    end

    always @(posedge clk) begin
        if (aw_take) begin
            aw_code_reg <= reg_decode(s_axil_awaddr);
            aw_ctx_reg  <= {s_axil_awaddr[9], s_axil_awaddr[7:6]};
        end
        if (w_take) begin
            w_data_reg <= s_axil_wdata;
        end
    end

    // GLOBAL REGISTERS
    always @(posedge clk) begin
        if (!rst_n) begin
            irq_enable_reg <= {DW{1'b0}};
            cap_start_reg <= 1'b0;
            cap_stop_reg <= 1'b0;
            cap_mode_reg <= 1'b0;
            cap_count_reg <= 16'd0;
            cap_epoch_reg <= {EPOCH_W{1'b0}};
            cap_dropped_clr_reg <= 1'b0;
            cap_slips_clr_reg <= 1'b0;
            code_go_reg <= 1'b0;
            code_idx_reg <= {`BRQ_CODE_W{1'b0}};
            code_addr_reg <= {AXI_AW{1'b0}};
        end else begin
            cap_start_reg <= wr_cap_ctrl && wr_data[CAP_START_BIT];
            cap_stop_reg <= wr_cap_ctrl && wr_data[CAP_STOP_BIT];
            cap_dropped_clr_reg <= wr_cap_dropped;
            cap_slips_clr_reg <= wr_cap_slips;
            code_go_reg <= wr_code_cmd && wr_data[CODE_GO_BIT];
            if (wr_irq_enable) begin
                irq_enable_reg <= wr_data & IRQ_MASK;
            end
            if (wr_cap_ctrl) begin
                cap_mode_reg <= wr_data[CAP_MODE_BIT];
            end
            if (wr_cap_count) begin
                cap_count_reg <= wr_data[15:0];
            end
            if (wr_cap_epoch) begin
                cap_epoch_reg <= wr_data[EPOCH_W-1:0];
            end
            if (wr_code_cmd) begin
                code_idx_reg <= wr_data[`BRQ_CODE_W-1:0];
            end
            if (wr_code_addr) begin
                code_addr_reg <= {wr_data[AXI_AW-1:CODE_ALIGN_W], {CODE_ALIGN_W{1'b0}}};
            end
        end
    end

    // CONTEXT REGISTERS
    wire wr_ctx_ctrl = wr_exec && wr_code == R_CTX_CTRL && !refuse_ctx_ctrl;
    wire wr_ctx_weight = wr_exec && wr_code == R_CTX_WEIGHT && !refuse_weight;
    wire wr_ctx_region = wr_exec && wr_code == R_CTX_REGION && !refuse_region;
    wire wr_ctx_window = wr_exec && wr_code == R_CTX_WINDOW && !refuse_window;
    wire wr_dring_base = wr_exec && wr_code == R_DRING_BASE && wr_ctx_idle;
    wire wr_dring_log2 = wr_exec && wr_code == R_DRING_LOG2 && !refuse_ring_log2;
    wire wr_dring_head = wr_exec && wr_code == R_DRING_HEAD;
    wire wr_rring_base = wr_exec && wr_code == R_RRING_BASE && wr_ctx_idle;
    wire wr_rring_log2 = wr_exec && wr_code == R_RRING_LOG2 && !refuse_ring_log2;
    wire wr_rring_tail = wr_exec && wr_code == R_RRING_TAIL;

    genvar c;
    generate
        for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
            localparam [CTX_W-1:0] CTX_ID = c;

            brq_regs_ctx u_ctx (
                .clk             (clk),
                .rst_n           (rst_n),
                .select          (wr_ctx == CTX_ID),
                .wr_ctrl         (wr_ctx_ctrl),
                .wr_weight       (wr_ctx_weight),
                .wr_region       (wr_ctx_region),
                .wr_window       (wr_ctx_window),
                .wr_dring_base   (wr_dring_base),
                .wr_dring_log2   (wr_dring_log2),
                .wr_dring_head   (wr_dring_head),
                .wr_rring_base   (wr_rring_base),
                .wr_rring_log2   (wr_rring_log2),
                .wr_rring_tail   (wr_rring_tail),
                .wr_data         (wr_data),
                .wr_region_end   (wr_end[COUNT_W-1:0]),
                .ctx_enable      (ctx_enable[c]),
                .ctx_drain       (ctx_drain[c]),
                .ctx_abort       (ctx_abort[c]),
                .ctx_weight      (ctx_weight[c*WEIGHT_W+:WEIGHT_W]),
                .ctx_region_first(ctx_region_first[c*CELL_W+:CELL_W]),
                .ctx_region_count(ctx_region_count[c*COUNT_W+:COUNT_W]),
                .ctx_region_end  (region_end[c*COUNT_W+:COUNT_W]),
                .ctx_win_start   (ctx_win_start[c*EPOCH_W+:EPOCH_W]),
                .ctx_win_len     (ctx_win_len[c*WIN_LEN_W+:WIN_LEN_W]),
                .dring_base      (dring_base[c*AXI_AW+:AXI_AW]),
                .dring_log2      (dring_log2[c*4+:4]),
                .dring_head      (dring_head[c*16+:16]),
                .rring_base      (rring_base[c*AXI_AW+:AXI_AW]),
                .rring_log2      (rring_log2[c*4+:4]),
                .rring_tail      (rring_tail[c*16+:16])
            );

            assign overlap[c] = (ctx_enable[c] || ctx_busy[c]) && wr_ctx != CTX_ID && !own_empty &&
                ctx_region_count[c*COUNT_W+:COUNT_W] != 0 &&
                {1'b0, own_first} < region_end[c*COUNT_W+:COUNT_W] &&
                {1'b0, ctx_region_first[c*CELL_W+:CELL_W]} < own_end;
        end
    endgenerate

    // INTERRUPT STATUS
    // A hardware set wins over a W1C write of the same bit in the same cycle.
    wire [NCTX-1:0] drained_now = ctx_drain & ~ctx_busy;
    wire [  DW-1:0] irq_set;
    wire [  DW-1:0] irq_clear = wr_irq_status ? wr_data & IRQ_MASK : {DW{1'b0}};
    wire [  DW-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
    wire [  DW-1:0] irq_enable_next = wr_irq_enable ? wr_data & IRQ_MASK : irq_enable_reg;

    assign irq_set[IRQ_RECORD+:NCTX] = ev_record;
    assign irq_set[IRQ_ERROR+:NCTX] = ev_ctx_error;
    assign irq_set[IRQ_CODE_DONE] = ev_code_done;
    assign irq_set[IRQ_CODE_REFUSED] = ev_code_refused;
    assign irq_set[IRQ_CODE_ERROR] = ev_code_error;
    assign irq_set[IRQ_CAP_OVERFLOW] = ev_cap_overflow;
    assign irq_set[IRQ_CAP_SLIP] = ev_cap_slip;
    assign irq_set[IRQ_CAP_DONE] = ev_cap_done;
    assign irq_set[IRQ_CAP_DONE+1+:2] = 2'd0;
    assign irq_set[IRQ_DRAINED+:NCTX] = drained_now & ~drained_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            irq_status_reg <= {DW{1'b0}};
            drained_reg <= {NCTX{1'b0}};
            irq_reg <= 1'b0;
        end else begin
            irq_status_reg <= irq_status_next;
            drained_reg <= drained_now;
            irq_reg <= |(irq_status_next & irq_enable_next);
        end
    end

    assign irq = rst_n && irq_reg;

    // READ DATA
    wire [REG_W-1:0] rd_code = reg_decode(ar_addr_reg);
    wire [CTX_W-1:0] rd_ctx = {ar_addr_reg[9], ar_addr_reg[7:6]};
    reg  [   DW-1:0] rd_value;

    always @(*) begin
        case (rd_code)
            R_ID: rd_value = ID_VALUE;
            R_BUILD: rd_value = BUILD_VALUE;
            R_IRQ_STATUS: rd_value = irq_status_reg;
            R_IRQ_ENABLE: rd_value = irq_enable_reg;
            R_CAP_CTRL: rd_value = {29'd0, cap_mode_reg, 2'd0};
            R_CAP_COUNT: rd_value = {16'd0, cap_count_reg};
            R_CAP_EPOCH: rd_value = {16'd0, cap_epoch_reg};
            R_CAP_STATUS: rd_value = {cap_cur_epoch, 13'd0, cap_aligned, cap_overflow, cap_running};
            R_CAP_DROPPED: rd_value = cap_dropped;
            R_CAP_SLIPS: rd_value = cap_slips;
            R_CODE_CMD: rd_value = {27'd0, code_idx_reg};
            R_CODE_ADDR: rd_value = code_addr_reg;
            R_CODE_STATUS: rd_value = {28'd0, code_status, code_busy};
            R_CODE_LOADED: rd_value = code_loaded;
            R_CTX_CTRL: rd_value = {29'd0, ctx_drain[rd_ctx], 1'b0, ctx_enable[rd_ctx]};
            R_CTX_STATUS:
            rd_value = {
                24'd0,
                ctx_jobs[rd_ctx*4+:4],
                ctx_aborting[rd_ctx],
                drained_now[rd_ctx],
                ctx_error[rd_ctx],
                ctx_busy[rd_ctx]
            };
            R_CTX_WEIGHT: rd_value = {26'd0, ctx_weight[rd_ctx*WEIGHT_W+:WEIGHT_W]};
            R_CTX_REGION:
            rd_value = {
                18'd0,
                ctx_region_count[rd_ctx*COUNT_W+:COUNT_W],
                3'd0,
                ctx_region_first[rd_ctx*CELL_W+:CELL_W]
            };
            R_CTX_WINDOW:
            rd_value = {
                8'd0,
                ctx_win_len[rd_ctx*WIN_LEN_W+:WIN_LEN_W],
                ctx_win_start[rd_ctx*EPOCH_W+:EPOCH_W]
            };
            R_DRING_BASE: rd_value = dring_base[rd_ctx*AXI_AW+:AXI_AW];
            R_DRING_LOG2: rd_value = {28'd0, dring_log2[rd_ctx*4+:4]};
            R_DRING_HEAD: rd_value = {16'd0, dring_head[rd_ctx*16+:16]};
            R_DRING_TAIL: rd_value = {16'd0, dring_tail[rd_ctx*16+:16]};
            R_RRING_BASE: rd_value = rring_base[rd_ctx*AXI_AW+:AXI_AW];
            R_RRING_LOG2: rd_value = {28'd0, rring_log2[rd_ctx*4+:4]};
            R_RRING_HEAD: rd_value = {16'd0, rring_head[rd_ctx*16+:16]};
            R_RRING_TAIL: rd_value = {16'd0, rring_tail[rd_ctx*16+:16]};
            R_ERR_INFO: rd_value = {15'd0, err_info[rd_ctx*17+:17]};
            default: rd_value = {DW{1'b0}};
        endcase
    end

    // READ CHANNEL
    // A stamp address is held on stamp_rd_idx from the cycle after AR, and its data is taken one
    // cycle later.
    always @(posedge clk) begin
        if (!rst_n) begin
            rd_state_reg <= RD_IDLE;
        end else begin
            case (rd_state_reg)
                RD_IDLE: begin
                    if (ar_take) begin
                        rd_state_reg <= RD_LOCAL;
                    end
                end
                RD_LOCAL: rd_state_reg <= RD_STAMP;
                RD_STAMP: rd_state_reg <= RD_RESP;
                default: begin
                    if (r_done) begin
                        rd_state_reg <= RD_IDLE;
                    end
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ar_addr_reg <= {`BRQ_AXIL_AW{1'b0}};
            rresp_reg   <= `BRQ_AXI_RESP_OKAY;
        end else begin
            if (ar_take) begin
                ar_addr_reg <= s_axil_araddr;
            end
            if (rd_state_reg == RD_STAMP) begin
                rresp_reg <= rd_error_reg ? `BRQ_AXI_RESP_SLVERR : `BRQ_AXI_RESP_OKAY;
            end
        end
    end

    always @(posedge clk) begin
        if (rd_state_reg == RD_LOCAL) begin
            rd_local_reg <= rd_value;
            rd_stamp_reg <= rd_code == R_STAMP;
            rd_error_reg <= rd_code == R_NONE;
        end
        if (rd_state_reg == RD_STAMP) begin
            rdata_reg <= rd_stamp_reg ? {14'd0, stamp_rd_data} : rd_local_reg;
        end
    end

    assign stamp_rd_idx = ar_addr_reg[2+:`BRQ_RING_MS_W];

    // OUTPUTS
    assign cap_start = cap_start_reg;
    assign cap_stop = cap_stop_reg;
    assign cap_mode = cap_mode_reg;
    assign cap_count = cap_count_reg;
    assign cap_epoch = cap_epoch_reg;
    assign cap_dropped_clr = cap_dropped_clr_reg;
    assign cap_slips_clr = cap_slips_clr_reg;
    assign code_load_go = code_go_reg;
    assign code_load_idx = code_idx_reg;
    assign code_load_addr = code_addr_reg;

    // Protection bits and strobes carry no meaning here, because every write is a full-word write.
    wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_wstrb};

endmodule

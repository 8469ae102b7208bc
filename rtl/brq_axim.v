// AXI4 master shared by three read clients and one write client
`include "brq_defs.vh"

module brq_axim (
    input wire clk,
    input wire rst_n,

    // READ CLIENT 0
    input  wire                   rd0_req_valid,
    output wire                   rd0_req_ready,
    input  wire [`BRQ_AXI_AW-1:0] rd0_req_addr,
    input  wire [            3:0] rd0_req_len,
    output wire                   rd0_valid,
    input  wire                   rd0_ready,
    output wire [`BRQ_AXI_DW-1:0] rd0_data,
    output wire                   rd0_last,
    output wire                   rd0_err,

    // READ CLIENT 1
    input  wire                   rd1_req_valid,
    output wire                   rd1_req_ready,
    input  wire [`BRQ_AXI_AW-1:0] rd1_req_addr,
    input  wire [            3:0] rd1_req_len,
    output wire                   rd1_valid,
    input  wire                   rd1_ready,
    output wire [`BRQ_AXI_DW-1:0] rd1_data,
    output wire                   rd1_last,
    output wire                   rd1_err,

    // READ CLIENT 2
    input  wire                   rd2_req_valid,
    output wire                   rd2_req_ready,
    input  wire [`BRQ_AXI_AW-1:0] rd2_req_addr,
    input  wire [            3:0] rd2_req_len,
    output wire                   rd2_valid,
    input  wire                   rd2_ready,
    output wire [`BRQ_AXI_DW-1:0] rd2_data,
    output wire                   rd2_last,
    output wire                   rd2_err,

    // WRITE CLIENT
    input  wire                   wr_req_valid,
    output wire                   wr_req_ready,
    input  wire [`BRQ_AXI_AW-1:0] wr_req_addr,
    input  wire [            3:0] wr_req_len,
    input  wire                   wr_data_valid,
    output wire                   wr_data_ready,
    input  wire [`BRQ_AXI_DW-1:0] wr_data,
    input  wire                   wr_data_last,
    output wire                   wr_done_valid,
    output wire                   wr_done_err,

    // MEMORY MASTER
    output wire                     m_axi_awid,
    output wire [  `BRQ_AXI_AW-1:0] m_axi_awaddr,
    output wire [`BRQ_AXI_LENW-1:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [  `BRQ_AXI_DW-1:0] m_axi_wdata,
    output wire [`BRQ_AXI_DW/8-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire                     m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire                     m_axi_arid,
    output wire [  `BRQ_AXI_AW-1:0] m_axi_araddr,
    output wire [`BRQ_AXI_LENW-1:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire                     m_axi_rid,
    input  wire [  `BRQ_AXI_DW-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready
);

    localparam AW = `BRQ_AXI_AW;
    localparam DW = `BRQ_AXI_DW;
    localparam NREAD = 3;
    localparam LEN_W = 4;
    localparam STRB_W = DW / 8;
    localparam ALIGN_W = $clog2(STRB_W);
    localparam OUTSTANDING = 4;  // bursts per direction
    localparam COUNT_W = 3;
    localparam PTR_W = 2;
    localparam [COUNT_W-1:0] FULL = OUTSTANDING;
    localparam [2:0] BEAT_SIZE = ALIGN_W[2:0];
    localparam [STRB_W-1:0] STROBES = {STRB_W{1'b1}};

    // READ REQUESTS
    wire [        NREAD-1:0] rd_req_valid = {rd2_req_valid, rd1_req_valid, rd0_req_valid};

    reg  [              1:0] rd_first_reg;
    reg                      arvalid_reg;
    reg  [           AW-1:0] araddr_reg;
    reg  [        LEN_W-1:0] arlen_reg;

    // A burst is owed to its client from its grant until its last beat leaves the slice.
    reg  [      COUNT_W-1:0] rd_owed_reg;
    reg  [      COUNT_W-1:0] rd_open_reg;  // address taken, last beat not yet received
    reg  [2*OUTSTANDING-1:0] rd_owner_reg;
    reg  [        PTR_W-1:0] rd_push_reg;
    reg  [        PTR_W-1:0] rd_pop_reg;

    // ROUND ROBIN
    // rd_first_reg is the client that is looked at first, and it moves past every grant. When no
    // other client asks, the index falls to the last one looked at, which then must be asking.
    reg  [              1:0] rd_grant_index;
    wire                     rd_start = !arvalid_reg && rd_owed_reg != FULL && |rd_req_valid;

    always @(*) begin
        case (rd_first_reg)
            2'd1: begin
                if (rd_req_valid[1]) begin
                    rd_grant_index = 2'd1;
                end else if (rd_req_valid[2]) begin
                    rd_grant_index = 2'd2;
                end else begin
                    rd_grant_index = 2'd0;
                end
            end
            2'd2: begin
                if (rd_req_valid[2]) begin
                    rd_grant_index = 2'd2;
                end else if (rd_req_valid[0]) begin
                    rd_grant_index = 2'd0;
                end else begin
                    rd_grant_index = 2'd1;
                end
            end
            default: begin
                if (rd_req_valid[0]) begin
                    rd_grant_index = 2'd0;
                end else if (rd_req_valid[1]) begin
                    rd_grant_index = 2'd1;
                end else begin
                    rd_grant_index = 2'd2;
                end
            end
        endcase
    end

    assign rd0_req_ready = rd_start && rd_grant_index == 2'd0;
    assign rd1_req_ready = rd_start && rd_grant_index == 2'd1;
    assign rd2_req_ready = rd_start && rd_grant_index == 2'd2;

    // CLIENT SELECT
    reg  [   AW-1:0] rd_grant_addr;
    reg  [LEN_W-1:0] rd_grant_len;
    reg              rd_owner_ready;
    wire [      1:0] rd_owner = rd_owner_reg[2*rd_pop_reg+:2];

    always @(*) begin
        case (rd_grant_index)
            2'd1: begin
                rd_grant_addr = rd1_req_addr;
                rd_grant_len  = rd1_req_len;
            end
            2'd2: begin
                rd_grant_addr = rd2_req_addr;
                rd_grant_len  = rd2_req_len;
            end
            default: begin
                rd_grant_addr = rd0_req_addr;
                rd_grant_len  = rd0_req_len;
            end
        endcase
        case (rd_owner)
            2'd1: rd_owner_ready = rd1_ready;
            2'd2: rd_owner_ready = rd2_ready;
            default: rd_owner_ready = rd0_ready;
        endcase
    end

    // READ DATA SLICE
    // Beats that arrive with no address taken belong to a burst abandoned at reset and are
    // dropped. No burst is owed then, so the slice is empty and they are still accepted.
    wire          rd_slice_ready;
    wire          rd_out_valid;
    wire [DW+1:0] rd_out;
    wire          rd_out_last = rd_out[DW+1];
    wire          rd_out_err = rd_out[DW];
    wire          rd_out_take = rd_out_valid && rd_owner_ready;
    wire          rd_in_valid = m_axi_rvalid && rd_open_reg != {COUNT_W{1'b0}};
    wire          rd_in_last = rd_in_valid && rd_slice_ready && m_axi_rlast;
    wire          ar_take = m_axi_arvalid && m_axi_arready;
    wire          rd_done = rd_out_take && rd_out_last;

    brq_axim_slice #(
        .WIDTH(DW + 2)
    ) u_rd_slice (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(rd_in_valid),
        .s_ready(rd_slice_ready),
        .s_data ({m_axi_rlast, m_axi_rresp != `BRQ_AXI_RESP_OKAY, m_axi_rdata}),
        .m_valid(rd_out_valid),
        .m_ready(rd_owner_ready),
        .m_data (rd_out)
    );

    // READ BURSTS
    always @(posedge clk) begin
        if (!rst_n) begin
            rd_first_reg <= 2'd0;
            arvalid_reg  <= 1'b0;
            araddr_reg   <= {AW{1'b0}};
            arlen_reg    <= {LEN_W{1'b0}};
            rd_owed_reg  <= {COUNT_W{1'b0}};
            rd_open_reg  <= {COUNT_W{1'b0}};
            rd_owner_reg <= {2 * OUTSTANDING{1'b0}};
            rd_push_reg  <= {PTR_W{1'b0}};
            rd_pop_reg   <= {PTR_W{1'b0}};
        end else begin
            if (rd_start) begin
                rd_first_reg <= rd_grant_index == 2'd2 ? 2'd0 : rd_grant_index + 2'd1;
                arvalid_reg <= 1'b1;
                araddr_reg <= {rd_grant_addr[AW-1:ALIGN_W], {ALIGN_W{1'b0}}};
                arlen_reg <= rd_grant_len;
                rd_owner_reg[2*rd_push_reg+:2] <= rd_grant_index;
                rd_push_reg <= rd_push_reg + 1'b1;
            end else if (ar_take) begin
                arvalid_reg <= 1'b0;
            end

            if (rd_start && !rd_done) begin
                rd_owed_reg <= rd_owed_reg + 1'b1;
            end else if (rd_done && !rd_start) begin
                rd_owed_reg <= rd_owed_reg - 1'b1;
            end
            if (rd_done) begin
                rd_pop_reg <= rd_pop_reg + 1'b1;
            end

            if (ar_take && !rd_in_last) begin
                rd_open_reg <= rd_open_reg + 1'b1;
            end else if (rd_in_last && !ar_take) begin
                rd_open_reg <= rd_open_reg - 1'b1;
            end
        end
    end

    assign rd0_valid = rd_out_valid && rd_owner == 2'd0;
    assign rd1_valid = rd_out_valid && rd_owner == 2'd1;
    assign rd2_valid = rd_out_valid && rd_owner == 2'd2;
    assign rd0_data  = rd_out[DW-1:0];
    assign rd1_data  = rd_out[DW-1:0];
    assign rd2_data  = rd_out[DW-1:0];
    assign rd0_last  = rd_out_last;
    assign rd1_last  = rd_out_last;
    assign rd2_last  = rd_out_last;
    assign rd0_err   = rd_out_err;
    assign rd1_err   = rd_out_err;
    assign rd2_err   = rd_out_err;

    // WRITE REQUESTS
    // Each accepted request queues its length for the data beats, which follow in request
    // order. The last beat is marked from that length, so a client cannot end a burst early.
    reg                          awvalid_reg;
    reg  [               AW-1:0] awaddr_reg;
    reg  [            LEN_W-1:0] awlen_reg;
    reg  [          COUNT_W-1:0] wr_owed_reg;  // accepted, response not yet received
    reg  [          COUNT_W-1:0] wr_open_reg;  // address taken, response not yet received
    reg  [          COUNT_W-1:0] wr_bursts_reg;  // accepted, last beat not yet taken
    reg  [LEN_W*OUTSTANDING-1:0] wr_len_reg;
    reg  [            PTR_W-1:0] wr_push_reg;
    reg  [            PTR_W-1:0] wr_pop_reg;
    reg  [            LEN_W-1:0] wr_beat_reg;
    reg                          wr_done_reg;
    reg                          wr_err_reg;

    wire                         wr_slice_ready;
    wire                         w_out_valid;
    wire [                 DW:0] w_out;
    wire [            LEN_W-1:0] wr_head_len = wr_len_reg[LEN_W*wr_pop_reg+:LEN_W];
    wire                         wr_head_last = wr_beat_reg == wr_head_len;
    wire                         wr_start = wr_req_valid && !awvalid_reg && wr_owed_reg != FULL;
    wire                         wr_beat_open = wr_bursts_reg != {COUNT_W{1'b0}};
    wire                         wr_beat_take = wr_data_valid && wr_beat_open && wr_slice_ready;
    wire                         wr_burst_end = wr_beat_take && wr_head_last;
    wire                         wr_resp = m_axi_bvalid && wr_open_reg != {COUNT_W{1'b0}};
    wire                         aw_take = m_axi_awvalid && m_axi_awready;

    // WRITE BURSTS
    always @(posedge clk) begin
        if (!rst_n) begin
            awvalid_reg   <= 1'b0;
            awaddr_reg    <= {AW{1'b0}};
            awlen_reg     <= {LEN_W{1'b0}};
            wr_owed_reg   <= {COUNT_W{1'b0}};
            wr_open_reg   <= {COUNT_W{1'b0}};
            wr_bursts_reg <= {COUNT_W{1'b0}};
            wr_len_reg    <= {LEN_W * OUTSTANDING{1'b0}};
            wr_push_reg   <= {PTR_W{1'b0}};
            wr_pop_reg    <= {PTR_W{1'b0}};
            wr_beat_reg   <= {LEN_W{1'b0}};
            wr_done_reg   <= 1'b0;
            wr_err_reg    <= 1'b0;
        end else begin
            wr_done_reg <= wr_resp;
            if (wr_resp) begin
                wr_err_reg <= m_axi_bresp != `BRQ_AXI_RESP_OKAY;
            end

            if (wr_start) begin
                awvalid_reg <= 1'b1;
                awaddr_reg <= {wr_req_addr[AW-1:ALIGN_W], {ALIGN_W{1'b0}}};
                awlen_reg <= wr_req_len;
                wr_len_reg[LEN_W*wr_push_reg+:LEN_W] <= wr_req_len;
                wr_push_reg <= wr_push_reg + 1'b1;
            end else if (aw_take) begin
                awvalid_reg <= 1'b0;
            end

            if (wr_start && !wr_resp) begin
                wr_owed_reg <= wr_owed_reg + 1'b1;
            end else if (wr_resp && !wr_start) begin
                wr_owed_reg <= wr_owed_reg - 1'b1;
            end

            if (aw_take && !wr_resp) begin
                wr_open_reg <= wr_open_reg + 1'b1;
            end else if (wr_resp && !aw_take) begin
                wr_open_reg <= wr_open_reg - 1'b1;
            end

            if (wr_start && !wr_burst_end) begin
                wr_bursts_reg <= wr_bursts_reg + 1'b1;
            end else if (wr_burst_end && !wr_start) begin
                wr_bursts_reg <= wr_bursts_reg - 1'b1;
            end
            if (wr_burst_end) begin
                wr_beat_reg <= {LEN_W{1'b0}};
                wr_pop_reg  <= wr_pop_reg + 1'b1;
            end else if (wr_beat_take) begin
                wr_beat_reg <= wr_beat_reg + 1'b1;
            end
        end
    end

    brq_axim_slice #(
        .WIDTH(DW + 1)
    ) u_wr_slice (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(wr_data_valid && wr_beat_open),
        .s_ready(wr_slice_ready),
        .s_data ({wr_head_last, wr_data}),
        .m_valid(w_out_valid),
        .m_ready(m_axi_wready),
        .m_data (w_out)
    );

    assign wr_req_ready  = !awvalid_reg && wr_owed_reg != FULL;
    assign wr_data_ready = wr_beat_open && wr_slice_ready;
    assign wr_done_valid = wr_done_reg;
    assign wr_done_err   = wr_err_reg;

    // MEMORY MASTER
    // Valids are held low and response readies high while rst_n is low, so that responses still
    // owed by the interconnect are drained.
    assign m_axi_awid    = 1'b0;
    assign m_axi_awaddr  = awaddr_reg;
    assign m_axi_awlen   = {{`BRQ_AXI_LENW - LEN_W{1'b0}}, awlen_reg};
    assign m_axi_awsize  = BEAT_SIZE;
    assign m_axi_awburst = `BRQ_AXI_BURST_INCR;
    assign m_axi_awvalid = rst_n && awvalid_reg;
    assign m_axi_wdata   = w_out[DW-1:0];
    assign m_axi_wstrb   = STROBES;
    // The slice's data has no reset, so last is held low while no beat is offered
    assign m_axi_wlast   = rst_n && w_out_valid && w_out[DW];
    assign m_axi_wvalid  = rst_n && w_out_valid;
    assign m_axi_bready  = 1'b1;
    assign m_axi_arid    = 1'b0;
    assign m_axi_araddr  = araddr_reg;
    assign m_axi_arlen   = {{`BRQ_AXI_LENW - LEN_W{1'b0}}, arlen_reg};
    assign m_axi_arsize  = BEAT_SIZE;
    assign m_axi_arburst = `BRQ_AXI_BURST_INCR;
    assign m_axi_arvalid = rst_n && arvalid_reg;
    assign m_axi_rready  = !rst_n || rd_slice_ready;

    // The client's last flag is checked against the length by the bound checker, the single ID
    // carries nothing, and the low address bits are dropped because every burst is 8-byte aligned.
    wire unused_inputs = ^{wr_data_last, m_axi_bid, m_axi_rid, wr_req_addr[ALIGN_W-1:0], rd_grant_addr[ALIGN_W-1:0]};

endmodule

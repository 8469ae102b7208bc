// Protocol checks on the AXI master and its clients
module brq_axim_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 2:0] rd_req_valid,
    input logic [ 2:0] rd_req_ready,
    input logic [95:0] rd_req_addr,
    input logic [11:0] rd_req_len,
    input logic [ 2:0] rd_valid,
    input logic [ 2:0] rd_ready,
    input logic [ 2:0] rd_last,
    input logic [63:0] rd_data,
    input logic        rd_err,
    input logic        wr_req_valid,
    input logic        wr_req_ready,
    input logic [31:0] wr_req_addr,
    input logic [ 3:0] wr_req_len,
    input logic        wr_data_valid,
    input logic        wr_data_ready,
    input logic        wr_data_last,
    input logic        wr_done_valid,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready
);

    int reads_open;
    int writes_open;
    int w_beats;
    int client_beats;
    logic [3:0] client_len;
    logic [1:0] rd_owner;
    int rd_beats;
    logic [3:0] rd_len;

    // An edge at time zero samples nets before their continuous assignments have run, so the
    // reset check starts at the second edge.
    logic started = 1'b0;

    always_ff @(posedge clk) begin
        started <= 1'b1;
    end

    wire ar_take = m_axi_arvalid && m_axi_arready;
    wire r_take = m_axi_rvalid && m_axi_rready;
    wire w_take = m_axi_wvalid && m_axi_wready;

    // BOOKKEEPING
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            reads_open <= 0;
            writes_open <= 0;
            w_beats <= 0;
            client_beats <= 0;
            rd_beats <= 0;
        end else begin
            // Beats of a burst abandoned at reset arrive with no read open and are dropped.
            reads_open <= reads_open + int'(ar_take) - int'(r_take && m_axi_rlast && reads_open > 0);
            writes_open <= writes_open + int'(wr_req_valid && wr_req_ready) - int'(wr_done_valid);
            if (w_take) begin
                w_beats <= m_axi_wlast ? 0 : w_beats + 1;
            end
            if (wr_req_valid && wr_req_ready) begin
                client_len <= wr_req_len;
            end
            if (wr_data_valid && wr_data_ready) begin
                client_beats <= wr_data_last ? 0 : client_beats + 1;
            end
            for (int c = 0; c < 3; c++) begin
                if (rd_req_valid[c] && rd_req_ready[c]) begin
                    rd_owner <= 2'(c);
                    rd_len <= rd_req_len[4*c+:4];
                    rd_beats <= 0;
                end
                if (rd_valid[c] && rd_ready[c]) begin
                    rd_beats <= rd_beats + 1;
                end
            end
        end
    end

    // BUS CHANNELS
    a_ar_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable({m_axi_araddr, m_axi_arlen}));
    a_aw_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awaddr, m_axi_awlen}));
    a_w_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wlast}));
    a_ar_burst: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> m_axi_arlen < 8'd16 && m_axi_araddr[2:0] == 3'd0 &&
            {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen, 3'd0} < 13'h1000);
    a_aw_burst: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awaddr[2:0] == 3'd0 &&
            {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen, 3'd0} < 13'h1000);
    a_one_read: assert property (@(posedge clk) disable iff (!rst_n)
        m_axi_arvalid |-> reads_open == 0);
    a_one_write: assert property (@(posedge clk) disable iff (!rst_n)
        writes_open <= 1);
    a_wlast: assert property (@(posedge clk) disable iff (!rst_n)
        w_take |-> m_axi_wlast == (w_beats == int'(m_axi_awlen)));
    a_reset_quiet: assert property (@(posedge clk)
        started && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && m_axi_bready && m_axi_rready);

    // CLIENTS
    a_wr_client_last: assert property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid && wr_data_ready |-> wr_data_last == (client_beats == int'(client_len)));
    a_wr_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable({wr_req_addr, wr_req_len}));
    a_rd_one_grant: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(rd_req_ready & rd_req_valid));
    a_rd_owner: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(rd_valid) && (rd_valid == 3'd0 || rd_valid[rd_owner]));
    a_rd_last: assert property (@(posedge clk) disable iff (!rst_n)
        |(rd_valid & rd_ready) |-> rd_last[rd_owner] == (rd_beats == int'(rd_len)));

    for (genvar c = 0; c < 3; c++) begin : g_client
        a_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
            rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
                $stable({rd_req_addr[32*c+:32], rd_req_len[4*c+:4]}));
        a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[c] && !rd_ready[c] |=> rd_valid[c] && $stable({rd_data, rd_last[c], rd_err}));
    end

endmodule

bind brq_axim brq_axim_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req_valid ({rd2_req_valid, rd1_req_valid, rd0_req_valid}),
    .rd_req_ready ({rd2_req_ready, rd1_req_ready, rd0_req_ready}),
    .rd_req_addr  ({rd2_req_addr, rd1_req_addr, rd0_req_addr}),
    .rd_req_len   ({rd2_req_len, rd1_req_len, rd0_req_len}),
    .rd_valid     ({rd2_valid, rd1_valid, rd0_valid}),
    .rd_ready     ({rd2_ready, rd1_ready, rd0_ready}),
    .rd_last      ({rd2_last, rd1_last, rd0_last}),
    .rd_data      (rd0_data),
    .rd_err       (rd0_err),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_req_addr  (wr_req_addr),
    .wr_req_len   (wr_req_len),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data_last (wr_data_last),
    .wr_done_valid(wr_done_valid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
);

// Protocol checks on the AXI master and its clients
module brq_axim_chk #(
    parameter int DEPTH = 4
) (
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
    int writes_owed;
    int reads_owed;
    int w_beats;
    int client_beats;
    int rd_beats;
    logic [3:0] client_lens[$];
    logic [3:0] aw_lens[$];
    logic [3:0] w_lens[$];
    logic [1:0] rd_owners[$];
    logic [3:0] rd_lens[$];
    logic [1:0] rd_owner;
    logic [3:0] rd_len;

    // An edge at time zero samples nets before their continuous assignments have run, so the
    // reset check starts at the second edge.
    logic started = 1'b0;

    always_ff @(posedge clk) begin
        started <= 1'b1;
    end

    wire ar_take = m_axi_arvalid && m_axi_arready;
    wire aw_take = m_axi_awvalid && m_axi_awready;
    wire r_take = m_axi_rvalid && m_axi_rready;
    wire w_take = m_axi_wvalid && m_axi_wready;
    wire b_take = m_axi_bvalid && m_axi_bready;
    wire wr_req_take = wr_req_valid && wr_req_ready;
    wire wr_beat_take = wr_data_valid && wr_data_ready;
    wire rd_req_take = |(rd_req_valid & rd_req_ready);
    wire rd_beat_take = |(rd_valid & rd_ready);

    always_comb begin
        rd_owner = rd_owners.size() > 0 ? rd_owners[0] : 2'd0;
        rd_len = rd_lens.size() > 0 ? rd_lens[0] : 4'd0;
    end

    // BOOKKEEPING
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            reads_open <= 0;
            writes_open <= 0;
            writes_owed <= 0;
            reads_owed <= 0;
            w_beats <= 0;
            client_beats <= 0;
            rd_beats <= 0;
            client_lens.delete();
            aw_lens.delete();
            w_lens.delete();
            rd_owners.delete();
            rd_lens.delete();
        end else begin
            // Responses of bursts abandoned at reset arrive with nothing open and are dropped.
            reads_open <= reads_open + int'(ar_take) - int'(r_take && m_axi_rlast && reads_open > 0);
            writes_open <= writes_open + int'(aw_take) - int'(b_take && writes_open > 0);
            writes_owed <= writes_owed + int'(wr_req_take) - int'(wr_done_valid);
            reads_owed <= reads_owed + int'(rd_req_take) - int'(rd_beat_take && rd_last[rd_owner]);

            // Lengths in request order
            if (wr_req_take) begin
                client_lens.push_back(wr_req_len);
                aw_lens.push_back(wr_req_len);
                w_lens.push_back(wr_req_len);
            end
            if (aw_take) begin
                a_aw_len: assert (aw_lens.size() > 0 && m_axi_awlen == {4'd0, aw_lens[0]});
                void'(aw_lens.pop_front());
            end
            if (w_take) begin
                a_wlast: assert (w_lens.size() > 0 && m_axi_wlast == (w_beats == int'(w_lens[0])));
                w_beats <= m_axi_wlast ? 0 : w_beats + 1;
                if (m_axi_wlast) begin
                    void'(w_lens.pop_front());
                end
            end
            if (wr_beat_take) begin
                a_wr_client_last: assert (client_lens.size() > 0 &&
                    wr_data_last == (client_beats == int'(client_lens[0])));
                client_beats <= wr_data_last ? 0 : client_beats + 1;
                if (wr_data_last) begin
                    void'(client_lens.pop_front());
                end
            end

            // Read owners in grant order
            for (int c = 0; c < 3; c++) begin
                if (rd_req_valid[c] && rd_req_ready[c]) begin
                    rd_owners.push_back(2'(c));
                    rd_lens.push_back(rd_req_len[4*c+:4]);
                end
            end
            if (rd_beat_take) begin
                rd_beats <= rd_last[rd_owner] ? 0 : rd_beats + 1;
                if (rd_last[rd_owner]) begin
                    void'(rd_owners.pop_front());
                    void'(rd_lens.pop_front());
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
    a_read_depth: assert property (@(posedge clk) disable iff (!rst_n)
        reads_open <= DEPTH && reads_owed <= DEPTH && reads_open <= reads_owed);
    a_write_depth: assert property (@(posedge clk) disable iff (!rst_n)
        writes_open <= DEPTH && writes_owed <= DEPTH && writes_open <= writes_owed);
    a_b_after_w: assert property (@(posedge clk) disable iff (!rst_n)
        wr_done_valid |-> writes_owed > 0);
    a_reset_quiet: assert property (@(posedge clk)
        started && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && m_axi_bready && m_axi_rready);

    // CLIENTS
    a_wr_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable({wr_req_addr, wr_req_len}));
    a_rd_one_grant: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(rd_req_ready & rd_req_valid));
    a_rd_owner: assert property (@(posedge clk) disable iff (!rst_n)
        $onehot0(rd_valid) && (rd_valid == 3'd0 || rd_owners.size() > 0 && rd_valid[rd_owner]));
    a_rd_last: assert property (@(posedge clk) disable iff (!rst_n)
        rd_beat_take |-> rd_last[rd_owner] == (rd_beats == int'(rd_len)));

    for (genvar c = 0; c < 3; c++) begin : g_client
        a_req_hold: assert property (@(posedge clk) disable iff (!rst_n)
            rd_req_valid[c] && !rd_req_ready[c] |=> rd_req_valid[c] &&
                $stable({rd_req_addr[32*c+:32], rd_req_len[4*c+:4]}));
        a_rd_hold: assert property (@(posedge clk) disable iff (!rst_n)
            rd_valid[c] && !rd_ready[c] |=> rd_valid[c] && $stable({rd_data, rd_last[c], rd_err}));
    end

endmodule

bind brq_axim brq_axim_chk #(
    .DEPTH(OUTSTANDING)
) u_chk (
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

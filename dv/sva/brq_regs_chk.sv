// Protocol and configuration checks on the register file
module brq_regs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         irq,
    input logic [ 31:0] irq_status,
    input logic [ 31:0] irq_enable,
    input logic [  7:0] ctx_enable,
    input logic [  7:0] ctx_busy,
    input logic [ 47:0] ctx_weight,
    input logic [ 39:0] ctx_region_first,
    input logic [ 47:0] ctx_region_count,
    input logic [127:0] ctx_win_start,
    input logic [ 63:0] ctx_win_len,
    input logic [255:0] dring_base,
    input logic [ 31:0] dring_log2,
    input logic [255:0] rring_base,
    input logic [ 31:0] rring_log2
);

    // An edge at time zero samples nets before their continuous assignments have run, so the
    // reset check starts at the second edge.
    logic started = 1'b0;

    always_ff @(posedge clk) begin
        started <= 1'b1;
    end

    function automatic logic regions_overlap(int a, int b);
        int a_first = int'(ctx_region_first[5*a+:5]);
        int a_end = a_first + int'(ctx_region_count[6*a+:6]);
        int b_first = int'(ctx_region_first[5*b+:5]);
        int b_end = b_first + int'(ctx_region_count[6*b+:6]);
        return a_first < a_end && b_first < b_end && a_first < b_end && b_first < a_end;
    endfunction

    // SLAVE CHANNELS
    a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
    a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}));
    a_r_error_zero: assert property (@(posedge clk) disable iff (!rst_n)
        s_axil_rvalid && s_axil_rresp != 2'b00 |-> s_axil_rdata == 32'd0);
    a_reset_quiet: assert property (@(posedge clk)
        started && !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
            !s_axil_rvalid && !irq);

    // INTERRUPT
    a_irq_level: assert property (@(posedge clk) disable iff (!rst_n)
        irq == |(irq_status & irq_enable));

    // CONTEXT CONFIGURATION
    for (genvar c = 0; c < 8; c++) begin : g_ctx
        // Each slice goes to $stable directly. Verilator 5.052 repeats a failure without end when
        // $stable reads a net declared inside a generate loop.
        a_config_held: assert property (@(posedge clk) disable iff (!rst_n)
            ctx_enable[c] || ctx_busy[c] |=>
                $stable(ctx_weight[6*c+:6]) && $stable(ctx_region_first[5*c+:5]) &&
                $stable(ctx_region_count[6*c+:6]) && $stable(ctx_win_start[16*c+:16]) &&
                $stable(ctx_win_len[8*c+:8]) && $stable(dring_base[32*c+:32]) &&
                $stable(dring_log2[4*c+:4]) && $stable(rring_base[32*c+:32]) &&
                $stable(rring_log2[4*c+:4]));
        a_config_range: assert property (@(posedge clk) disable iff (!rst_n)
            ctx_weight[6*c+:6] inside {[1:32]} &&
            int'(ctx_region_first[5*c+:5]) + int'(ctx_region_count[6*c+:6]) <= 32 &&
            ctx_win_len[8*c+:8] <= 8'd128 && dring_log2[4*c+:4] <= 4'd8 &&
            rring_log2[4*c+:4] <= 4'd8);

        for (genvar k = c + 1; k < 8; k++) begin : g_other
            a_isolated: assert property (@(posedge clk) disable iff (!rst_n)
                (ctx_enable[c] || ctx_busy[c]) && (ctx_enable[k] || ctx_busy[k]) |->
                    !regions_overlap(c, k));
        end
    end

endmodule

bind brq_regs brq_regs_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axil_awready  (s_axil_awready),
    .s_axil_wready   (s_axil_wready),
    .s_axil_arready  (s_axil_arready),
    .s_axil_bvalid   (s_axil_bvalid),
    .s_axil_bready   (s_axil_bready),
    .s_axil_bresp    (s_axil_bresp),
    .s_axil_rvalid   (s_axil_rvalid),
    .s_axil_rready   (s_axil_rready),
    .s_axil_rdata    (s_axil_rdata),
    .s_axil_rresp    (s_axil_rresp),
    .irq             (irq),
    .irq_status      (irq_status_reg),
    .irq_enable      (irq_enable_reg),
    .ctx_enable      (ctx_enable),
    .ctx_busy        (ctx_busy),
    .ctx_weight      (ctx_weight),
    .ctx_region_first(ctx_region_first),
    .ctx_region_count(ctx_region_count),
    .ctx_win_start   (ctx_win_start),
    .ctx_win_len     (ctx_win_len),
    .dring_base      (dring_base),
    .dring_log2      (dring_log2),
    .rring_base      (rring_base),
    .rring_log2      (rring_log2)
);

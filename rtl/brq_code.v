// Code memory, code loads, sign lookups, spectrum cache and code NCO
`include "brq_defs.vh"

module brq_code (
    input wire clk,
    input wire rst_n,

    // LOAD COMMAND AND STATUS
    input  wire                   code_load_go,
    input  wire [`BRQ_CODE_W-1:0] code_load_idx,
    input  wire [`BRQ_AXI_AW-1:0] code_load_addr,
    output wire                   code_busy,
    output wire [            2:0] code_status,
    output wire [ `BRQ_NCODE-1:0] code_loaded,
    output wire                   ev_code_done,
    output wire                   ev_code_refused,
    output wire                   ev_code_error,
    input  wire [ `BRQ_NCODE-1:0] code_in_use,

    // MEMORY READ CLIENT
    output wire                   rd_req_valid,
    input  wire                   rd_req_ready,
    output wire [`BRQ_AXI_AW-1:0] rd_req_addr,
    output wire [            3:0] rd_req_len,
    input  wire                   rd_valid,
    output wire                   rd_ready,
    input  wire [`BRQ_AXI_DW-1:0] rd_data,
    input  wire                   rd_last,
    input  wire                   rd_err,

    // SIGN LOOKUP AND CHECK
    input  wire                      sign_req_valid,
    input  wire [   `BRQ_CODE_W-1:0] sign_req_code,
    input  wire [  `BRQ_EPOCH_W-1:0] sign_req_epoch,
    output wire                      sign_rsp_valid,
    output wire                      sign_rsp_bit,
    input  wire                      sgn_chk_valid,
    input  wire [   `BRQ_CODE_W-1:0] sgn_chk_code,
    input  wire [  `BRQ_EPOCH_W-1:0] sgn_chk_epoch,
    input  wire [`BRQ_WIN_LEN_W-1:0] sgn_chk_len,
    output wire                      sgn_chk_rsp_valid,
    output wire                      sgn_chk_ok,

    // SPECTRUM RESERVATION AND STATE
    input  wire                    res_req_valid,
    output wire                    res_req_ready,
    input  wire [  `BRQ_CTX_W-1:0] res_req_ctx,
    input  wire [  `BRQ_JOB_W-1:0] res_req_job,
    input  wire [ `BRQ_CODE_W-1:0] res_req_code,
    input  wire [ `BRQ_RATE_W-1:0] res_req_rate,
    output wire                    res_rsp_valid,
    output wire [`BRQ_ENTRY_W-1:0] res_rsp_entry,
    output wire [ `BRQ_NENTRY-1:0] entry_valid,
    output wire [ `BRQ_NENTRY-1:0] entry_fillable,
    input  wire                    fill_grant_valid,
    input  wire [`BRQ_ENTRY_W-1:0] fill_grant_entry,
    input  wire                    rel_sched_valid,
    input  wire [`BRQ_ENTRY_W-1:0] rel_sched_entry,
    input  wire                    rel_mul_valid,
    input  wire [`BRQ_ENTRY_W-1:0] rel_mul_entry,

    // SLOT LAUNCH
    input wire                   launch_valid,
    input wire [ `BRQ_TAG_W-1:0] launch_tag,
    input wire [`BRQ_CODE_W-1:0] launch_code,
    input wire [`BRQ_RATE_W-1:0] launch_rate,

    // FILL CHIPS
    output wire                  m_fill_first,
    output wire                  m_fill_valid,
    output wire [`BRQ_LANES-1:0] m_fill_chips,

    // SPECTRUM PORT
    input  wire                        spec_en,
    input  wire                        spec_we,
    input  wire [    `BRQ_SPEC_AW-1:0] spec_addr,
    input  wire [`BRQ_SPEC_WORD_W-1:0] spec_wdata,
    output wire [`BRQ_SPEC_WORD_W-1:0] spec_rdata,
    input  wire                        fill_done_valid,
    input  wire [    `BRQ_ENTRY_W-1:0] fill_done_entry
);

    localparam SPEC_DEPTH = `BRQ_NENTRY * `BRQ_NPHASE / `BRQ_LANES;

    wire                                              inval_valid;
    wire [                           `BRQ_CODE_W-1:0] inval_code;
    wire                                              table_base_we;
    wire                                              table_sign_lo_we;
    wire                                              table_sign_hi_we;
    wire [                           `BRQ_CODE_W-1:0] table_code;
    wire [                           `BRQ_AXI_DW-1:0] table_data;
    wire                                              chip_wr_valid;
    wire                                              chip_wr_ready;
    wire [                           `BRQ_CODE_W-1:0] chip_wr_code;
    wire [$clog2(`BRQ_CHIPS)-$clog2(`BRQ_AXI_DW)-1:0] chip_wr_word;
    wire [                           `BRQ_AXI_DW-1:0] chip_wr_data;

    brq_code_load u_load (
        .clk             (clk),
        .rst_n           (rst_n),
        .code_load_go    (code_load_go),
        .code_load_idx   (code_load_idx),
        .code_load_addr  (code_load_addr),
        .code_busy       (code_busy),
        .code_status     (code_status),
        .code_loaded     (code_loaded),
        .ev_code_done    (ev_code_done),
        .ev_code_refused (ev_code_refused),
        .ev_code_error   (ev_code_error),
        .code_in_use     (code_in_use),
        .rd_req_valid    (rd_req_valid),
        .rd_req_ready    (rd_req_ready),
        .rd_req_addr     (rd_req_addr),
        .rd_req_len      (rd_req_len),
        .rd_valid        (rd_valid),
        .rd_ready        (rd_ready),
        .rd_data         (rd_data),
        .rd_last         (rd_last),
        .rd_err          (rd_err),
        .inval_valid     (inval_valid),
        .inval_code      (inval_code),
        .table_base_we   (table_base_we),
        .table_sign_lo_we(table_sign_lo_we),
        .table_sign_hi_we(table_sign_hi_we),
        .table_code      (table_code),
        .table_data      (table_data),
        .chip_wr_valid   (chip_wr_valid),
        .chip_wr_ready   (chip_wr_ready),
        .chip_wr_code    (chip_wr_code),
        .chip_wr_word    (chip_wr_word),
        .chip_wr_data    (chip_wr_data)
    );

    brq_code_sign u_sign (
        .clk              (clk),
        .rst_n            (rst_n),
        .table_base_we    (table_base_we),
        .table_sign_lo_we (table_sign_lo_we),
        .table_sign_hi_we (table_sign_hi_we),
        .table_code       (table_code),
        .table_data       (table_data),
        .sign_req_valid   (sign_req_valid),
        .sign_req_code    (sign_req_code),
        .sign_req_epoch   (sign_req_epoch),
        .sign_rsp_valid   (sign_rsp_valid),
        .sign_rsp_bit     (sign_rsp_bit),
        .sgn_chk_valid    (sgn_chk_valid),
        .sgn_chk_code     (sgn_chk_code),
        .sgn_chk_epoch    (sgn_chk_epoch),
        .sgn_chk_len      (sgn_chk_len),
        .sgn_chk_rsp_valid(sgn_chk_rsp_valid),
        .sgn_chk_ok       (sgn_chk_ok)
    );

    brq_code_cache u_cache (
        .clk             (clk),
        .rst_n           (rst_n),
        .res_req_valid   (res_req_valid),
        .res_req_ready   (res_req_ready),
        .res_req_ctx     (res_req_ctx),
        .res_req_job     (res_req_job),
        .res_req_code    (res_req_code),
        .res_req_rate    (res_req_rate),
        .res_rsp_valid   (res_rsp_valid),
        .res_rsp_entry   (res_rsp_entry),
        .entry_valid     (entry_valid),
        .entry_fillable  (entry_fillable),
        .fill_grant_valid(fill_grant_valid),
        .fill_grant_entry(fill_grant_entry),
        .fill_done_valid (fill_done_valid),
        .fill_done_entry (fill_done_entry),
        .rel_sched_valid (rel_sched_valid),
        .rel_sched_entry (rel_sched_entry),
        .rel_mul_valid   (rel_mul_valid),
        .rel_mul_entry   (rel_mul_entry),
        .inval_valid     (inval_valid),
        .inval_code      (inval_code)
    );

    brq_code_nco u_nco (
        .clk          (clk),
        .rst_n        (rst_n),
        .launch_valid (launch_valid),
        .launch_tag   (launch_tag),
        .launch_code  (launch_code),
        .launch_rate  (launch_rate),
        .m_fill_first (m_fill_first),
        .m_fill_valid (m_fill_valid),
        .m_fill_chips (m_fill_chips),
        .chip_wr_valid(chip_wr_valid),
        .chip_wr_ready(chip_wr_ready),
        .chip_wr_code (chip_wr_code),
        .chip_wr_word (chip_wr_word),
        .chip_wr_data (chip_wr_data)
    );

    // SPECTRUM CACHE
    // The port is registered ahead of the macros instead of behind them, which keeps the
    // two-cycle read latency and the order of fill writes and multiply reads. Each group of
    // 16 macros has its own copy of the port registers so that no register drives more
    // than 16 macro pins. The copies are marked keep so that synthesis does not merge them.
    localparam SPEC_GROUPS = 4;
    localparam GROUP_W = $clog2(SPEC_GROUPS);
    localparam GROUP_DEPTH = SPEC_DEPTH / SPEC_GROUPS;
    localparam GROUP_AW = `BRQ_SPEC_AW - GROUP_W;
    localparam WORD_W = `BRQ_SPEC_WORD_W;

    wire [           GROUP_W-1:0] spec_group = spec_addr[`BRQ_SPEC_AW-1:GROUP_AW];
    wire [SPEC_GROUPS*WORD_W-1:0] group_rdata;
    reg                           read_reg;  // registered port holds a read
    reg  [           GROUP_W-1:0] read_group_reg;
    reg  [           GROUP_W-1:0] rdata_group_reg;

    genvar group;
    generate
        for (group = 0; group < SPEC_GROUPS; group = group + 1) begin : g_spec_group
            localparam [GROUP_W-1:0] GROUP_ID = group;

            reg                en_reg;
            reg                we_reg;
            reg [GROUP_AW-1:0] addr_reg;
            reg [  WORD_W-1:0] wdata_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    en_reg <= 1'b0;
                end else begin
                    en_reg <= spec_en && spec_group == GROUP_ID;
                end
            end

            (* keep *)
            always @(posedge clk) begin
                we_reg    <= spec_we;
                addr_reg  <= spec_addr[GROUP_AW-1:0];
                wdata_reg <= spec_wdata;
            end

            brq_ram_sp #(
                .DEPTH(GROUP_DEPTH),
                .WIDTH(WORD_W)
            ) u_spec_ram (
                .clk  (clk),
                .en   (en_reg),
                .we   (we_reg),
                .addr (addr_reg),
                .wdata(wdata_reg),
                .rdata(group_rdata[group*WORD_W+:WORD_W])
            );
        end
    endgenerate

    // READ GROUP SELECT
    always @(posedge clk) begin
        if (!rst_n) begin
            read_reg        <= 1'b0;
            read_group_reg  <= {GROUP_W{1'b0}};
            rdata_group_reg <= {GROUP_W{1'b0}};
        end else begin
            read_reg <= spec_en && !spec_we;
            if (spec_en && !spec_we) begin
                read_group_reg <= spec_group;
            end
            if (read_reg) begin
                rdata_group_reg <= read_group_reg;
            end
        end
    end

    assign spec_rdata = group_rdata[rdata_group_reg*WORD_W+:WORD_W];

endmodule

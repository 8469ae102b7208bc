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

    // LOCAL RESET
    // The unit is reset from a register of its own, so that rst_n drives one flip-flop and
    // not the reset logic of every register. The unit therefore enters and leaves reset a
    // cycle after the block. Every request input comes from a register of a unit that is
    // reset by rst_n, so nothing reaches the unit in the cycle after reset. Its status and
    // valid outputs are held at their reset values while the local reset is asserted, which
    // covers the cycle after a reset pulse of a single cycle.
    reg reset_n_reg;

    always @(posedge clk) begin
        reset_n_reg <= rst_n;
    end

    wire                                              load_busy;
    wire [                                       2:0] load_status;
    wire [                            `BRQ_NCODE-1:0] load_loaded;
    wire                                              load_done;
    wire                                              load_refused;
    wire                                              load_error;
    wire                                              load_req_valid;
    wire                                              load_rd_ready;
    wire                                              sign_valid;
    wire                                              sign_bit;
    wire                                              check_valid;
    wire                                              check_ok;
    wire                                              reserve_ready;
    wire                                              reserve_valid;
    wire [                           `BRQ_NENTRY-1:0] cache_valid;
    wire [                           `BRQ_NENTRY-1:0] cache_fillable;
    wire                                              fill_first;
    wire                                              fill_valid;
    wire [                            `BRQ_LANES-1:0] fill_chips;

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
        .rst_n           (reset_n_reg),
        .code_load_go    (code_load_go),
        .code_load_idx   (code_load_idx),
        .code_load_addr  (code_load_addr),
        .code_busy       (load_busy),
        .code_status     (load_status),
        .code_loaded     (load_loaded),
        .ev_code_done    (load_done),
        .ev_code_refused (load_refused),
        .ev_code_error   (load_error),
        .code_in_use     (code_in_use),
        .rd_req_valid    (load_req_valid),
        .rd_req_ready    (rd_req_ready),
        .rd_req_addr     (rd_req_addr),
        .rd_req_len      (rd_req_len),
        .rd_valid        (rd_valid),
        .rd_ready        (load_rd_ready),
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
        .rst_n            (reset_n_reg),
        .table_base_we    (table_base_we),
        .table_sign_lo_we (table_sign_lo_we),
        .table_sign_hi_we (table_sign_hi_we),
        .table_code       (table_code),
        .table_data       (table_data),
        .sign_req_valid   (sign_req_valid),
        .sign_req_code    (sign_req_code),
        .sign_req_epoch   (sign_req_epoch),
        .sign_rsp_valid   (sign_valid),
        .sign_rsp_bit     (sign_bit),
        .sgn_chk_valid    (sgn_chk_valid),
        .sgn_chk_code     (sgn_chk_code),
        .sgn_chk_epoch    (sgn_chk_epoch),
        .sgn_chk_len      (sgn_chk_len),
        .sgn_chk_rsp_valid(check_valid),
        .sgn_chk_ok       (check_ok)
    );

    brq_code_cache u_cache (
        .clk             (clk),
        .rst_n           (reset_n_reg),
        .res_req_valid   (res_req_valid),
        .res_req_ready   (reserve_ready),
        .res_req_ctx     (res_req_ctx),
        .res_req_job     (res_req_job),
        .res_req_code    (res_req_code),
        .res_req_rate    (res_req_rate),
        .res_rsp_valid   (reserve_valid),
        .res_rsp_entry   (res_rsp_entry),
        .entry_valid     (cache_valid),
        .entry_fillable  (cache_fillable),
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
        .rst_n        (reset_n_reg),
        .launch_valid (launch_valid),
        .launch_tag   (launch_tag),
        .launch_code  (launch_code),
        .launch_rate  (launch_rate),
        .m_fill_first (fill_first),
        .m_fill_valid (fill_valid),
        .m_fill_chips (fill_chips),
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
    wire [       SPEC_GROUPS-1:0] group_select;

    genvar group;
    generate
        for (group = 0; group < SPEC_GROUPS; group = group + 1) begin : g_spec_group
            localparam [GROUP_W-1:0] GROUP_ID = group;

            reg                en_reg;
            reg                we_reg;
            reg [GROUP_AW-1:0] addr_reg;
            reg [  WORD_W-1:0] wdata_reg;
            reg                select_reg;  // the group's read word leaves in this cycle

            always @(posedge clk) begin
                if (!reset_n_reg) begin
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

            always @(posedge clk) begin
                select_reg <= en_reg && !we_reg;
            end

            assign group_select[group] = select_reg;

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
    // The select is one-hot and registered in the read cycle of the macros, so the read
    // word meets no decode on its way to the port.
    reg     [WORD_W-1:0] read_word;
    integer              index;

    always @(*) begin
        read_word = {WORD_W{1'b0}};
        for (index = 0; index < SPEC_GROUPS; index = index + 1) begin
            read_word = read_word
                | (group_rdata[index*WORD_W+:WORD_W] & {WORD_W{group_select[index]}});
        end
    end

    assign spec_rdata = read_word;

    // OUTPUTS
    assign code_busy = reset_n_reg && load_busy;
    assign code_status = {3{reset_n_reg}} & load_status;
    assign code_loaded = {`BRQ_NCODE{reset_n_reg}} & load_loaded;
    assign ev_code_done = reset_n_reg && load_done;
    assign ev_code_refused = reset_n_reg && load_refused;
    assign ev_code_error = reset_n_reg && load_error;
    assign rd_req_valid = reset_n_reg && load_req_valid;
    assign rd_ready = reset_n_reg && load_rd_ready;
    assign sign_rsp_valid = reset_n_reg && sign_valid;
    assign sign_rsp_bit = reset_n_reg && sign_bit;
    assign sgn_chk_rsp_valid = reset_n_reg && check_valid;
    assign sgn_chk_ok = reset_n_reg && check_ok;
    assign res_req_ready = reset_n_reg && reserve_ready;
    assign res_rsp_valid = reset_n_reg && reserve_valid;
    assign entry_valid = {`BRQ_NENTRY{reset_n_reg}} & cache_valid;
    assign entry_fillable = {`BRQ_NENTRY{reset_n_reg}} & cache_fillable;
    assign m_fill_first = reset_n_reg && fill_first;
    assign m_fill_valid = reset_n_reg && fill_valid;
    assign m_fill_chips = {`BRQ_LANES{reset_n_reg}} & fill_chips;

endmodule

// Acquisition engine top level
`include "brq_defs.vh"

module brq_top #(
    parameter CD_BUILD = 0
) (
    input wire clk,
    input wire rst_n,

    // SAMPLE STREAM
    input  wire [`BRQ_BEAT_W-1:0] s_axis_tdata,
    input  wire                   s_axis_tuser,
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,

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

    // MEMORY MASTER
    output wire                   m_axi_awid,
    output wire [`BRQ_AXI_AW-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`BRQ_AXI_DW-1:0] m_axi_wdata,
    output wire [            7:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire                   m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,
    output wire                   m_axi_arid,
    output wire [`BRQ_AXI_AW-1:0] m_axi_araddr,
    output wire [            7:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    input  wire                   m_axi_rid,
    input  wire [`BRQ_AXI_DW-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    output wire irq
);

    localparam NCTX = `BRQ_NCTX;
    localparam SCAN_CELL_W = `BRQ_LANES * `BRQ_CELL_W;
    localparam SCAN_ROW_W = `BRQ_LANES * (`BRQ_PHASE_W - 3);
    localparam SCAN_DATA_W = `BRQ_LANES * 16 * `BRQ_ACC_W;

    // CAPTURE CONTROL
    wire                            cap_start;
    wire                            cap_stop;
    wire                            cap_mode;
    wire [                    15:0] cap_count;
    wire [        `BRQ_EPOCH_W-1:0] cap_epoch;
    wire                            cap_dropped_clr;
    wire                            cap_slips_clr;
    wire                            cap_running;
    wire                            cap_overflow;
    wire                            cap_aligned;
    wire [        `BRQ_EPOCH_W-1:0] cap_cur_epoch;
    wire [                    31:0] cap_dropped;
    wire [                    31:0] cap_slips;
    wire                            ev_cap_overflow;
    wire                            ev_cap_slip;
    wire                            ev_cap_done;
    wire [      `BRQ_RING_MS_W-1:0] stamp_rd_idx;
    wire [                    17:0] stamp_rd_data;

    // CODE LOAD CONTROL
    wire                            code_load_go;
    wire [         `BRQ_CODE_W-1:0] code_load_idx;
    wire [         `BRQ_AXI_AW-1:0] code_load_addr;
    wire                            code_busy;
    wire [                     2:0] code_status;
    wire [          `BRQ_NCODE-1:0] code_loaded;
    wire                            ev_code_done;
    wire                            ev_code_refused;
    wire                            ev_code_error;

    // CONTEXT CONFIGURATION
    wire [                NCTX-1:0] ctx_enable;
    wire [                NCTX-1:0] ctx_drain;
    wire [                NCTX-1:0] ctx_abort;
    wire [  NCTX*`BRQ_WEIGHT_W-1:0] ctx_weight;
    wire [    NCTX*`BRQ_CELL_W-1:0] ctx_region_first;
    wire [NCTX*(`BRQ_CELL_W+1)-1:0] ctx_region_count;
    wire [   NCTX*`BRQ_EPOCH_W-1:0] ctx_win_start;
    wire [ NCTX*`BRQ_WIN_LEN_W-1:0] ctx_win_len;
    wire [    NCTX*`BRQ_AXI_AW-1:0] dring_base;
    wire [              NCTX*4-1:0] dring_log2;
    wire [             NCTX*16-1:0] dring_head;
    wire [    NCTX*`BRQ_AXI_AW-1:0] rring_base;
    wire [              NCTX*4-1:0] rring_log2;
    wire [             NCTX*16-1:0] rring_tail;

    // CONTEXT STATUS
    wire [                NCTX-1:0] ctx_busy;
    wire [                NCTX-1:0] ctx_error;
    wire [                NCTX-1:0] ctx_aborting;
    wire [              NCTX*4-1:0] ctx_jobs;
    wire [             NCTX*16-1:0] dring_tail;
    wire [             NCTX*16-1:0] rring_head;
    wire [             NCTX*17-1:0] err_info;
    wire [                NCTX-1:0] ev_record;
    wire [                NCTX-1:0] ev_ctx_error;

    // SPAN CHECK
    wire                            chk_req_valid;
    wire                            chk_req_ready;
    wire [          `BRQ_CTX_W-1:0] chk_req_ctx;
    wire [        `BRQ_EPOCH_W-1:0] chk_req_epoch;
    wire [      `BRQ_WIN_LEN_W-1:0] chk_req_len;
    wire                            chk_rsp_valid;
    wire                            chk_rsp_window_ok;
    wire                            chk_rsp_capture_ok;

    // RING READ
    wire                            rd_req_valid;
    wire                            rd_req_ready;
    wire [          `BRQ_CTX_W-1:0] rd_req_ctx;
    wire [        `BRQ_EPOCH_W-1:0] rd_req_epoch;
    wire [         `BRQ_SPAN_W-1:0] rd_req_span;
    wire                            rd_cancel;
    wire                            rd_data_valid;
    wire                            rd_data_ready;
    wire [    `BRQ_RING_WORD_W-1:0] rd_data;
    wire                            rd_data_last;
    wire                            rd_data_err;

    // SIGN LOOKUP AND CHECK
    wire                            sign_req_valid;
    wire [         `BRQ_CODE_W-1:0] sign_req_code;
    wire [        `BRQ_EPOCH_W-1:0] sign_req_epoch;
    wire                            sign_rsp_valid;
    wire                            sign_rsp_bit;
    wire                            sgn_chk_valid;
    wire [         `BRQ_CODE_W-1:0] sgn_chk_code;
    wire [        `BRQ_EPOCH_W-1:0] sgn_chk_epoch;
    wire [      `BRQ_WIN_LEN_W-1:0] sgn_chk_len;
    wire                            sgn_chk_rsp_valid;
    wire                            sgn_chk_ok;

    // SPECTRUM RESERVATION AND STATE
    wire [          `BRQ_NCODE-1:0] code_in_use;
    wire                            res_req_valid;
    wire                            res_req_ready;
    wire [          `BRQ_CTX_W-1:0] res_req_ctx;
    wire [          `BRQ_JOB_W-1:0] res_req_job;
    wire [         `BRQ_CODE_W-1:0] res_req_code;
    wire [         `BRQ_RATE_W-1:0] res_req_rate;
    wire                            res_rsp_valid;
    wire [        `BRQ_ENTRY_W-1:0] res_rsp_entry;
    wire [         `BRQ_NENTRY-1:0] entry_valid;
    wire [         `BRQ_NENTRY-1:0] entry_fillable;
    wire                            fill_grant_valid;
    wire [        `BRQ_ENTRY_W-1:0] fill_grant_entry;
    wire                            rel_sched_valid;
    wire [        `BRQ_ENTRY_W-1:0] rel_sched_entry;

    // SLOT LAUNCH
    wire                            launch_valid;
    wire [          `BRQ_TAG_W-1:0] launch_tag;
    wire [         `BRQ_CODE_W-1:0] launch_code;
    wire [         `BRQ_RATE_W-1:0] launch_rate;

    // FOLD COMMANDS
    wire                            fold_cmd_valid;
    wire                            fold_cmd_ready;
    wire [          `BRQ_TAG_W-1:0] fold_cmd_tag;
    wire [        `BRQ_EPOCH_W-1:0] fold_cmd_epoch;
    wire [         `BRQ_SPAN_W-1:0] fold_cmd_span;
    wire [          `BRQ_FCW_W-1:0] fold_cmd_fcw;
    wire                            fold_cmd_sign_en;
    wire [         `BRQ_CODE_W-1:0] fold_cmd_code;
    wire                            fold_blk_ready;
    wire                            fold_blk_err;
    wire [          `BRQ_TAG_W-1:0] fold_blk_tag;
    wire                            fold_blk_discard;

    // JOB KILL
    wire                            kill_valid;
    wire [          `BRQ_CTX_W-1:0] kill_ctx;
    wire [           `BRQ_NJOB-1:0] kill_jobs;

    // CHAIN STREAMS
    wire                            fold_first;
    wire                            fold_valid;
    wire [          `BRQ_TAG_W-1:0] fold_tag;
    wire [    `BRQ_LANE_DATA_W-1:0] fold_data;
    wire                            fill_first;
    wire                            fill_valid;
    wire [          `BRQ_LANES-1:0] fill_chips;
    wire                            spec_en;
    wire                            spec_we;
    wire [        `BRQ_SPEC_AW-1:0] spec_addr;
    wire [    `BRQ_SPEC_WORD_W-1:0] spec_wdata;
    wire [    `BRQ_SPEC_WORD_W-1:0] spec_rdata;
    wire                            fill_done_valid;
    wire [        `BRQ_ENTRY_W-1:0] fill_done_entry;
    wire                            rel_mul_valid;
    wire [        `BRQ_ENTRY_W-1:0] rel_mul_entry;
    wire                            fft_first;
    wire                            fft_valid;
    wire [          `BRQ_TAG_W-1:0] fft_tag;
    wire [    `BRQ_LANE_DATA_W-1:0] fft_data;

    // ACCUMULATOR TO DETECTION
    wire                            acc_valid;
    wire                            acc_first;
    wire                            acc_last;
    wire [          `BRQ_TAG_W-1:0] acc_tag;
    wire [     `BRQ_LANE_ACC_W-1:0] acc_data;
    wire [   `BRQ_LANE_PHASE_W-1:0] acc_phase;
    wire [         `BRQ_AEXP_W-1:0] acc_aexp;
    wire                            acc_sat;
    wire                            det_rd_valid;
    wire [         `BRQ_CELL_W-1:0] det_rd_cell;
    wire [        `BRQ_PHASE_W-1:0] det_rd_phase;
    wire                            det_rd_rsp_valid;
    wire [          `BRQ_ACC_W-1:0] det_rd_rsp_data;
    wire                            blk_done_valid;
    wire [          `BRQ_TAG_W-1:0] blk_done_tag;

    // RESULTS
    wire                            res_valid;
    wire                            res_ready;
    wire [         `BRQ_AXI_DW-1:0] res_data;
    wire                            res_last;
    wire [          `BRQ_CTX_W-1:0] res_ctx;
    wire [          `BRQ_JOB_W-1:0] res_job;
    wire [       `BRQ_RESBUF_W-1:0] res_space;

    // MEMORY CLIENTS
    wire                            desc_rd_req_valid;
    wire                            desc_rd_req_ready;
    wire [         `BRQ_AXI_AW-1:0] desc_rd_req_addr;
    wire [                     3:0] desc_rd_req_len;
    wire                            desc_rd_valid;
    wire                            desc_rd_ready;
    wire [         `BRQ_AXI_DW-1:0] desc_rd_data;
    wire                            desc_rd_last;
    wire                            desc_rd_err;
    wire                            code_rd_req_valid;
    wire                            code_rd_req_ready;
    wire [         `BRQ_AXI_AW-1:0] code_rd_req_addr;
    wire [                     3:0] code_rd_req_len;
    wire                            code_rd_valid;
    wire                            code_rd_ready;
    wire [         `BRQ_AXI_DW-1:0] code_rd_data;
    wire                            code_rd_last;
    wire                            code_rd_err;
    wire                            geo_rd_req_valid;
    wire                            geo_rd_req_ready;
    wire [         `BRQ_AXI_AW-1:0] geo_rd_req_addr;
    wire [                     3:0] geo_rd_req_len;
    wire                            geo_rd_valid;
    wire                            geo_rd_ready;
    wire [         `BRQ_AXI_DW-1:0] geo_rd_data;
    wire                            geo_rd_last;
    wire                            geo_rd_err;
    wire                            wr_req_valid;
    wire                            wr_req_ready;
    wire [         `BRQ_AXI_AW-1:0] wr_req_addr;
    wire [                     3:0] wr_req_len;
    wire                            wr_data_valid;
    wire                            wr_data_ready;
    wire [         `BRQ_AXI_DW-1:0] wr_data;
    wire                            wr_data_last;
    wire                            wr_done_valid;
    wire                            wr_done_err;

    // COLLECTIVE DETECTION
    wire                            cd_scan_first;
    wire [          `BRQ_TAG_W-1:0] cd_scan_tag;
    wire [          `BRQ_LANES-1:0] cd_bank_rd_valid;
    wire [         SCAN_CELL_W-1:0] cd_bank_rd_cell;
    wire [          SCAN_ROW_W-1:0] cd_bank_rd_row;
    wire [         SCAN_DATA_W-1:0] cd_bank_rd_data;
    wire                            cd_mean_valid;
    wire [          `BRQ_CTX_W-1:0] cd_mean_ctx;
    wire [          `BRQ_JOB_W-1:0] cd_mean_job;
    wire [          `BRQ_SAT_W-1:0] cd_mean_ord;
    wire [          `BRQ_ACC_W-1:0] cd_mean_value;
    wire                            cd_res_peaks;
    wire                            cd_job_valid;
    wire [          `BRQ_CTX_W-1:0] cd_job_ctx;
    wire [          `BRQ_JOB_W-1:0] cd_job_job;
    wire                            cd_job_state;
    wire [            `BRQ_SAT_W:0] cd_job_k;
    wire [         `BRQ_CELL_W-1:0] cd_job_cell;
    wire [       3*`BRQ_AXI_DW-1:0] cd_job_grid;
    wire                            cd_geo_done_valid;
    wire [          `BRQ_CTX_W-1:0] cd_geo_done_ctx;
    wire                            cd_geo_done_state;
    wire                            cd_geo_done_err;
    wire                            cd_res_valid;
    wire                            cd_res_ready;
    wire [         `BRQ_AXI_DW-1:0] cd_res_data;
    wire                            cd_res_last;
    wire [          `BRQ_CTX_W-1:0] cd_res_ctx;
    wire [          `BRQ_JOB_W-1:0] cd_res_job;

    // UNITS
    brq_regs #(
        .CD_BUILD(CD_BUILD)
    ) u_regs (
        .clk             (clk),
        .rst_n           (rst_n),
        .s_axil_awaddr   (s_axil_awaddr),
        .s_axil_awprot   (s_axil_awprot),
        .s_axil_awvalid  (s_axil_awvalid),
        .s_axil_awready  (s_axil_awready),
        .s_axil_wdata    (s_axil_wdata),
        .s_axil_wstrb    (s_axil_wstrb),
        .s_axil_wvalid   (s_axil_wvalid),
        .s_axil_wready   (s_axil_wready),
        .s_axil_bresp    (s_axil_bresp),
        .s_axil_bvalid   (s_axil_bvalid),
        .s_axil_bready   (s_axil_bready),
        .s_axil_araddr   (s_axil_araddr),
        .s_axil_arprot   (s_axil_arprot),
        .s_axil_arvalid  (s_axil_arvalid),
        .s_axil_arready  (s_axil_arready),
        .s_axil_rdata    (s_axil_rdata),
        .s_axil_rresp    (s_axil_rresp),
        .s_axil_rvalid   (s_axil_rvalid),
        .s_axil_rready   (s_axil_rready),
        .cap_start       (cap_start),
        .cap_stop        (cap_stop),
        .cap_mode        (cap_mode),
        .cap_count       (cap_count),
        .cap_epoch       (cap_epoch),
        .cap_dropped_clr (cap_dropped_clr),
        .cap_slips_clr   (cap_slips_clr),
        .cap_running     (cap_running),
        .cap_overflow    (cap_overflow),
        .cap_aligned     (cap_aligned),
        .cap_cur_epoch   (cap_cur_epoch),
        .cap_dropped     (cap_dropped),
        .cap_slips       (cap_slips),
        .ev_cap_overflow (ev_cap_overflow),
        .ev_cap_slip     (ev_cap_slip),
        .ev_cap_done     (ev_cap_done),
        .stamp_rd_idx    (stamp_rd_idx),
        .stamp_rd_data   (stamp_rd_data),
        .code_load_go    (code_load_go),
        .code_load_idx   (code_load_idx),
        .code_load_addr  (code_load_addr),
        .code_busy       (code_busy),
        .code_status     (code_status),
        .code_loaded     (code_loaded),
        .ev_code_done    (ev_code_done),
        .ev_code_refused (ev_code_refused),
        .ev_code_error   (ev_code_error),
        .ctx_enable      (ctx_enable),
        .ctx_drain       (ctx_drain),
        .ctx_abort       (ctx_abort),
        .ctx_weight      (ctx_weight),
        .ctx_region_first(ctx_region_first),
        .ctx_region_count(ctx_region_count),
        .ctx_win_start   (ctx_win_start),
        .ctx_win_len     (ctx_win_len),
        .dring_base      (dring_base),
        .dring_log2      (dring_log2),
        .dring_head      (dring_head),
        .rring_base      (rring_base),
        .rring_log2      (rring_log2),
        .rring_tail      (rring_tail),
        .ctx_busy        (ctx_busy),
        .ctx_error       (ctx_error),
        .ctx_aborting    (ctx_aborting),
        .ctx_jobs        (ctx_jobs),
        .dring_tail      (dring_tail),
        .rring_head      (rring_head),
        .err_info        (err_info),
        .ev_record       (ev_record),
        .ev_ctx_error    (ev_ctx_error),
        .irq             (irq)
    );

    brq_snap u_snap (
        .clk               (clk),
        .rst_n             (rst_n),
        .s_axis_tdata      (s_axis_tdata),
        .s_axis_tuser      (s_axis_tuser),
        .s_axis_tvalid     (s_axis_tvalid),
        .s_axis_tready     (s_axis_tready),
        .cap_start         (cap_start),
        .cap_stop          (cap_stop),
        .cap_mode          (cap_mode),
        .cap_count         (cap_count),
        .cap_epoch         (cap_epoch),
        .cap_dropped_clr   (cap_dropped_clr),
        .cap_slips_clr     (cap_slips_clr),
        .cap_running       (cap_running),
        .cap_overflow      (cap_overflow),
        .cap_aligned       (cap_aligned),
        .cap_cur_epoch     (cap_cur_epoch),
        .cap_dropped       (cap_dropped),
        .cap_slips         (cap_slips),
        .ev_cap_overflow   (ev_cap_overflow),
        .ev_cap_slip       (ev_cap_slip),
        .ev_cap_done       (ev_cap_done),
        .stamp_rd_idx      (stamp_rd_idx),
        .stamp_rd_data     (stamp_rd_data),
        .ctx_enable        (ctx_enable),
        .ctx_busy          (ctx_busy),
        .ctx_win_start     (ctx_win_start),
        .ctx_win_len       (ctx_win_len),
        .chk_req_valid     (chk_req_valid),
        .chk_req_ready     (chk_req_ready),
        .chk_req_ctx       (chk_req_ctx),
        .chk_req_epoch     (chk_req_epoch),
        .chk_req_len       (chk_req_len),
        .chk_rsp_valid     (chk_rsp_valid),
        .chk_rsp_window_ok (chk_rsp_window_ok),
        .chk_rsp_capture_ok(chk_rsp_capture_ok),
        .rd_req_valid      (rd_req_valid),
        .rd_req_ready      (rd_req_ready),
        .rd_req_ctx        (rd_req_ctx),
        .rd_req_epoch      (rd_req_epoch),
        .rd_req_span       (rd_req_span),
        .rd_cancel         (rd_cancel),
        .rd_data_valid     (rd_data_valid),
        .rd_data_ready     (rd_data_ready),
        .rd_data           (rd_data),
        .rd_data_last      (rd_data_last),
        .rd_data_err       (rd_data_err)
    );

    brq_code u_code (
        .clk              (clk),
        .rst_n            (rst_n),
        .code_load_go     (code_load_go),
        .code_load_idx    (code_load_idx),
        .code_load_addr   (code_load_addr),
        .code_busy        (code_busy),
        .code_status      (code_status),
        .code_loaded      (code_loaded),
        .ev_code_done     (ev_code_done),
        .ev_code_refused  (ev_code_refused),
        .ev_code_error    (ev_code_error),
        .code_in_use      (code_in_use),
        .rd_req_valid     (code_rd_req_valid),
        .rd_req_ready     (code_rd_req_ready),
        .rd_req_addr      (code_rd_req_addr),
        .rd_req_len       (code_rd_req_len),
        .rd_valid         (code_rd_valid),
        .rd_ready         (code_rd_ready),
        .rd_data          (code_rd_data),
        .rd_last          (code_rd_last),
        .rd_err           (code_rd_err),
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
        .sgn_chk_ok       (sgn_chk_ok),
        .res_req_valid    (res_req_valid),
        .res_req_ready    (res_req_ready),
        .res_req_ctx      (res_req_ctx),
        .res_req_job      (res_req_job),
        .res_req_code     (res_req_code),
        .res_req_rate     (res_req_rate),
        .res_rsp_valid    (res_rsp_valid),
        .res_rsp_entry    (res_rsp_entry),
        .entry_valid      (entry_valid),
        .entry_fillable   (entry_fillable),
        .fill_grant_valid (fill_grant_valid),
        .fill_grant_entry (fill_grant_entry),
        .rel_sched_valid  (rel_sched_valid),
        .rel_sched_entry  (rel_sched_entry),
        .rel_mul_valid    (rel_mul_valid),
        .rel_mul_entry    (rel_mul_entry),
        .launch_valid     (launch_valid),
        .launch_tag       (launch_tag),
        .launch_code      (launch_code),
        .launch_rate      (launch_rate),
        .m_fill_first     (fill_first),
        .m_fill_valid     (fill_valid),
        .m_fill_chips     (fill_chips),
        .spec_en          (spec_en),
        .spec_we          (spec_we),
        .spec_addr        (spec_addr),
        .spec_wdata       (spec_wdata),
        .spec_rdata       (spec_rdata),
        .fill_done_valid  (fill_done_valid),
        .fill_done_entry  (fill_done_entry)
    );

    brq_fold u_fold (
        .clk           (clk),
        .rst_n         (rst_n),
        .cmd_valid     (fold_cmd_valid),
        .cmd_ready     (fold_cmd_ready),
        .cmd_tag       (fold_cmd_tag),
        .cmd_epoch     (fold_cmd_epoch),
        .cmd_span      (fold_cmd_span),
        .cmd_fcw       (fold_cmd_fcw),
        .cmd_sign_en   (fold_cmd_sign_en),
        .cmd_code      (fold_cmd_code),
        .blk_ready     (fold_blk_ready),
        .blk_err       (fold_blk_err),
        .blk_tag       (fold_blk_tag),
        .blk_discard   (fold_blk_discard),
        .kill_valid    (kill_valid),
        .kill_ctx      (kill_ctx),
        .kill_jobs     (kill_jobs),
        .rd_req_valid  (rd_req_valid),
        .rd_req_ready  (rd_req_ready),
        .rd_req_ctx    (rd_req_ctx),
        .rd_req_epoch  (rd_req_epoch),
        .rd_req_span   (rd_req_span),
        .rd_cancel     (rd_cancel),
        .rd_data_valid (rd_data_valid),
        .rd_data_ready (rd_data_ready),
        .rd_data       (rd_data),
        .rd_data_last  (rd_data_last),
        .rd_data_err   (rd_data_err),
        .sign_req_valid(sign_req_valid),
        .sign_req_code (sign_req_code),
        .sign_req_epoch(sign_req_epoch),
        .sign_rsp_valid(sign_rsp_valid),
        .sign_rsp_bit  (sign_rsp_bit),
        .launch_valid  (launch_valid),
        .launch_tag    (launch_tag),
        .m_first       (fold_first),
        .m_valid       (fold_valid),
        .m_tag         (fold_tag),
        .m_data        (fold_data)
    );

    brq_fft u_fft (
        .clk            (clk),
        .rst_n          (rst_n),
        .s_first        (fold_first),
        .s_valid        (fold_valid),
        .s_tag          (fold_tag),
        .s_data         (fold_data),
        .s_fill_first   (fill_first),
        .s_fill_valid   (fill_valid),
        .s_fill_chips   (fill_chips),
        .spec_en        (spec_en),
        .spec_we        (spec_we),
        .spec_addr      (spec_addr),
        .spec_wdata     (spec_wdata),
        .spec_rdata     (spec_rdata),
        .fill_done_valid(fill_done_valid),
        .fill_done_entry(fill_done_entry),
        .rel_mul_valid  (rel_mul_valid),
        .rel_mul_entry  (rel_mul_entry),
        .m_first        (fft_first),
        .m_valid        (fft_valid),
        .m_tag          (fft_tag),
        .m_data         (fft_data)
    );

    brq_ncacc u_ncacc (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_first       (fft_first),
        .s_valid       (fft_valid),
        .s_tag         (fft_tag),
        .s_data        (fft_data),
        .kill_valid    (kill_valid),
        .kill_ctx      (kill_ctx),
        .kill_jobs     (kill_jobs),
        .m_valid       (acc_valid),
        .m_first       (acc_first),
        .m_last        (acc_last),
        .m_tag         (acc_tag),
        .m_data        (acc_data),
        .m_phase       (acc_phase),
        .m_aexp        (acc_aexp),
        .m_sat         (acc_sat),
        .rd_valid      (det_rd_valid),
        .rd_cell       (det_rd_cell),
        .rd_phase      (det_rd_phase),
        .rd_rsp_valid  (det_rd_rsp_valid),
        .rd_rsp_data   (det_rd_rsp_data),
        .blk_done_valid(blk_done_valid),
        .blk_done_tag  (blk_done_tag),
        .scan_first    (cd_scan_first),
        .scan_tag      (cd_scan_tag),
        .bank_rd_valid (cd_bank_rd_valid),
        .bank_rd_cell  (cd_bank_rd_cell),
        .bank_rd_row   (cd_bank_rd_row),
        .bank_rd_data  (cd_bank_rd_data)
    );

    brq_det u_det (
        .clk         (clk),
        .rst_n       (rst_n),
        .s_valid     (acc_valid),
        .s_first     (acc_first),
        .s_last      (acc_last),
        .s_tag       (acc_tag),
        .s_data      (acc_data),
        .s_phase     (acc_phase),
        .s_aexp      (acc_aexp),
        .s_sat       (acc_sat),
        .rd_valid    (det_rd_valid),
        .rd_cell     (det_rd_cell),
        .rd_phase    (det_rd_phase),
        .rd_rsp_valid(det_rd_rsp_valid),
        .rd_rsp_data (det_rd_rsp_data),
        .kill_valid  (kill_valid),
        .kill_ctx    (kill_ctx),
        .kill_jobs   (kill_jobs),
        .m_res_valid (res_valid),
        .m_res_ready (res_ready),
        .m_res_data  (res_data),
        .m_res_last  (res_last),
        .m_res_ctx   (res_ctx),
        .m_res_job   (res_job),
        .m_res_cd    (cd_res_peaks),
        .res_space   (res_space),
        .mean_valid  (cd_mean_valid),
        .mean_ctx    (cd_mean_ctx),
        .mean_job    (cd_mean_job),
        .mean_ord    (cd_mean_ord),
        .mean_value  (cd_mean_value)
    );

    generate
        if (CD_BUILD) begin : g_cd
            brq_cd u_cd (
                .clk             (clk),
                .rst_n           (rst_n),
                .job_valid       (cd_job_valid),
                .job_ctx         (cd_job_ctx),
                .job_job         (cd_job_job),
                .job_state       (cd_job_state),
                .job_k           (cd_job_k),
                .job_cell        (cd_job_cell),
                .job_grid        (cd_job_grid),
                .geo_done_valid  (cd_geo_done_valid),
                .geo_done_ctx    (cd_geo_done_ctx),
                .geo_done_state  (cd_geo_done_state),
                .geo_done_err    (cd_geo_done_err),
                .mean_valid      (cd_mean_valid),
                .mean_ctx        (cd_mean_ctx),
                .mean_job        (cd_mean_job),
                .mean_ord        (cd_mean_ord),
                .mean_value      (cd_mean_value),
                .scan_first      (cd_scan_first),
                .scan_tag        (cd_scan_tag),
                .bank_rd_valid   (cd_bank_rd_valid),
                .bank_rd_cell    (cd_bank_rd_cell),
                .bank_rd_row     (cd_bank_rd_row),
                .bank_rd_data    (cd_bank_rd_data),
                .geo_rd_req_valid(geo_rd_req_valid),
                .geo_rd_req_ready(geo_rd_req_ready),
                .geo_rd_req_addr (geo_rd_req_addr),
                .geo_rd_req_len  (geo_rd_req_len),
                .geo_rd_valid    (geo_rd_valid),
                .geo_rd_ready    (geo_rd_ready),
                .geo_rd_data     (geo_rd_data),
                .geo_rd_last     (geo_rd_last),
                .geo_rd_err      (geo_rd_err),
                .kill_valid      (kill_valid),
                .kill_ctx        (kill_ctx),
                .kill_jobs       (kill_jobs),
                .m_res_valid     (cd_res_valid),
                .m_res_ready     (cd_res_ready),
                .m_res_data      (cd_res_data),
                .m_res_last      (cd_res_last),
                .m_res_ctx       (cd_res_ctx),
                .m_res_job       (cd_res_job)
            );
        end else begin : g_base
            assign cd_bank_rd_valid  = {`BRQ_LANES{1'b0}};
            assign cd_bank_rd_cell   = {SCAN_CELL_W{1'b0}};
            assign cd_bank_rd_row    = {SCAN_ROW_W{1'b0}};
            assign cd_geo_done_valid = 1'b0;
            assign cd_geo_done_ctx   = {`BRQ_CTX_W{1'b0}};
            assign cd_geo_done_state = 1'b0;
            assign cd_geo_done_err   = 1'b0;
            assign cd_res_valid      = 1'b0;
            assign cd_res_data       = {`BRQ_AXI_DW{1'b0}};
            assign cd_res_last       = 1'b0;
            assign cd_res_ctx        = {`BRQ_CTX_W{1'b0}};
            assign cd_res_job        = {`BRQ_JOB_W{1'b0}};
            assign geo_rd_req_valid  = 1'b0;
            assign geo_rd_req_addr   = {`BRQ_AXI_AW{1'b0}};
            assign geo_rd_req_len    = 4'd0;
            assign geo_rd_ready      = 1'b1;
        end
    endgenerate

    brq_sched #(
        .CD_BUILD(CD_BUILD)
    ) u_sched (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctx_enable        (ctx_enable),
        .ctx_drain         (ctx_drain),
        .ctx_abort         (ctx_abort),
        .ctx_weight        (ctx_weight),
        .ctx_region_first  (ctx_region_first),
        .ctx_region_count  (ctx_region_count),
        .dring_base        (dring_base),
        .dring_log2        (dring_log2),
        .dring_head        (dring_head),
        .rring_base        (rring_base),
        .rring_log2        (rring_log2),
        .rring_tail        (rring_tail),
        .ctx_busy          (ctx_busy),
        .ctx_error         (ctx_error),
        .ctx_aborting      (ctx_aborting),
        .ctx_jobs          (ctx_jobs),
        .dring_tail        (dring_tail),
        .rring_head        (rring_head),
        .err_info          (err_info),
        .ev_record         (ev_record),
        .ev_ctx_error      (ev_ctx_error),
        .chk_req_valid     (chk_req_valid),
        .chk_req_ready     (chk_req_ready),
        .chk_req_ctx       (chk_req_ctx),
        .chk_req_epoch     (chk_req_epoch),
        .chk_req_len       (chk_req_len),
        .chk_rsp_valid     (chk_rsp_valid),
        .chk_rsp_window_ok (chk_rsp_window_ok),
        .chk_rsp_capture_ok(chk_rsp_capture_ok),
        .code_loaded       (code_loaded),
        .code_in_use       (code_in_use),
        .sgn_chk_valid     (sgn_chk_valid),
        .sgn_chk_code      (sgn_chk_code),
        .sgn_chk_epoch     (sgn_chk_epoch),
        .sgn_chk_len       (sgn_chk_len),
        .sgn_chk_rsp_valid (sgn_chk_rsp_valid),
        .sgn_chk_ok        (sgn_chk_ok),
        .res_req_valid     (res_req_valid),
        .res_req_ready     (res_req_ready),
        .res_req_ctx       (res_req_ctx),
        .res_req_job       (res_req_job),
        .res_req_code      (res_req_code),
        .res_req_rate      (res_req_rate),
        .res_rsp_valid     (res_rsp_valid),
        .res_rsp_entry     (res_rsp_entry),
        .entry_valid       (entry_valid),
        .entry_fillable    (entry_fillable),
        .fill_grant_valid  (fill_grant_valid),
        .fill_grant_entry  (fill_grant_entry),
        .rel_sched_valid   (rel_sched_valid),
        .rel_sched_entry   (rel_sched_entry),
        .fold_cmd_valid    (fold_cmd_valid),
        .fold_cmd_ready    (fold_cmd_ready),
        .fold_cmd_tag      (fold_cmd_tag),
        .fold_cmd_epoch    (fold_cmd_epoch),
        .fold_cmd_span     (fold_cmd_span),
        .fold_cmd_fcw      (fold_cmd_fcw),
        .fold_cmd_sign_en  (fold_cmd_sign_en),
        .fold_cmd_code     (fold_cmd_code),
        .fold_blk_ready    (fold_blk_ready),
        .fold_blk_err      (fold_blk_err),
        .fold_blk_tag      (fold_blk_tag),
        .fold_blk_discard  (fold_blk_discard),
        .launch_valid      (launch_valid),
        .launch_tag        (launch_tag),
        .launch_code       (launch_code),
        .launch_rate       (launch_rate),
        .kill_valid        (kill_valid),
        .kill_ctx          (kill_ctx),
        .kill_jobs         (kill_jobs),
        .blk_done_valid    (blk_done_valid),
        .blk_done_tag      (blk_done_tag),
        .res_valid         (res_valid),
        .res_ready         (res_ready),
        .res_data          (res_data),
        .res_last          (res_last),
        .res_ctx           (res_ctx),
        .res_job           (res_job),
        .res_space         (res_space),
        .res_cd            (cd_res_peaks),
        .cd_job_valid      (cd_job_valid),
        .cd_job_ctx        (cd_job_ctx),
        .cd_job_job        (cd_job_job),
        .cd_job_state      (cd_job_state),
        .cd_job_k          (cd_job_k),
        .cd_job_cell       (cd_job_cell),
        .cd_job_grid       (cd_job_grid),
        .geo_done_valid    (cd_geo_done_valid),
        .geo_done_ctx      (cd_geo_done_ctx),
        .geo_done_state    (cd_geo_done_state),
        .geo_done_err      (cd_geo_done_err),
        .cd_res_valid      (cd_res_valid),
        .cd_res_ready      (cd_res_ready),
        .cd_res_data       (cd_res_data),
        .cd_res_last       (cd_res_last),
        .cd_res_ctx        (cd_res_ctx),
        .cd_res_job        (cd_res_job),
        .scan_first        (cd_scan_first),
        .scan_tag          (cd_scan_tag),
        .desc_rd_req_valid (desc_rd_req_valid),
        .desc_rd_req_ready (desc_rd_req_ready),
        .desc_rd_req_addr  (desc_rd_req_addr),
        .desc_rd_req_len   (desc_rd_req_len),
        .desc_rd_valid     (desc_rd_valid),
        .desc_rd_ready     (desc_rd_ready),
        .desc_rd_data      (desc_rd_data),
        .desc_rd_last      (desc_rd_last),
        .desc_rd_err       (desc_rd_err),
        .wr_req_valid      (wr_req_valid),
        .wr_req_ready      (wr_req_ready),
        .wr_req_addr       (wr_req_addr),
        .wr_req_len        (wr_req_len),
        .wr_data_valid     (wr_data_valid),
        .wr_data_ready     (wr_data_ready),
        .wr_data           (wr_data),
        .wr_data_last      (wr_data_last),
        .wr_done_valid     (wr_done_valid),
        .wr_done_err       (wr_done_err)
    );

    brq_axim u_axim (
        .clk          (clk),
        .rst_n        (rst_n),
        .rd0_req_valid(desc_rd_req_valid),
        .rd0_req_ready(desc_rd_req_ready),
        .rd0_req_addr (desc_rd_req_addr),
        .rd0_req_len  (desc_rd_req_len),
        .rd0_valid    (desc_rd_valid),
        .rd0_ready    (desc_rd_ready),
        .rd0_data     (desc_rd_data),
        .rd0_last     (desc_rd_last),
        .rd0_err      (desc_rd_err),
        .rd1_req_valid(code_rd_req_valid),
        .rd1_req_ready(code_rd_req_ready),
        .rd1_req_addr (code_rd_req_addr),
        .rd1_req_len  (code_rd_req_len),
        .rd1_valid    (code_rd_valid),
        .rd1_ready    (code_rd_ready),
        .rd1_data     (code_rd_data),
        .rd1_last     (code_rd_last),
        .rd1_err      (code_rd_err),
        .rd2_req_valid(geo_rd_req_valid),
        .rd2_req_ready(geo_rd_req_ready),
        .rd2_req_addr (geo_rd_req_addr),
        .rd2_req_len  (geo_rd_req_len),
        .rd2_valid    (geo_rd_valid),
        .rd2_ready    (geo_rd_ready),
        .rd2_data     (geo_rd_data),
        .rd2_last     (geo_rd_last),
        .rd2_err      (geo_rd_err),
        .wr_req_valid (wr_req_valid),
        .wr_req_ready (wr_req_ready),
        .wr_req_addr  (wr_req_addr),
        .wr_req_len   (wr_req_len),
        .wr_data_valid(wr_data_valid),
        .wr_data_ready(wr_data_ready),
        .wr_data      (wr_data),
        .wr_data_last (wr_data_last),
        .wr_done_valid(wr_done_valid),
        .wr_done_err  (wr_done_err),
        .m_axi_awid   (m_axi_awid),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bid    (m_axi_bid),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready),
        .m_axi_arid   (m_axi_arid),
        .m_axi_araddr (m_axi_araddr),
        .m_axi_arlen  (m_axi_arlen),
        .m_axi_arsize (m_axi_arsize),
        .m_axi_arburst(m_axi_arburst),
        .m_axi_arvalid(m_axi_arvalid),
        .m_axi_arready(m_axi_arready),
        .m_axi_rid    (m_axi_rid),
        .m_axi_rdata  (m_axi_rdata),
        .m_axi_rresp  (m_axi_rresp),
        .m_axi_rlast  (m_axi_rlast),
        .m_axi_rvalid (m_axi_rvalid),
        .m_axi_rready (m_axi_rready)
    );

endmodule

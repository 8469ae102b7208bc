// Snapshot capture, stamps, span checks and ring reads
`include "brq_defs.vh"

module brq_snap (
    input wire clk,
    input wire rst_n,

    // SAMPLE STREAM
    input  wire [`BRQ_BEAT_W-1:0] s_axis_tdata,
    input  wire                   s_axis_tuser,
    input  wire                   s_axis_tvalid,
    output wire                   s_axis_tready,

    // CAPTURE CONTROL AND STATUS
    input  wire                      cap_start,
    input  wire                      cap_stop,
    input  wire                      cap_mode,
    input  wire [              15:0] cap_count,
    input  wire [  `BRQ_EPOCH_W-1:0] cap_epoch,
    input  wire                      cap_dropped_clr,
    input  wire                      cap_slips_clr,
    output wire                      cap_running,
    output wire                      cap_overflow,
    output wire                      cap_aligned,
    output wire [  `BRQ_EPOCH_W-1:0] cap_cur_epoch,
    output wire [              31:0] cap_dropped,
    output wire [              31:0] cap_slips,
    output wire                      ev_cap_overflow,
    output wire                      ev_cap_slip,
    output wire                      ev_cap_done,
    input  wire [`BRQ_RING_MS_W-1:0] stamp_rd_idx,
    output wire [  `BRQ_EPOCH_W+1:0] stamp_rd_data,

    // CONTEXTS
    input wire [               `BRQ_NCTX-1:0] ctx_enable,
    input wire [               `BRQ_NCTX-1:0] ctx_busy,
    input wire [  `BRQ_NCTX*`BRQ_EPOCH_W-1:0] ctx_win_start,
    input wire [`BRQ_NCTX*`BRQ_WIN_LEN_W-1:0] ctx_win_len,

    // SPAN CHECK
    input  wire                      chk_req_valid,
    output wire                      chk_req_ready,
    input  wire [    `BRQ_CTX_W-1:0] chk_req_ctx,
    input  wire [  `BRQ_EPOCH_W-1:0] chk_req_epoch,
    input  wire [`BRQ_WIN_LEN_W-1:0] chk_req_len,
    output wire                      chk_rsp_valid,
    output wire                      chk_rsp_window_ok,
    output wire                      chk_rsp_capture_ok,

    // RING READ
    input  wire                        rd_req_valid,
    output wire                        rd_req_ready,
    input  wire [      `BRQ_CTX_W-1:0] rd_req_ctx,
    input  wire [    `BRQ_EPOCH_W-1:0] rd_req_epoch,
    input  wire [     `BRQ_SPAN_W-1:0] rd_req_span,
    input  wire                        rd_cancel,
    output wire                        rd_data_valid,
    input  wire                        rd_data_ready,
    output wire [`BRQ_RING_WORD_W-1:0] rd_data,
    output wire                        rd_data_last,
    output wire                        rd_data_err
);

    localparam NCTX = `BRQ_NCTX;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam LEN_W = `BRQ_WIN_LEN_W;
    localparam RING_MS = `BRQ_RING_MS;
    localparam RING_W = `BRQ_RING_MS_W;
    localparam BEAT_W = `BRQ_BEAT_W;
    localparam WORD_W = `BRQ_RING_WORD_W;
    localparam AW = `BRQ_RING_AW;
    localparam BEATS_PER_WORD = WORD_W / BEAT_W;
    localparam LANE_W = $clog2(BEATS_PER_WORD);
    localparam BEAT_IDX_W = $clog2(`BRQ_BEATS_PER_MS);
    localparam COUNT_W = BEAT_IDX_W + 1;
    localparam [COUNT_W-1:0] MS_BEATS = `BRQ_BEATS_PER_MS;
    localparam [COUNT_W-1:0] MS_LAST_BEAT = MS_BEATS - 1'b1;
    localparam [LANE_W-1:0] WORD_LAST_LANE = {LANE_W{1'b1}};
    localparam DELAY = 4;  // input stages ahead of the capture

    localparam [1:0] CAP_IDLE = 2'd0;
    localparam [1:0] CAP_ARMED = 2'd1;
    localparam [1:0] CAP_RUN = 2'd2;
    localparam [1:0] CAP_OVERFLOW = 2'd3;

    // The stream is accepted in every cycle out of reset, including the first one after it.
    assign s_axis_tready = rst_n;

    // INPUT DELAY
    // Beats and commands wait DELAY cycles, so the pin look-ahead has seen a new start epoch
    // before the first beat of the run reaches the capture.
    reg [       DELAY-1:0] pipe_valid_reg;
    reg [       DELAY-1:0] pipe_user_reg;
    reg [       DELAY-1:0] pipe_start_reg;
    reg [       DELAY-1:0] pipe_stop_reg;
    reg [DELAY*BEAT_W-1:0] pipe_data_reg;
    reg                    pend_mode_reg;
    reg [            15:0] pend_count_reg;
    reg [     EPOCH_W-1:0] pend_epoch_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pipe_valid_reg <= {DELAY{1'b0}};
            pipe_user_reg  <= {DELAY{1'b0}};
            pipe_start_reg <= {DELAY{1'b0}};
            pipe_stop_reg  <= {DELAY{1'b0}};
            pend_mode_reg  <= 1'b0;
            pend_count_reg <= 16'd0;
            pend_epoch_reg <= {EPOCH_W{1'b0}};
        end else begin
            pipe_valid_reg <= {pipe_valid_reg[DELAY-2:0], s_axis_tvalid};
            pipe_user_reg  <= {pipe_user_reg[DELAY-2:0], s_axis_tuser};
            pipe_start_reg <= {pipe_start_reg[DELAY-2:0], cap_start};
            pipe_stop_reg  <= {pipe_stop_reg[DELAY-2:0], cap_stop};
            if (cap_start) begin
                pend_mode_reg  <= cap_mode;
                pend_count_reg <= cap_count;
                pend_epoch_reg <= cap_epoch;
            end
        end
    end

    always @(posedge clk) begin
        pipe_data_reg <= {pipe_data_reg[0+:(DELAY-1)*BEAT_W], s_axis_tdata};
    end

    wire                    beat_valid = pipe_valid_reg[DELAY-1];
    wire                    beat_user = pipe_user_reg[DELAY-1];
    wire [      BEAT_W-1:0] beat_data = pipe_data_reg[(DELAY-1)*BEAT_W+:BEAT_W];
    wire                    cmd_start = pipe_start_reg[DELAY-1];
    wire                    cmd_stop = pipe_stop_reg[DELAY-1];
    wire                    start_ahead = |pipe_start_reg[DELAY-2:0];
    wire                    start_next = pipe_start_reg[DELAY-2];

    // WINDOW ENDS
    reg  [NCTX*EPOCH_W-1:0] win_end_reg;
    reg  [        NCTX-1:0] win_wrap_reg;

    genvar ctx_index;
    generate
        for (ctx_index = 0; ctx_index < NCTX; ctx_index = ctx_index + 1) begin : g_window
            wire [EPOCH_W:0] window_end = {1'b0, ctx_win_start[ctx_index*EPOCH_W+:EPOCH_W]}
                + {{(EPOCH_W + 1 - LEN_W) {1'b0}}, ctx_win_len[ctx_index*LEN_W+:LEN_W]};
            always @(posedge clk) begin
                if (!rst_n) begin
                    win_end_reg[ctx_index*EPOCH_W+:EPOCH_W] <= {EPOCH_W{1'b0}};
                    win_wrap_reg[ctx_index]                 <= 1'b0;
                end else begin
                    win_end_reg[ctx_index*EPOCH_W+:EPOCH_W] <= window_end[EPOCH_W-1:0];
                    win_wrap_reg[ctx_index]                 <= window_end[EPOCH_W];
                end
            end
        end
    endgenerate

    // CAPTURE STATE
    reg [1:0] state_reg;
    reg [EPOCH_W-1:0] cur_epoch_reg;  // epoch being written
    reg [EPOCH_W-1:0] look_epoch_reg;  // epoch of the next millisecond start
    reg [COUNT_W-1:0] beat_count_reg;  // beats of the current millisecond so far
    reg marked_reg;  // current millisecond began on a mark
    reg mode_reg;
    reg stopping_reg;  // stop waiting for the next beat
    reg [15:0] left_reg;  // milliseconds left in count mode
    reg [WORD_W-1:0] word_reg;

    // The compares on the counts are kept as flags beside them, which keeps the beat
    // decisions short ahead of their wide fan-out.
    reg ms_full_reg;  // beat_count_reg == MS_BEATS
    reg count_last_reg;  // beat_count_reg == MS_LAST_BEAT
    reg left_last_reg;  // left_reg[15:1] == 0

    // The state that a beat of this cycle sees is found a cycle ahead from the commands in
    // the input delay. Every use of armed and running is qualified by a beat.
    reg beat_armed_reg;
    reg beat_running_reg;

    // STAMPS
    reg [RING_MS-1:0] stamp_valid_reg;
    reg [RING_MS-1:0] stamp_written_reg;
    reg [RING_MS*EPOCH_W-1:0] stamp_epoch_reg;

    wire pin_pinned;
    wire pin_fresh;

    // COMMANDS
    // A command is applied before the beat of the same cycle, and start and stop together
    // re-arm. A stop is held until the next beat, which it discards, so the status keeps
    // running until then.
    wire stop_pending = (stopping_reg || cmd_stop) && !cmd_start;
    wire stop_now = stop_pending && beat_valid;
    wire [1:0] state_cmd = cmd_start ? CAP_ARMED : (stop_now ? CAP_IDLE : state_reg);
    wire armed = beat_armed_reg;
    wire running = beat_running_reg;
    wire overflowed = state_cmd == CAP_OVERFLOW;

    // BEAT DECISIONS
    wire ms_full = ms_full_reg;
    wire early = beat_valid && running && beat_user && !ms_full;
    wire unmarked_start = beat_valid && running && ms_full && !beat_user;
    wire last_beat = beat_valid && running && !ms_full && !beat_user && count_last_reg;
    wire ms_end = early || last_beat;
    wire count_done = ms_end && mode_reg && left_last_reg;

    // The look-ahead holds the start epoch by the time the start arrives. Two starts within
    // three cycles leave it refilling, and a first mark then waits until it is fresh.
    wire first_mark = beat_valid && armed && beat_user && pin_fresh;
    wire run_start = beat_valid && running && (ms_full || (early && !count_done));
    wire start_ms = first_mark || run_start;
    wire go_overflow = start_ms && pin_pinned;
    wire begin_ms = start_ms && !pin_pinned;
    wire [EPOCH_W-1:0] start_epoch = look_epoch_reg;
    wire [RING_W-1:0] start_slot = start_epoch[RING_W-1:0];
    wire [RING_W-1:0] cur_slot = cur_epoch_reg[RING_W-1:0];

    wire slip = early || unmarked_start;
    wire drop = beat_valid && (overflowed || go_overflow);
    wire write_beat = begin_ms || (beat_valid && running && !ms_full && !beat_user);
    wire [BEAT_IDX_W-1:0] beat_index = begin_ms ? {BEAT_IDX_W{1'b0}}
                                                : beat_count_reg[BEAT_IDX_W-1:0];
    wire [LANE_W-1:0] beat_lane = beat_index[LANE_W-1:0];
    // The last beat of a word never starts a millisecond, so the write decision leaves the
    // start decision out and stays short ahead of the ring read sequencer.
    wire word_we = beat_valid && running && !ms_full && !beat_user
        && beat_count_reg[LANE_W-1:0] == WORD_LAST_LANE;

    // STATE
    reg [1:0] state_next;

    always @(*) begin
        state_next = state_cmd;
        if (go_overflow) begin
            state_next = CAP_OVERFLOW;
        end else if (begin_ms) begin
            state_next = CAP_RUN;
        end else if (count_done) begin
            state_next = CAP_IDLE;
        end
    end

    // LOOK-AHEAD EPOCH
    // The look-ahead takes the start epoch one cycle before the start reaches the capture. A
    // start written while an earlier one is still refilling the stages counts as a jump.
    wire start_jump = cap_start && start_ahead;
    reg [EPOCH_W-1:0] look_next;

    always @(*) begin
        if (start_next) begin
            look_next = pend_epoch_reg;
        end else if (begin_ms) begin
            look_next = start_epoch + 1'b1;
        end else begin
            look_next = look_epoch_reg;
        end
    end

    wire stopping_next = stop_pending && !beat_valid && state_reg != CAP_IDLE;
    wire hold_next = !stopping_next && !pipe_stop_reg[DELAY-2];

    always @(posedge clk) begin
        if (!rst_n) begin
            beat_armed_reg   <= 1'b0;
            beat_running_reg <= 1'b0;
        end else begin
            beat_armed_reg   <= pipe_start_reg[DELAY-2] || (hold_next && state_next == CAP_ARMED);
            beat_running_reg <= !pipe_start_reg[DELAY-2] && hold_next && state_next == CAP_RUN;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg      <= CAP_IDLE;
            cur_epoch_reg  <= {EPOCH_W{1'b0}};
            look_epoch_reg <= {EPOCH_W{1'b0}};
            beat_count_reg <= {COUNT_W{1'b0}};
            marked_reg     <= 1'b0;
            mode_reg       <= 1'b0;
            left_reg       <= 16'd0;
            stopping_reg   <= 1'b0;
            ms_full_reg    <= 1'b0;
            count_last_reg <= 1'b0;
            left_last_reg  <= 1'b1;
        end else begin
            state_reg      <= state_next;
            look_epoch_reg <= look_next;
            stopping_reg   <= stopping_next;

            if (cmd_start) begin
                cur_epoch_reg  <= pend_epoch_reg;
                beat_count_reg <= {COUNT_W{1'b0}};
                marked_reg     <= 1'b0;
                mode_reg       <= pend_mode_reg;
                left_reg       <= pend_count_reg;
                ms_full_reg    <= 1'b0;
                count_last_reg <= 1'b0;
                left_last_reg  <= pend_count_reg[15:1] == 15'd0;
            end

            if (begin_ms) begin
                cur_epoch_reg  <= start_epoch;
                beat_count_reg <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
                marked_reg     <= beat_user;
                ms_full_reg    <= 1'b0;
                count_last_reg <= 1'b0;
            end else if (write_beat) begin
                beat_count_reg <= beat_count_reg + 1'b1;
                ms_full_reg    <= count_last_reg;
                count_last_reg <= beat_count_reg == MS_LAST_BEAT - 1'b1;
            end

            if (ms_end && !count_done) begin
                left_reg      <= left_reg - 1'b1;
                left_last_reg <= left_reg == 16'd1 || left_reg == 16'd2;
            end
        end
    end

    // WORD ASSEMBLY
    always @(posedge clk) begin
        if (write_beat) begin
            word_reg[beat_lane*BEAT_W+:BEAT_W] <= beat_data;
        end
    end

    // STAMP UPDATES
    // A new millisecond clears its stamp at the first beat, and the 512th beat stamps it.
    always @(posedge clk) begin
        if (!rst_n) begin
            stamp_valid_reg   <= {RING_MS{1'b0}};
            stamp_written_reg <= {RING_MS{1'b0}};
            stamp_epoch_reg   <= {(RING_MS * EPOCH_W) {1'b0}};
        end else if (begin_ms) begin
            stamp_valid_reg[start_slot]                  <= 1'b0;
            stamp_written_reg[start_slot]                <= 1'b0;
            stamp_epoch_reg[start_slot*EPOCH_W+:EPOCH_W] <= start_epoch;
        end else if (last_beat) begin
            stamp_valid_reg[cur_slot]   <= marked_reg;
            stamp_written_reg[cur_slot] <= 1'b1;
        end
    end

    reg [EPOCH_W+1:0] stamp_rd_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stamp_rd_reg <= {EPOCH_W + 2{1'b0}};
        end else begin
            stamp_rd_reg <= {
                stamp_written_reg[stamp_rd_idx],
                stamp_valid_reg[stamp_rd_idx],
                stamp_epoch_reg[stamp_rd_idx*EPOCH_W+:EPOCH_W]
            };
        end
    end

    // PIN LOOK-AHEAD
    // The pin reads four stamps from the start slot while a start waits in the input delay,
    // and else from the slot of the next epoch. Each read slot is a register of its own,
    // because it selects among all the stamps. The epoch select of each read takes four more
    // copies, one for each four bits, which are marked keep so that synthesis does not merge
    // them.
    //
    // Both candidates of each read slot are formed ahead, and the millisecond start picks one
    // at the registers. Each read decides the step from a copy of the pin of its own, which
    // keeps the 28 selects off begin_ms.
    localparam PIN_COPIES = 4;

    // The pin takes the beat from a copy of its own, and the millisecond start and end as
    // they would be with a beat, so the beat selects late among values formed ahead. The
    // copy is marked keep so that synthesis does not merge it with the input delay.
    reg pin_beat_reg;

    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            pin_beat_reg <= 1'b0;
        end else begin
            pin_beat_reg <= pipe_valid_reg[DELAY-2];
        end
    end

    wire beat_early = running && beat_user && !ms_full;
    wire beat_last = running && !ms_full && !beat_user && count_last_reg;
    wire beat_count_done = (beat_early || beat_last) && mode_reg && left_last_reg;
    wire beat_start_ms = (armed && beat_user && pin_fresh)
        || (running && (ms_full || (beat_early && !beat_count_done)));

    wire [DELAY-2:0] start_queue_next = {pipe_start_reg[DELAY-3:0], cap_start};
    wire [RING_W-1:0] start_slot_next = cap_start ? cap_epoch[RING_W-1:0]
                                                  : pend_epoch_reg[RING_W-1:0];
    wire restart_next = |start_queue_next || start_next;
    wire [RING_W-1:0] hold_slot_next = |start_queue_next ? start_slot_next
        : (start_next ? pend_epoch_reg[RING_W-1:0] : look_epoch_reg[RING_W-1:0]);
    wire [3:0] pin_pinned_copies;
    reg [4*RING_W-1:0] read_slot_next;
    reg [4*RING_W-1:0] pin_slot_reg;
    reg [4*PIN_COPIES*RING_W-1:0] pin_copy_reg;

    genvar read_index;
    generate
        for (read_index = 0; read_index < 4; read_index = read_index + 1) begin : g_pin_slot
            wire [RING_W-1:0] hold_slot = hold_slot_next + read_index[RING_W-1:0];
            wire [RING_W-1:0] step_slot = look_epoch_reg[RING_W-1:0] + read_index[RING_W-1:0]
                + 1'b1;
            wire step = start_ms && !pin_pinned_copies[read_index] && !restart_next;

            always @(*) begin
                read_slot_next[read_index*RING_W+:RING_W] = step ? step_slot : hold_slot;
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    pin_slot_reg[read_index*RING_W+:RING_W] <= read_index[RING_W-1:0];
                end else begin
                    pin_slot_reg[read_index*RING_W+:RING_W] <=
                        read_slot_next[read_index*RING_W+:RING_W];
                end
            end

            (* keep *)
            always @(posedge clk) begin
                if (!rst_n) begin
                    pin_copy_reg[read_index*PIN_COPIES*RING_W+:PIN_COPIES*RING_W] <=
                        {PIN_COPIES{read_index[RING_W-1:0]}};
                end else begin
                    pin_copy_reg[read_index*PIN_COPIES*RING_W+:PIN_COPIES*RING_W] <=
                        {PIN_COPIES{read_slot_next[read_index*RING_W+:RING_W]}};
                end
            end
        end
    endgenerate

    brq_snap_pin #(
        .COPIES(PIN_COPIES)
    ) u_pin (
        .clk          (clk),
        .rst_n        (rst_n),
        .read_slots   (pin_slot_reg),
        .read_copies  (pin_copy_reg),
        .beat         (pin_beat_reg),
        .beat_start   (beat_start_ms),
        .beat_end     (beat_last),
        .jump         (start_jump),
        .start_queue  (pipe_start_reg[DELAY-2:0]),
        .start_slot   (start_slot),
        .end_slot     (cur_slot),
        .ctx_active   (ctx_enable | ctx_busy),
        .win_start    (ctx_win_start),
        .win_end      (win_end_reg),
        .win_wrap     (win_wrap_reg),
        .stamp_written(stamp_written_reg),
        .stamp_epoch  (stamp_epoch_reg),
        .pinned       (pin_pinned),
        .pinned_copies(pin_pinned_copies),
        .fresh        (pin_fresh)
    );

    // COUNTERS AND EVENTS
    brq_snap_counter u_dropped (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(cap_dropped_clr),
        .inc  (drop),
        .count(cap_dropped)
    );

    brq_snap_counter u_slips (
        .clk  (clk),
        .rst_n(rst_n),
        .clear(cap_slips_clr),
        .inc  (slip),
        .count(cap_slips)
    );

    reg ev_overflow_reg;
    reg ev_slip_reg;
    reg ev_done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ev_overflow_reg <= 1'b0;
            ev_slip_reg     <= 1'b0;
            ev_done_reg     <= 1'b0;
        end else begin
            ev_overflow_reg <= go_overflow;
            ev_slip_reg     <= slip;
            ev_done_reg     <= count_done;
        end
    end

    // STATUS
    // A start still in the input delay already reads as armed at its epoch, because the host
    // may read the status right after the write.
    wire start_waiting = |pipe_start_reg;

    assign cap_running     = start_waiting || state_reg == CAP_ARMED || state_reg == CAP_RUN;
    assign cap_overflow    = !start_waiting && state_reg == CAP_OVERFLOW;
    assign cap_aligned     = !start_waiting && state_reg == CAP_RUN && marked_reg;
    assign cap_cur_epoch   = start_waiting ? pend_epoch_reg : cur_epoch_reg;
    assign ev_cap_overflow = ev_overflow_reg;
    assign ev_cap_slip     = ev_slip_reg;
    assign ev_cap_done     = ev_done_reg;
    assign stamp_rd_data   = stamp_rd_reg;

    // SPAN CHECK FOR VALIDATION
    wire               unused_chk_epoch;
    wire [EPOCH_W-1:0] chk_rsp_epoch;
    wire [  LEN_W-1:0] chk_rsp_len;

    brq_snap_span u_chk (
        .clk           (clk),
        .rst_n         (rst_n),
        .cancel        (1'b0),
        .req_valid     (chk_req_valid),
        .req_ready     (chk_req_ready),
        .req_ctx       (chk_req_ctx),
        .req_epoch     (chk_req_epoch),
        .req_len       (chk_req_len),
        .win_start     (ctx_win_start),
        .win_end       (win_end_reg),
        .win_wrap      (win_wrap_reg),
        .stamp_valid   (stamp_valid_reg),
        .stamp_epoch   (stamp_epoch_reg),
        .rsp_valid     (chk_rsp_valid),
        .rsp_ready     (1'b1),
        .rsp_window_ok (chk_rsp_window_ok),
        .rsp_capture_ok(chk_rsp_capture_ok),
        .rsp_epoch     (chk_rsp_epoch),
        .rsp_len       (chk_rsp_len)
    );

    assign unused_chk_epoch = ^{chk_rsp_epoch, chk_rsp_len};

    // SPAN CHECK FOR RING READS
    wire               span_valid;
    wire               span_ready;
    wire               span_window_ok;
    wire               span_capture_ok;
    wire [EPOCH_W-1:0] span_epoch;
    wire [  LEN_W-1:0] span_len;

    brq_snap_span u_rd_span (
        .clk           (clk),
        .rst_n         (rst_n),
        .cancel        (rd_cancel),
        .req_valid     (rd_req_valid),
        .req_ready     (rd_req_ready),
        .req_ctx       (rd_req_ctx),
        .req_epoch     (rd_req_epoch),
        .req_len       ({{(LEN_W - `BRQ_SPAN_W) {1'b0}}, rd_req_span}),
        .win_start     (ctx_win_start),
        .win_end       (win_end_reg),
        .win_wrap      (win_wrap_reg),
        .stamp_valid   (stamp_valid_reg),
        .stamp_epoch   (stamp_epoch_reg),
        .rsp_valid     (span_valid),
        .rsp_ready     (span_ready),
        .rsp_window_ok (span_window_ok),
        .rsp_capture_ok(span_capture_ok),
        .rsp_epoch     (span_epoch),
        .rsp_len       (span_len)
    );

    // RING READS
    wire              unused_span_epoch = ^span_epoch[EPOCH_W-1:RING_W];
    wire              ram_rd;
    wire [    AW-1:0] rd_addr;
    wire [WORD_W-1:0] ram_rdata;

    brq_snap_read u_read (
        .clk       (clk),
        .rst_n     (rst_n),
        .cancel    (rd_cancel),
        .span_valid(span_valid),
        .span_ready(span_ready),
        .span_ok   (span_window_ok && span_capture_ok),
        .span_slot (span_epoch[RING_W-1:0]),
        .span_len  (span_len),
        .port_busy (word_we),
        .ram_rd    (ram_rd),
        .ram_addr  (rd_addr),
        .ram_rdata (ram_rdata),
        .m_valid   (rd_data_valid),
        .m_ready   (rd_data_ready),
        .m_data    (rd_data),
        .m_last    (rd_data_last),
        .m_err     (rd_data_err)
    );

    // SNAPSHOT RING
    // Capture writes win the single port. The port is registered, so that only registers
    // drive the macro pins, and a word is written in the cycle after its sixteenth beat.
    // The next beat changes only lane 0 of word_reg, at the edge that writes the word.
    reg          ring_en_reg;
    reg          ring_we_reg;
    reg [AW-1:0] ring_addr_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ring_en_reg <= 1'b0;
        end else begin
            ring_en_reg <= word_we || ram_rd;
        end
    end

    always @(posedge clk) begin
        ring_we_reg   <= word_we;
        ring_addr_reg <= word_we ? {cur_slot, beat_index[BEAT_IDX_W-1:LANE_W]} : rd_addr;
    end

    brq_ram_sp #(
        .DEPTH(1 << AW),
        .WIDTH(WORD_W)
    ) u_ring (
        .clk  (clk),
        .en   (ring_en_reg),
        .we   (ring_we_reg),
        .addr (ring_addr_reg),
        .wdata(word_reg),
        .rdata(ram_rdata)
    );

endmodule

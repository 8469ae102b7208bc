// Fold: command queue, ring reads, sign lookups, two fold buffers and the chain source
`include "brq_defs.vh"

module brq_fold (
    input wire clk,
    input wire rst_n,

    // COMMANDS
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [  `BRQ_TAG_W-1:0] cmd_tag,
    input  wire [`BRQ_EPOCH_W-1:0] cmd_epoch,
    input  wire [ `BRQ_SPAN_W-1:0] cmd_span,
    input  wire [  `BRQ_FCW_W-1:0] cmd_fcw,
    input  wire                    cmd_sign_en,
    input  wire [ `BRQ_CODE_W-1:0] cmd_code,

    // HEAD BLOCK
    output wire                  blk_ready,
    output wire                  blk_err,
    output wire [`BRQ_TAG_W-1:0] blk_tag,
    input  wire                  blk_discard,

    // KILL
    input wire                  kill_valid,
    input wire [`BRQ_CTX_W-1:0] kill_ctx,
    input wire [ `BRQ_NJOB-1:0] kill_jobs,

    // RING READ
    output wire                        rd_req_valid,
    input  wire                        rd_req_ready,
    output wire [      `BRQ_CTX_W-1:0] rd_req_ctx,
    output wire [    `BRQ_EPOCH_W-1:0] rd_req_epoch,
    output wire [     `BRQ_SPAN_W-1:0] rd_req_span,
    output wire                        rd_cancel,
    input  wire                        rd_data_valid,
    output wire                        rd_data_ready,
    input  wire [`BRQ_RING_WORD_W-1:0] rd_data,
    input  wire                        rd_data_last,
    input  wire                        rd_data_err,

    // SIGN LOOKUP
    output wire                    sign_req_valid,
    output wire [ `BRQ_CODE_W-1:0] sign_req_code,
    output wire [`BRQ_EPOCH_W-1:0] sign_req_epoch,
    input  wire                    sign_rsp_valid,
    input  wire                    sign_rsp_bit,

    // SLOT LAUNCH
    input wire                  launch_valid,
    input wire [`BRQ_TAG_W-1:0] launch_tag,

    // CHAIN STREAM
    output wire                        m_first,
    output wire                        m_valid,
    output wire [      `BRQ_TAG_W-1:0] m_tag,
    output wire [`BRQ_LANE_DATA_W-1:0] m_data
);

    localparam TAG_W = `BRQ_TAG_W;
    localparam EPOCH_W = `BRQ_EPOCH_W;
    localparam SPAN_W = `BRQ_SPAN_W;
    localparam FCW_W = `BRQ_FCW_W;
    localparam CODE_W = `BRQ_CODE_W;
    localparam CTX_W = `BRQ_CTX_W;
    localparam JOB_W = `BRQ_JOB_W;
    localparam NJOB = `BRQ_NJOB;
    localparam KILL_W = 1 + CTX_W + NJOB;
    localparam EXP_W = `BRQ_EXP_W;
    localparam SPAN_SLOTS = 1 << SPAN_W;
    localparam NENT = 4;  // command slots
    localparam ENT_W = 2;
    localparam [NENT-1:0] ONE_HOT = {{(NENT - 1) {1'b0}}, 1'b1};
    localparam ROW_W = `BRQ_FOLD_ROWS_AW;
    localparam BUF_W = `BRQ_FOLD_ROW_W;
    localparam WORDS_W = ROW_W - 1;  // ring words of one millisecond, as a power of two
    localparam QUARTER_W = `BRQ_QUARTER_W;
    localparam WIPED_W = `BRQ_WIPE_LANES * `BRQ_WIPE_W;

    // SIDEBAND OF A QUARTER WORD
    localparam SIDE_ROW = 0;
    localparam SIDE_HALF = ROW_W;
    localparam SIDE_FIRST = ROW_W + 1;
    localparam SIDE_LAST = ROW_W + 2;
    localparam SIDE_SIGMA = ROW_W + 3;
    localparam SIDE_END = ROW_W + 4;
    localparam SIDE_W = ROW_W + 5;

    // COMMAND SLOTS
    // Commands are kept in arrival order around the ring, starting at the slot after the last
    // one allocated. A kill leaves holes, which the order skips.
    reg [NENT-1:0] ent_valid_reg;
    reg [NENT-1:0] ent_requested_reg;  // ring read requested
    reg [NENT-1:0] ent_done_reg;  // folded, or refused by the ring
    reg [NENT-1:0] ent_err_reg;
    reg [NENT-1:0] ent_buf_reg;
    reg [NENT-1:0] ent_sign_en_reg;

    reg [  TAG_W-1:0] ent_tag_reg  [0:NENT-1];
    reg [EPOCH_W-1:0] ent_epoch_reg[0:NENT-1];
    reg [ SPAN_W-1:0] ent_span_reg [0:NENT-1];
    reg [  FCW_W-1:0] ent_fcw_reg  [0:NENT-1];
    reg [ CODE_W-1:0] ent_code_reg [0:NENT-1];
    reg [  EXP_W-1:0] ent_sf_reg   [0:NENT-1];

    reg [ENT_W-1:0] tail_reg;

    function [ENT_W:0] oldest;
        input [NENT-1:0] mask;
        input [ENT_W-1:0] from;
        integer             step;
        reg     [ENT_W-1:0] slot;
        begin
            oldest = {1'b0, {ENT_W{1'b0}}};
            for (step = NENT - 1; step >= 0; step = step - 1) begin
                slot = from + step[ENT_W-1:0];
                if (mask[slot]) begin
                    oldest = {1'b1, slot};
                end
            end
        end
    endfunction

    // The head is found in the queue state of the next cycle and kept in registers, so that the
    // head block outputs, which the scheduler's discard and failure marks wait for, start at
    // registers.
    reg              head_found_reg;
    reg  [ENT_W-1:0] head_reg;
    wire [  ENT_W:0] read_pick = oldest(ent_valid_reg & ~ent_requested_reg, tail_reg);
    wire             head_found = head_found_reg;
    wire [ENT_W-1:0] head = head_reg;
    wire             head_done = head_found && ent_done_reg[head];
    wire             head_err = head_found && ent_err_reg[head];

    // PREFETCH AND READOUT STATE
    reg              pre_pending_reg;
    reg  [ENT_W-1:0] pre_ent_reg;
    reg              pre_buf_reg;
    reg              first_valid_reg;
    reg  [ENT_W-1:0] first_ent_reg;
    wire             pre_done;
    wire             pre_busy;
    wire             head_prefetched = first_valid_reg && first_ent_reg == head;

    assign blk_ready = head_done && !head_err && head_prefetched;
    assign blk_err   = head_err;
    assign blk_tag   = head_found ? ent_tag_reg[head] : {TAG_W{1'b0}};

    // LAUNCH AND DISCARD
    wire launch_block = launch_valid && launch_tag[`BRQ_TAG_KIND] == `BRQ_KIND_BLOCK && blk_ready;
    wire pop_head = launch_block || (blk_discard && head_found);

    // KILL
    // A block launched in the kill cycle has left the queue and is not killed. No other user of
    // an entry can meet a launch of it, so they take the plain job match.
    function job_killed;
        input [CTX_W-1:0] ctx;
        input [JOB_W-1:0] job;
        input [KILL_W-1:0] request;  // {valid, ctx, jobs}
        reg [NJOB-1:0] jobs;
        begin
            jobs = request[NJOB-1:0];
            job_killed = request[KILL_W-1] && request[NJOB+:CTX_W] == ctx && jobs[job];
        end
    endfunction

    wire [KILL_W-1:0] kill = {kill_valid, kill_ctx, kill_jobs};

    reg [NENT-1:0] job_hit;
    reg [NENT-1:0] kill_hit;
    integer kill_index;

    always @(*) begin
        for (kill_index = 0; kill_index < NENT; kill_index = kill_index + 1) begin
            job_hit[kill_index] = ent_valid_reg[kill_index] && job_killed(
                ent_tag_reg[kill_index][`BRQ_TAG_CTX], ent_tag_reg[kill_index][`BRQ_TAG_JOB], kill);
            kill_hit[kill_index] = job_hit[kill_index]
                && !(launch_block && head == kill_index[ENT_W-1:0]);
        end
    end

    // READ STATE
    reg rd_busy_reg;  // a read whose words are still to come
    reg [ENT_W-1:0] rd_ent_reg;
    reg rd_req_valid_reg;
    reg [CTX_W-1:0] rd_req_ctx_reg;
    reg [EPOCH_W-1:0] rd_req_epoch_reg;
    reg [SPAN_W-1:0] rd_req_span_reg;
    reg prep_sent_reg;
    wire prep_done;

    wire rd_kill = rd_busy_reg && job_hit[rd_ent_reg];
    wire rd_request = !rd_busy_reg && read_pick[ENT_W] && !kill_valid;
    wire [ENT_W-1:0] rd_pick = read_pick[ENT_W-1:0];

    // SIGN STATE
    reg [SPAN_W-1:0] sign_left_reg;
    reg [SPAN_W-1:0] sign_index_reg;
    reg [EPOCH_W-1:0] sign_epoch_reg;
    reg [CODE_W-1:0] sign_code_reg;
    reg sign_gen_reg;
    reg [1:0] sign_pipe_valid_reg;
    reg [2*SPAN_W-1:0] sign_pipe_index_reg;
    reg [1:0] sign_pipe_gen_reg;
    reg [SPAN_SLOTS-1:0] sign_bits_reg;

    wire sign_ask = sign_left_reg != {SPAN_W{1'b0}};
    wire sign_ready = !sign_ask && !(|sign_pipe_valid_reg);
    wire sign_take = sign_pipe_valid_reg[1] && sign_pipe_gen_reg[1] == sign_gen_reg;

    // FOLD STATE
    reg fold_busy_reg;
    reg [ENT_W-1:0] fold_ent_reg;
    reg fold_buf_reg;
    reg [SPAN_W-1:0] fold_last_ms_reg;
    reg fold_sign_en_reg;
    reg feed_done_reg;
    reg [1:0] feed_quarter_reg;
    reg [WORDS_W-1:0] feed_word_reg;
    reg [SPAN_W-1:0] feed_ms_reg;
    reg phase_reg;
    wire acc_done;
    wire [EXP_W-1:0] acc_sf;
    wire out_reading;
    wire out_buf;

    // BUFFERS IN USE
    reg [1:0] buf_used;
    integer buf_index;
    integer used_index;

    always @(*) begin
        for (buf_index = 0; buf_index < 2; buf_index = buf_index + 1) begin
            buf_used[buf_index] = (fold_busy_reg && fold_buf_reg == buf_index[0])
                || (out_reading && out_buf == buf_index[0]);
            for (used_index = 0; used_index < NENT; used_index = used_index + 1) begin
                if (ent_valid_reg[used_index] && ent_done_reg[used_index]
                        && !ent_err_reg[used_index]
                        && ent_buf_reg[used_index] == buf_index[0]) begin
                    buf_used[buf_index] = 1'b1;
                end
            end
        end
    end

    wire fold_kill = fold_busy_reg && job_hit[fold_ent_reg];
    wire feed_active = fold_busy_reg && !feed_done_reg;
    wire start_buf = buf_used[0];  // buffer 1 when buffer 0 is in use
    wire fold_start = !fold_busy_reg && rd_busy_reg && !rd_req_valid_reg && prep_sent_reg
        && prep_done && sign_ready && rd_data_valid && !rd_data_err && !(&buf_used) && !kill_valid;

    // FEED
    // A row of 32 samples is two quarters, and its first quarter only enters on an even
    // phase, so the buffer reads and writes of the rows never meet. The phase toggles from
    // reset like the low bit of other units' slot counts, so it is marked keep to stop
    // synthesis from joining them into one register of a very large load.
    (* keep *)
    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= 1'b0;
        end else begin
            phase_reg <= !phase_reg;
        end
    end

    wire feed_step = feed_active && rd_data_valid && phase_reg == feed_quarter_reg[0];
    wire word_done = feed_step && feed_quarter_reg == 2'd3;
    wire ms_done = word_done && feed_word_reg == {WORDS_W{1'b1}};
    wire block_fed = ms_done && feed_ms_reg == fold_last_ms_reg;
    wire err_take = rd_busy_reg && !rd_req_valid_reg && rd_data_valid && rd_data_err;
    wire prep_valid = rd_busy_reg && !prep_sent_reg && !feed_active;

    wire [SIDE_W-1:0] feed_side;
    assign feed_side[SIDE_ROW+:ROW_W] = {feed_word_reg, feed_quarter_reg[1]};
    assign feed_side[SIDE_HALF]       = feed_quarter_reg[0];
    assign feed_side[SIDE_FIRST]      = feed_ms_reg == {SPAN_W{1'b0}};
    assign feed_side[SIDE_LAST]       = feed_ms_reg == fold_last_ms_reg;
    assign feed_side[SIDE_SIGMA]      = fold_sign_en_reg && sign_bits_reg[feed_ms_reg];
    assign feed_side[SIDE_END]        = block_fed;

    // PREFETCH CONTROL
    wire pre_kill = pre_pending_reg && job_hit[pre_ent_reg];
    wire pre_start = head_done && !head_err && !head_prefetched && !pre_pending_reg && !pre_busy
        && !kill_valid && !pop_head;

    // QUEUE UPDATE
    assign cmd_ready = !ent_valid_reg[tail_reg];

    wire take_cmd = cmd_valid && cmd_ready;
    wire keep_cmd = take_cmd && !job_killed(cmd_tag[`BRQ_TAG_CTX], cmd_tag[`BRQ_TAG_JOB], kill);

    wire [NENT-1:0] ent_valid_kept = ent_valid_reg & ~kill_hit
        & ~(pop_head ? ONE_HOT << head : {NENT{1'b0}});
    wire [NENT-1:0] ent_valid_next = ent_valid_kept
        | (keep_cmd ? ONE_HOT << tail_reg : {NENT{1'b0}});
    wire [ENT_W-1:0] tail_next = keep_cmd ? tail_reg + 1'b1 : tail_reg;

    // The command comes late through its kill check, so the next head is formed for both
    // outcomes and the command picks one.
    wire [ENT_W:0] head_if_cmd = oldest(ent_valid_kept | ONE_HOT << tail_reg, tail_reg + 1'b1);
    wire [ENT_W:0] head_if_none = oldest(ent_valid_kept, tail_reg);

    always @(posedge clk) begin
        if (!rst_n) begin
            head_found_reg <= 1'b0;
            head_reg       <= {ENT_W{1'b0}};
        end else begin
            {head_found_reg, head_reg} <= keep_cmd ? head_if_cmd : head_if_none;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            ent_valid_reg     <= {NENT{1'b0}};
            ent_requested_reg <= {NENT{1'b0}};
            ent_done_reg      <= {NENT{1'b0}};
            ent_err_reg       <= {NENT{1'b0}};
            ent_buf_reg       <= {NENT{1'b0}};
            tail_reg          <= {ENT_W{1'b0}};
        end else begin
            ent_valid_reg <= ent_valid_next;
            if (keep_cmd) begin
                ent_requested_reg[tail_reg] <= 1'b0;
                ent_done_reg[tail_reg]      <= 1'b0;
                ent_err_reg[tail_reg]       <= 1'b0;
                tail_reg                    <= tail_next;
            end
            if (rd_request) begin
                ent_requested_reg[rd_pick] <= 1'b1;
            end
            if (err_take) begin
                ent_done_reg[rd_ent_reg] <= 1'b1;
                ent_err_reg[rd_ent_reg]  <= 1'b1;
            end
            if (fold_start) begin
                ent_buf_reg[rd_ent_reg] <= start_buf;
            end
            if (acc_done && fold_busy_reg) begin
                ent_done_reg[fold_ent_reg] <= 1'b1;
            end
        end
    end

    always @(posedge clk) begin
        if (keep_cmd) begin
            ent_tag_reg[tail_reg]     <= cmd_tag;
            ent_epoch_reg[tail_reg]   <= cmd_epoch;
            ent_span_reg[tail_reg]    <= cmd_span;
            ent_fcw_reg[tail_reg]     <= cmd_fcw;
            ent_code_reg[tail_reg]    <= cmd_code;
            ent_sign_en_reg[tail_reg] <= cmd_sign_en;
        end
        if (acc_done && fold_busy_reg) begin
            ent_sf_reg[fold_ent_reg] <= acc_sf;
        end
    end

    // READ REQUESTS
    always @(posedge clk) begin
        if (!rst_n) begin
            rd_busy_reg      <= 1'b0;
            rd_ent_reg       <= {ENT_W{1'b0}};
            rd_req_valid_reg <= 1'b0;
            rd_req_ctx_reg   <= {CTX_W{1'b0}};
            rd_req_epoch_reg <= {EPOCH_W{1'b0}};
            rd_req_span_reg  <= {SPAN_W{1'b0}};
            prep_sent_reg    <= 1'b0;
        end else if (rd_kill) begin
            rd_busy_reg      <= 1'b0;
            rd_req_valid_reg <= 1'b0;
            prep_sent_reg    <= 1'b0;
        end else begin
            if (rd_request) begin
                rd_busy_reg      <= 1'b1;
                rd_ent_reg       <= rd_pick;
                rd_req_valid_reg <= 1'b1;
                rd_req_ctx_reg   <= ent_tag_reg[rd_pick][`BRQ_TAG_CTX];
                rd_req_epoch_reg <= ent_epoch_reg[rd_pick];
                rd_req_span_reg  <= ent_span_reg[rd_pick];
                prep_sent_reg    <= 1'b0;
            end else begin
                if (rd_req_valid_reg && rd_req_ready) begin
                    rd_req_valid_reg <= 1'b0;
                end
                if (prep_valid) begin
                    prep_sent_reg <= 1'b1;
                end
                if (err_take || block_fed) begin
                    rd_busy_reg <= 1'b0;
                end
            end
        end
    end

    // Only one ring read is outstanding at a time, so a cancel, which clears the whole read
    // port of snap, takes no other job's request.
    assign rd_req_valid  = rd_req_valid_reg;
    assign rd_req_ctx    = rd_req_ctx_reg;
    assign rd_req_epoch  = rd_req_epoch_reg;
    assign rd_req_span   = rd_req_span_reg;
    assign rd_cancel     = rd_kill;
    assign rd_data_ready = word_done || err_take;

    // SIGN LOOKUPS
    // Responses come exactly two cycles after their requests. A generation bit drops those
    // of a read that was killed.
    always @(posedge clk) begin
        if (!rst_n) begin
            sign_left_reg       <= {SPAN_W{1'b0}};
            sign_index_reg      <= {SPAN_W{1'b0}};
            sign_epoch_reg      <= {EPOCH_W{1'b0}};
            sign_code_reg       <= {CODE_W{1'b0}};
            sign_gen_reg        <= 1'b0;
            sign_pipe_valid_reg <= 2'b00;
            sign_pipe_index_reg <= {(2 * SPAN_W) {1'b0}};
            sign_pipe_gen_reg   <= 2'b00;
            sign_bits_reg       <= {SPAN_SLOTS{1'b0}};
        end else begin
            sign_pipe_valid_reg <= {sign_pipe_valid_reg[0], sign_ask && !rd_kill};
            sign_pipe_index_reg <= {sign_pipe_index_reg[0+:SPAN_W], sign_index_reg};
            sign_pipe_gen_reg   <= {sign_pipe_gen_reg[0], sign_gen_reg};
            if (rd_kill) begin
                sign_left_reg <= {SPAN_W{1'b0}};
                sign_gen_reg  <= !sign_gen_reg;
            end else if (rd_request) begin
                sign_left_reg  <= ent_sign_en_reg[rd_pick] ? ent_span_reg[rd_pick] : {SPAN_W{1'b0}};
                sign_index_reg <= {SPAN_W{1'b0}};
                sign_epoch_reg <= ent_epoch_reg[rd_pick];
                sign_code_reg  <= ent_code_reg[rd_pick];
                sign_gen_reg   <= !sign_gen_reg;
                sign_bits_reg  <= {SPAN_SLOTS{1'b0}};
            end else if (sign_ask) begin
                sign_left_reg  <= sign_left_reg - 1'b1;
                sign_index_reg <= sign_index_reg + 1'b1;
                sign_epoch_reg <= sign_epoch_reg + 1'b1;
            end
            if (sign_take && !rd_request) begin
                sign_bits_reg[sign_pipe_index_reg[SPAN_W+:SPAN_W]] <= sign_rsp_bit;
            end
        end
    end

    assign sign_req_valid = sign_ask;
    assign sign_req_code  = sign_code_reg;
    assign sign_req_epoch = sign_epoch_reg;

    wire unused_sign_rsp = sign_rsp_valid;

    // FOLD CONTROL
    always @(posedge clk) begin
        if (!rst_n) begin
            fold_busy_reg    <= 1'b0;
            fold_ent_reg     <= {ENT_W{1'b0}};
            fold_buf_reg     <= 1'b0;
            fold_last_ms_reg <= {SPAN_W{1'b0}};
            fold_sign_en_reg <= 1'b0;
            feed_done_reg    <= 1'b0;
            feed_quarter_reg <= 2'd0;
            feed_word_reg    <= {WORDS_W{1'b0}};
            feed_ms_reg      <= {SPAN_W{1'b0}};
        end else begin
            if (fold_kill || acc_done) begin
                fold_busy_reg <= 1'b0;
                feed_done_reg <= 1'b1;
            end else if (fold_start) begin
                fold_busy_reg    <= 1'b1;
                fold_ent_reg     <= rd_ent_reg;
                fold_buf_reg     <= start_buf;
                fold_last_ms_reg <= ent_span_reg[rd_ent_reg] - 1'b1;
                fold_sign_en_reg <= ent_sign_en_reg[rd_ent_reg];
                feed_done_reg    <= 1'b0;
                feed_quarter_reg <= 2'd0;
                feed_word_reg    <= {WORDS_W{1'b0}};
                feed_ms_reg      <= {SPAN_W{1'b0}};
            end else if (feed_step) begin
                feed_quarter_reg <= feed_quarter_reg + 1'b1;
                if (word_done) begin
                    feed_word_reg <= feed_word_reg + 1'b1;
                end
                if (ms_done) begin
                    feed_ms_reg <= feed_ms_reg + 1'b1;
                end
                if (block_fed) begin
                    feed_done_reg <= 1'b1;
                end
            end
        end
    end

    // PREFETCH BOOKKEEPING
    always @(posedge clk) begin
        if (!rst_n) begin
            pre_pending_reg <= 1'b0;
            pre_ent_reg     <= {ENT_W{1'b0}};
            pre_buf_reg     <= 1'b0;
            first_valid_reg <= 1'b0;
            first_ent_reg   <= {ENT_W{1'b0}};
        end else begin
            if (pre_start) begin
                pre_pending_reg <= 1'b1;
                pre_ent_reg     <= head;
                pre_buf_reg     <= ent_buf_reg[head];
            end else if (pre_kill) begin
                pre_pending_reg <= 1'b0;
            end else if (pre_done) begin
                pre_pending_reg <= 1'b0;
            end

            if (pre_done && !pre_kill) begin
                first_valid_reg <= 1'b1;
                first_ent_reg   <= pre_ent_reg;
            end else if ((first_valid_reg && kill_hit[first_ent_reg])
                    || (pop_head && head_prefetched)) begin
                first_valid_reg <= 1'b0;
            end
        end
    end

    // WIPE-OFF
    wire [        1:0] quarter = feed_quarter_reg;
    wire               look_next_valid;
    wire [ SIDE_W-1:0] look_next_side;
    wire               wiped_valid;
    wire [ SIDE_W-1:0] wiped_side;
    wire [WIPED_W-1:0] wiped_i;
    wire [WIPED_W-1:0] wiped_q;

    brq_fold_wipe #(
        .SIDE_W(SIDE_W)
    ) u_wipe (
        .clk            (clk),
        .rst_n          (rst_n),
        .squash         (fold_kill),
        .prep_valid     (prep_valid),
        .prep_fcw       (ent_fcw_reg[rd_ent_reg]),
        .prep_done      (prep_done),
        .block_start    (fold_start),
        .s_valid        (feed_step),
        .s_data         (rd_data[quarter*QUARTER_W+:QUARTER_W]),
        .s_side         (feed_side),
        .look_next_valid(look_next_valid),
        .look_next_side (look_next_side),
        .m_valid        (wiped_valid),
        .m_side         (wiped_side),
        .m_yi           (wiped_i),
        .m_yq           (wiped_q)
    );

    wire             unused_rd_last = rd_data_last;

    // ACCUMULATION
    wire [BUF_W-1:0] acc_rdata;
    wire             acc_en_next;
    wire             acc_we_next;
    wire [ROW_W-1:0] acc_addr_next;
    wire [BUF_W-1:0] acc_wdata;
    wire [BUF_W-1:0] rdata0;
    wire [BUF_W-1:0] rdata1;

    brq_fold_acc u_acc (
        .clk            (clk),
        .rst_n          (rst_n),
        .squash         (fold_kill),
        .look_next_valid(look_next_valid),
        .look_next_row  (look_next_side[SIDE_ROW+:ROW_W]),
        .look_next_half (look_next_side[SIDE_HALF]),
        .look_next_first(look_next_side[SIDE_FIRST]),
        .s_valid        (wiped_valid),
        .s_row          (wiped_side[SIDE_ROW+:ROW_W]),
        .s_half         (wiped_side[SIDE_HALF]),
        .s_first        (wiped_side[SIDE_FIRST]),
        .s_last         (wiped_side[SIDE_LAST]),
        .s_sigma        (wiped_side[SIDE_SIGMA]),
        .s_end          (wiped_side[SIDE_END]),
        .s_yi           (wiped_i),
        .s_yq           (wiped_q),
        .ram_en_next    (acc_en_next),
        .ram_we_next    (acc_we_next),
        .ram_addr_next  (acc_addr_next),
        .ram_wdata      (acc_wdata),
        .ram_rdata      (acc_rdata),
        .done_valid     (acc_done),
        .done_sf        (acc_sf)
    );

    wire             unused_look = ^look_next_side[SIDE_W-1:SIDE_LAST];

    // READOUT
    wire             pre_en_next;
    wire [ROW_W-1:0] pre_addr_next;
    wire             out_en_next;
    wire             out_buf_next;
    wire [ROW_W-1:0] out_addr_next;

    brq_fold_out u_out (
        .clk          (clk),
        .rst_n        (rst_n),
        .pre_start    (pre_start),
        .pre_buf      (ent_buf_reg[head]),
        .pre_abort    (pre_kill),
        .pre_busy     (pre_busy),
        .pre_done     (pre_done),
        .launch_valid (launch_valid),
        .launch_tag   (launch_tag),
        .launch_block (launch_block),
        .launch_buf   (ent_buf_reg[head]),
        .launch_sf    (ent_sf_reg[head]),
        .pre_en_next  (pre_en_next),
        .pre_addr_next(pre_addr_next),
        .out_en_next  (out_en_next),
        .out_buf_next (out_buf_next),
        .out_addr_next(out_addr_next),
        .out_buf      (out_buf),
        .out_reading  (out_reading),
        .rdata0       (rdata0),
        .rdata1       (rdata1),
        .m_first      (m_first),
        .m_valid      (m_valid),
        .m_tag        (m_tag),
        .m_data       (m_data)
    );

    // FOLD BUFFERS
    // Each buffer is built as two halves of 32 rows. The enable, write enable and address of
    // each half come straight from registers of its own, because every bit drives a row of
    // macros. The registers take the port of the next cycle, so every access keeps its cycle,
    // and the half of the read data is tracked apart to keep it off their load.
    wire fold_buf_next = rst_n && ((fold_start && !fold_kill && !acc_done) ? start_buf : fold_buf_reg);
    wire pre_buf_next = rst_n && (pre_start ? ent_buf_reg[head] : pre_buf_reg);

    wire [4*BUF_W-1:0] half_rdata_all;  // buffer 2b + h, half h
    wire [3:0] acc_pick_next;

    genvar buf_id;
    genvar half;
    generate
        for (buf_id = 0; buf_id < 2; buf_id = buf_id + 1) begin : g_buf
            wire acc_hit = acc_en_next && fold_buf_next == buf_id;
            wire pre_hit = pre_en_next && pre_buf_next == buf_id;
            wire out_hit = out_en_next && out_buf_next == buf_id;
            wire en_next = acc_hit || pre_hit || out_hit;
            wire we_next = acc_hit && acc_we_next;
            wire [ROW_W-1:0] addr_next = acc_hit ? acc_addr_next :
                (pre_hit ? pre_addr_next : out_addr_next);
            wire [BUF_W-1:0] half_rdata[0:1];
            wire [BUF_W-1:0] rdata;
            reg read_en_reg;
            reg read_we_reg;
            reg read_top_reg;  // half of the access in this cycle
            reg rdata_top_reg;  // half of the read data in this cycle

            for (half = 0; half < 2; half = half + 1) begin : g_half
                reg port_en_reg;
                reg port_we_reg;
                reg [ROW_W-2:0] port_addr_reg;

                (* keep *)
                always @(posedge clk) begin
                    port_en_reg   <= en_next && addr_next[ROW_W-1] == half;
                    port_we_reg   <= we_next;
                    port_addr_reg <= addr_next[ROW_W-2:0];
                end

                brq_ram_sp #(
                    .DEPTH(1 << (ROW_W - 1)),
                    .WIDTH(BUF_W)
                ) u_ram (
                    .clk  (clk),
                    .en   (port_en_reg),
                    .we   (port_we_reg),
                    .addr (port_addr_reg),
                    .wdata(acc_wdata),
                    .rdata(half_rdata[half])
                );
            end

            (* keep *)
            always @(posedge clk) begin
                read_en_reg  <= en_next;
                read_we_reg  <= we_next;
                read_top_reg <= addr_next[ROW_W-1];
            end

            wire rdata_top_next = read_en_reg && !read_we_reg ? read_top_reg : rdata_top_reg;

            always @(posedge clk) begin
                rdata_top_reg <= rdata_top_next;
            end

            assign rdata = rdata_top_reg ? half_rdata[1] : half_rdata[0];
            assign half_rdata_all[2*buf_id*BUF_W+:2*BUF_W] = {half_rdata[1], half_rdata[0]};
            assign acc_pick_next[2*buf_id] = fold_buf_next == buf_id && !rdata_top_next;
            assign acc_pick_next[2*buf_id+1] = fold_buf_next == buf_id && rdata_top_next;

            if (buf_id == 0) begin : g_rdata0
                assign rdata0 = rdata;
            end else begin : g_rdata1
                assign rdata1 = rdata;
            end
        end
    endgenerate

    // ACCUMULATOR READ DATA
    // The accumulator takes its read data through a one-hot pick of the four halves, with a
    // copy of the pick for each lane of each half row. This keeps the buffer and half selects
    // off the wide mux ahead of the sums. The copies are marked keep so that synthesis does
    // not merge them.
    localparam PICK_W = BUF_W / (2 * `BRQ_WIPE_LANES);  // one lane of a half row
    localparam PICKS = BUF_W / PICK_W;

    reg [4*PICKS-1:0] acc_pick_reg;

    (* keep *)
    always @(posedge clk) begin
        acc_pick_reg <= {PICKS{acc_pick_next}};
    end

    genvar pick;
    generate
        for (pick = 0; pick < PICKS; pick = pick + 1) begin : g_pick
            wire [3:0] select = acc_pick_reg[4*pick+:4];
            wire [PICK_W-1:0] half_data[0:3];
            for (half = 0; half < 4; half = half + 1) begin : g_half
                assign half_data[half] = {PICK_W{select[half]}}
                    & half_rdata_all[half*BUF_W+pick*PICK_W+:PICK_W];
            end
            assign acc_rdata[pick*PICK_W+:PICK_W] =
                half_data[0] | half_data[1] | half_data[2] | half_data[3];
        end
    endgenerate

endmodule

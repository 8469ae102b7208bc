// Protocol and invariant checks on the code unit
module brq_code_sva (
    input logic          clk,
    input logic          block_rst_n,
    input logic          rst_n,                // the unit's own reset, a cycle behind

    // LOAD
    input logic          code_load_go,
    input logic          code_busy,
    input logic [  31:0] code_loaded,
    input logic [  31:0] code_in_use,
    input logic          ev_code_done,
    input logic          ev_code_refused,
    input logic          ev_code_error,
    input logic [   4:0] load_code,
    input logic          rd_req_valid,
    input logic          rd_req_ready,
    input logic [  31:0] rd_req_addr,
    input logic [   3:0] rd_req_len,
    input logic          rd_valid,
    input logic          rd_ready,
    input logic          rd_last,
    input logic          inval_valid,
    input logic [   4:0] inval_code,
    input logic          chip_wr_valid,
    input logic          chip_wr_ready,
    input logic [   3:0] chip_wr_word,
    input logic [  63:0] chip_wr_data,

    // SIGNS
    input logic          sign_req_valid,
    input logic          sign_rsp_valid,
    input logic          sgn_chk_valid,
    input logic          sgn_chk_rsp_valid,

    // RESERVATION AND RELEASE
    input logic          res_req_valid,
    input logic          res_req_ready,
    input logic [   2:0] res_req_ctx,
    input logic [   2:0] res_req_job,
    input logic [   4:0] res_req_code,
    input logic [  31:0] res_req_rate,
    input logic          res_rsp_valid,
    input logic [   4:0] res_rsp_entry,
    input logic          rel_mul_valid,
    input logic [   4:0] rel_mul_entry,
    input logic          rel_sched_valid,
    input logic [   4:0] rel_sched_entry,

    // CACHE STATE
    input logic [  95:0] entry_state,
    input logic [ 159:0] tag_code,
    input logic [1023:0] tag_rate,
    input logic [ 191:0] count,
    input logic [  31:0] stale,
    input logic [  31:0] entry_valid,
    input logic [  31:0] entry_fillable,
    input logic          fill_grant_valid,
    input logic [   4:0] fill_grant_entry,
    input logic          fill_done_valid,
    input logic [   4:0] fill_done_entry,

    // PICKS AND COUNT UPDATE
    input logic          pick,
    input logic [  31:0] hit_onehot,
    input logic [  31:0] candidates,
    input logic [  31:0] oldest_onehot,
    input logic [  31:0] rel_mul_onehot,
    input logic [  31:0] rel_sched_onehot,
    input logic [  31:0] take_hit,
    input logic [  31:0] take_new,

    // SPECTRUM PORT
    input logic          spec_en,
    input logic          spec_we,
    input logic [  13:0] spec_addr,

    // FILL STREAM
    input logic          launch_valid,
    input logic [   1:0] launch_kind,
    input logic [  31:0] launch_rate,
    input logic          m_fill_first,
    input logic          m_fill_valid,
    input logic [   3:0] m_fill_chips,
    input logic          select_active,
    input logic [  39:0] lane_chip_index,
    input logic [  15:0] lane_word,
    input logic [   3:0] lane_request,
    input logic [   3:0] lane_wait
);

    localparam int NENTRY = 32;
    localparam int COUNT_MAX = 63;
    localparam logic [2:0] FREE = 3'd0;
    localparam logic [2:0] PEND = 3'd1;
    localparam logic [2:0] GRANT = 3'd2;
    localparam logic [2:0] VALID = 3'd3;
    localparam logic [2:0] DEAD = 3'd4;
    localparam logic [1:0] KIND_FILL = 2'd2;
    localparam logic [31:0] RATE_MIN = 32'h7555_5556;
    localparam logic [31:0] RATE_MAX = 32'h8AAA_AAAA;

    default clocking cb @(posedge clk);
    endclocking
    default disable iff (!rst_n);

    // HELPERS
    // Every function takes the state it reads as an argument, so that assertions see
    // sampled values.
    function automatic logic [2:0] state_of(input logic [95:0] states, input logic [4:0] entry);
        return states[3*entry+:3];
    endfunction

    function automatic logic live(input logic [2:0] state);
        return state == PEND || state == GRANT || state == VALID;
    endfunction

    function automatic logic [9:0] written_of(input logic [319:0] counts, input logic [4:0] entry);
        return counts[10*entry+:10];
    endfunction

    function automatic logic [95:0] spread(input logic [31:0] flags);
        logic [95:0] wide;
        for (int e = 0; e < NENTRY; e++) begin
            wide[3*e+:3] = {3{flags[e]}};
        end
        return wide;
    endfunction

    function automatic logic [31:0] free_entries(input logic [95:0] states);
        logic [31:0] found;
        for (int e = 0; e < NENTRY; e++) begin
            found[e] = states[3*e+:3] == FREE;
        end
        return found;
    endfunction

    function automatic logic [31:0] pend_entries(input logic [95:0] states);
        logic [31:0] found;
        for (int e = 0; e < NENTRY; e++) begin
            found[e] = states[3*e+:3] == PEND;
        end
        return found;
    endfunction

    function automatic logic states_legal(input logic [95:0] states);
        for (int e = 0; e < NENTRY; e++) begin
            if (states[3*e+:3] > DEAD) begin
                return 1'b0;
            end
        end
        return 1'b1;
    endfunction

    function automatic logic live_tags_unique(input logic [95:0] states,
                                              input logic [159:0] codes,
                                              input logic [1023:0] rates);
        for (int e = 0; e < NENTRY; e++) begin
            for (int f = e + 1; f < NENTRY; f++) begin
                if (live(states[3*e+:3]) && live(states[3*f+:3])
                    && codes[5*e+:5] == codes[5*f+:5] && rates[32*e+:32] == rates[32*f+:32]) begin
                    return 1'b0;
                end
            end
        end
        return 1'b1;
    endfunction

    function automatic logic referenced_live(input logic [95:0] states, input logic [31:0] refs);
        for (int e = 0; e < NENTRY; e++) begin
            if (refs[e] && !live(states[3*e+:3])) begin
                return 1'b0;
            end
        end
        return 1'b1;
    endfunction

    // HISTORY
    int          settle;
    int          fill_left;
    int          beats;
    logic [ 3:0] burst_len;
    logic        fill_launch;
    logic [31:0] referenced;
    longint      now;
    longint      released_at     [NENTRY];
    longint      release_time    [NENTRY];
    logic [ 5:0] count_before    [NENTRY];
    int          references      [NENTRY];
    logic [31:0] release_held;
    logic [31:0] oldest_expected;

    assign fill_launch = launch_valid && launch_kind == KIND_FILL;

    always_comb begin
        for (int e = 0; e < NENTRY; e++) begin
            referenced[e] = count[6*e+:6] != 6'd0;
        end
    end

    // RELEASE ORDER
    // The time of each entry's last release, taken when its count falls to zero, is the
    // order that a miss must follow among unreferenced valid entries.
    always_comb begin
        for (int e = 0; e < NENTRY; e++) begin
            release_time[e] = count_before[e] != 6'd0 && !referenced[e] ? now : released_at[e];
        end
        oldest_expected = '0;
        for (int e = 0; e < NENTRY; e++) begin
            oldest_expected[e] = candidates[e];
            for (int f = 0; f < NENTRY; f++) begin
                if (candidates[f] && release_time[f] < release_time[e]) begin
                    oldest_expected[e] = 1'b0;
                end
            end
        end
    end

    // REFERENCES SEEN AT THE PORTS
    // A reference is counted from its response and dropped by each release pulse.
    always_comb begin
        for (int e = 0; e < NENTRY; e++) begin
            release_held[e] = references[e] >= int'(rel_mul_valid && rel_mul_entry == 5'(e))
                + int'(rel_sched_valid && rel_sched_entry == 5'(e));
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            now <= 0;
            for (int e = 0; e < NENTRY; e++) begin
                released_at[e]  <= 0;
                count_before[e] <= 6'd0;
                references[e]   <= 0;
            end
        end else begin
            now <= now + 1;
            for (int e = 0; e < NENTRY; e++) begin
                released_at[e]  <= release_time[e];
                count_before[e] <= count[6*e+:6];
                references[e]   <= references[e]
                    + int'(res_rsp_valid && res_rsp_entry == 5'(e))
                    - int'(rel_mul_valid && rel_mul_entry == 5'(e))
                    - int'(rel_sched_valid && rel_sched_entry == 5'(e));
            end
        end
    end

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            settle    <= 0;
            fill_left <= 0;
            beats     <= 0;
        end else begin
            if (settle < 8) begin
                settle <= settle + 1;
            end
            if (fill_left > 0) begin
                fill_left <= fill_left - 1;
            end
            if ($past(fill_launch, 3)) begin
                fill_left <= 512;
            end
            if (rd_req_valid && rd_req_ready) begin
                burst_len <= rd_req_len;
                beats     <= 0;
            end else if (rd_valid && rd_ready) begin
                beats <= beats + 1;
            end
        end
    end

    // FILL PROGRESS
    // A fill writes its bins in address order, so a count per entry is enough. The count
    // holds while the entry stays granted and clears in every other state.
    logic [319:0] written;

    always_ff @(posedge clk) begin
        if (!rst_n) begin
            written <= '0;
        end else begin
            for (int e = 0; e < NENTRY; e++) begin
                if (spec_en && spec_we && spec_addr[13:9] == 5'(e)) begin
                    written[10*e+:10] <= {1'b0, spec_addr[8:0]} + 10'd1;
                end else if (state_of(entry_state, 5'(e)) != GRANT) begin
                    written[10*e+:10] <= 10'd0;
                end
            end
        end
    end

    // LOAD CLIENT
    a_load_go_idle: assert property (code_load_go |-> !code_busy);
    a_load_req_hold: assert property (rd_req_valid && !rd_req_ready |=>
        rd_req_valid && $stable(rd_req_addr) && $stable(rd_req_len));
    a_load_req_page: assert property (rd_req_valid |->
        rd_req_addr[2:0] == 3'd0 && {1'b0, rd_req_addr[11:3]} + 10'(rd_req_len) < 10'd512);
    a_load_beat_count: assert property (rd_valid && rd_ready |->
        rd_last == (beats == int'(burst_len)));
    a_load_beats_expected: assert property (rd_valid |-> code_busy);
    a_load_chip_hold: assert property (chip_wr_valid && !chip_wr_ready |=>
        chip_wr_valid && $stable(chip_wr_word) && $stable(chip_wr_data));

    // LOAD OUTCOME
    // The in-use check samples code_in_use three cycles after go, two after the drop, and
    // its outcome leaves two cycles later.
    a_load_bit_low: assert property (code_busy |-> !code_loaded[load_code]);
    a_load_refused: assert property (code_load_go ##3 code_in_use[load_code] |=> ##1
        ev_code_refused);
    a_load_goes_ahead: assert property (code_load_go ##3 !code_in_use[load_code] |=> ##1
        inval_valid && inval_code == load_code && !ev_code_refused);
    a_load_events_single: assert property (
        $onehot0({ev_code_done, ev_code_refused, ev_code_error}));
    a_load_events_end: assert property (ev_code_done || ev_code_refused || ev_code_error |->
        !code_busy && $past(code_busy));
    a_load_bit_rise: assert property (settle > 1 && (code_loaded & ~$past(code_loaded)) != 32'd0
        |-> ev_code_done || ev_code_refused);

    // LOCAL RESET
    // The unit leaves reset a cycle after the block, so no request may arrive in that cycle,
    // and its status and valid outputs stay low while its own reset is asserted.
    a_reset_quiet: assert property (@(posedge clk) disable iff (1'b0)
        block_rst_n === 1'b1 && rst_n === 1'b0 |-> !(code_load_go || rd_valid || sign_req_valid
        || sgn_chk_valid || res_req_valid || fill_grant_valid || fill_done_valid || rel_mul_valid
        || rel_sched_valid || launch_valid || spec_en));
    a_reset_outputs: assert property (@(posedge clk) disable iff (1'b0) rst_n === 1'b0 |->
        !(code_busy || ev_code_done || ev_code_refused || ev_code_error || rd_req_valid
        || rd_ready || sign_rsp_valid || sgn_chk_rsp_valid || res_req_ready || res_rsp_valid
        || entry_valid != 32'd0 || entry_fillable != 32'd0 || m_fill_first || m_fill_valid)
        && code_loaded == 32'd0);

    // SIGNS
    a_sign_latency: assert property (settle > 2 |-> sign_rsp_valid == $past(sign_req_valid, 2));
    a_check_latency: assert property (settle > 2 |->
        sgn_chk_rsp_valid == $past(sgn_chk_valid, 2));

    // RESERVATION HANDSHAKE
    a_res_hold: assert property (res_req_valid && !res_req_ready |=>
        res_req_valid && $stable(res_req_ctx) && $stable(res_req_job) && $stable(res_req_code)
        && $stable(res_req_rate));
    a_res_rsp: assert property (settle > 4 |->
        res_rsp_valid == $past(res_req_valid && res_req_ready, 4));
    a_res_rsp_entry: assert property (res_rsp_valid |->
        tag_code[5*res_rsp_entry+:5] == $past(res_req_code, 4)
        && tag_rate[32*res_rsp_entry+:32] == $past(res_req_rate, 4)
        && live(state_of(entry_state, res_rsp_entry)) && referenced[res_rsp_entry]
        && !stale[res_rsp_entry]);

    // RELEASES
    a_rel_held: assert property (&release_held);

    // REFERENCE COUNTS AND REPLACEMENT
    // A miss takes a free entry when there is one, else the unreferenced valid entry
    // whose last release is the oldest. Entries released in one cycle tie.
    a_miss_finds_entry: assert property (pick && hit_onehot == 32'd0 |->
        free_entries(entry_state) != 32'd0 || candidates != 32'd0);
    a_miss_oldest: assert property (pick && hit_onehot == 32'd0
        && free_entries(entry_state) == 32'd0 |-> (oldest_onehot & oldest_expected) != 32'd0
        && $onehot(oldest_onehot));
    a_hit_single: assert property (pick |-> $onehot0(hit_onehot));
    a_take_new_unreferenced: assert property ((take_new & referenced) == 32'd0);
    for (genvar e = 0; e < NENTRY; e++) begin : g_count
        a_no_underflow: assert property (
            int'(count[6*e+:6]) >= int'(rel_mul_onehot[e]) + int'(rel_sched_onehot[e]));
        a_no_overflow: assert property (take_hit[e] |-> int'(count[6*e+:6]) < COUNT_MAX);
        a_pending_held: assert property (state_of(entry_state, 5'(e)) == PEND |-> referenced[e]);
        // A referenced entry keeps its spectrum, and its pending fill unless a reload of its
        // code makes it stale
        a_valid_kept: assert property (referenced[e] && entry_valid[e] |=>
            entry_valid[e] || !referenced[e]);
        a_fill_kept: assert property (referenced[e] && entry_fillable[e]
            && !(fill_grant_valid && fill_grant_entry == 5'(e))
            && !(inval_valid && inval_code == tag_code[5*e+:5]) |=>
            entry_fillable[e] || !referenced[e]);
    end

    // CACHE INVARIANTS
    // A stale entry counts as free in the tag check, because it is never shared again.
    a_cache_states: assert property (states_legal(entry_state));
    a_cache_tags_unique: assert property (
        live_tags_unique(entry_state & ~spread(stale), tag_code, tag_rate));
    a_cache_referenced_live: assert property (referenced_live(entry_state, referenced));
    a_cache_stale_held: assert property ((stale & ~referenced) == 32'd0);
    a_cache_fillable: assert property (entry_fillable == (pend_entries(entry_state) & referenced & ~stale));
    a_cache_flags: assert property ((entry_valid & entry_fillable) == 32'd0);
    a_fill_grant_pending: assert property (fill_grant_valid |->
        state_of(entry_state, fill_grant_entry) == PEND && referenced[fill_grant_entry]);
    a_fill_done_granted: assert property (fill_done_valid |->
        state_of(entry_state, fill_done_entry) inside {GRANT, DEAD});

    // SPECTRUM PORT
    // A slot either fills or multiplies, so reads and writes never mix within one entry pass.
    // A block may follow its entry's fill in the next slot, so it reads a granted entry whose
    // valid bit rises only after the block's first read. Each bin it reads must be written.
    a_spec_write_granted: assert property (spec_en && spec_we |->
        state_of(entry_state, spec_addr[13:9]) inside {GRANT, DEAD});
    a_spec_write_order: assert property (spec_en && spec_we
        && state_of(entry_state, spec_addr[13:9]) == GRANT |->
        {1'b0, spec_addr[8:0]} == written_of(written, spec_addr[13:9]));
    a_spec_read_filled: assert property (spec_en && !spec_we |->
        (state_of(entry_state, spec_addr[13:9]) == VALID
         || (state_of(entry_state, spec_addr[13:9]) == GRANT
             && {1'b0, spec_addr[8:0]} < written_of(written, spec_addr[13:9])))
        && referenced[spec_addr[13:9]] && !stale[spec_addr[13:9]]);
    a_spec_no_mix: assert property (spec_en && $past(spec_en) && spec_addr[8:0] != 9'd0 |->
        spec_we == $past(spec_we) && spec_addr[13:9] == $past(spec_addr[13:9]));

    // FILL STREAM
    a_fill_spacing: assert property (fill_launch |=> !fill_launch [* 511]);
    a_fill_rate: assert property (fill_launch |->
        launch_rate >= RATE_MIN && launch_rate <= RATE_MAX);
    a_fill_first: assert property (settle > 4 |-> m_fill_first == $past(fill_launch, 4));
    a_fill_valid: assert property (settle > 4 |-> m_fill_valid == (fill_left > 0));
    a_fill_zero: assert property (!m_fill_valid |-> m_fill_chips == 4'd0);

    // Each lane reads its chip from the current word or from a next word already fetched
    for (genvar lane = 0; lane < 4; lane++) begin : g_lane
        wire [3:0] chip_word = lane_chip_index[10*lane+6+:4];
        wire [3:0] word = lane_word[4*lane+:4];
        a_window: assert property (select_active |-> chip_word == word
            || (chip_word == word + 4'd1 && !lane_request[lane] && !lane_wait[lane]));
        a_chip_range: assert property (lane_chip_index[10*lane+:10] < 10'd1023);
    end

endmodule

bind brq_code brq_code_sva u_sva (
    .clk              (clk),
    .block_rst_n      (rst_n),
    .rst_n            (reset_n_reg),
    .code_load_go     (code_load_go),
    .code_busy        (code_busy),
    .code_loaded      (code_loaded),
    .code_in_use      (code_in_use),
    .ev_code_done     (ev_code_done),
    .ev_code_refused  (ev_code_refused),
    .ev_code_error    (ev_code_error),
    .load_code        (u_load.go_reg ? u_load.idx_reg : u_load.code_reg),
    .rd_req_valid     (rd_req_valid),
    .rd_req_ready     (rd_req_ready),
    .rd_req_addr      (rd_req_addr),
    .rd_req_len       (rd_req_len),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .rd_last          (rd_last),
    .inval_valid      (inval_valid),
    .inval_code       (inval_code),
    .chip_wr_valid    (chip_wr_valid),
    .chip_wr_ready    (chip_wr_ready),
    .chip_wr_word     (chip_wr_word),
    .chip_wr_data     (chip_wr_data),
    .sign_req_valid   (sign_req_valid),
    .sign_rsp_valid   (sign_rsp_valid),
    .sgn_chk_valid    (sgn_chk_valid),
    .sgn_chk_rsp_valid(sgn_chk_rsp_valid),
    .res_req_valid    (res_req_valid),
    .res_req_ready    (res_req_ready),
    .res_req_ctx      (res_req_ctx),
    .res_req_job      (res_req_job),
    .res_req_code     (res_req_code),
    .res_req_rate     (res_req_rate),
    .res_rsp_valid    (res_rsp_valid),
    .res_rsp_entry    (res_rsp_entry),
    .rel_mul_valid    (rel_mul_valid),
    .rel_mul_entry    (rel_mul_entry),
    .rel_sched_valid  (rel_sched_valid),
    .rel_sched_entry  (rel_sched_entry),
    .entry_state      (u_cache.state_now),
    .tag_code         (u_cache.tag_code_reg),
    .tag_rate         (u_cache.tag_rate_reg),
    .count            (u_cache.count_reg),
    .stale            (u_cache.stale_reg),
    .entry_valid      (entry_valid),
    .entry_fillable   (entry_fillable),
    .fill_grant_valid (fill_grant_valid),
    .fill_grant_entry (fill_grant_entry),
    .fill_done_valid  (fill_done_valid),
    .fill_done_entry  (fill_done_entry),
    .pick             (u_cache.pick_reg),
    .hit_onehot       (u_cache.hit_onehot),
    .candidates       (u_cache.candidates),
    .oldest_onehot    (u_cache.oldest_onehot),
    .rel_mul_onehot   (u_cache.rel_mul_hit),
    .rel_sched_onehot (u_cache.rel_sched_hit),
    .take_hit         (u_cache.take_hit),
    .take_new         (u_cache.take_new),
    .spec_en          (spec_en),
    .spec_we          (spec_we),
    .spec_addr        (spec_addr),
    .launch_valid     (launch_valid),
    .launch_kind      (launch_tag[1:0]),
    .launch_rate      (launch_rate),
    .m_fill_first     (m_fill_first),
    .m_fill_valid     (m_fill_valid),
    .m_fill_chips     (m_fill_chips),
    .select_active    (u_nco.active_reg),
    .lane_chip_index  ({u_nco.g_lane[3].u_lane.chip_reg, u_nco.g_lane[2].u_lane.chip_reg,
                        u_nco.g_lane[1].u_lane.chip_reg, u_nco.g_lane[0].u_lane.chip_reg}),
    .lane_word        ({u_nco.g_lane[3].u_lane.word_reg, u_nco.g_lane[2].u_lane.word_reg,
                        u_nco.g_lane[1].u_lane.word_reg, u_nco.g_lane[0].u_lane.word_reg}),
    .lane_request     (u_nco.lane_request),
    .lane_wait        (u_nco.lane_wait_reg)
);

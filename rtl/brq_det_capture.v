// Values of a final pass at the indices of the previous cell's kept peaks.
`include "brq_defs.vh"

module brq_det_capture (
    input wire clk,
    input wire rst_n,

    // FINAL PASS
    input wire                       s_valid,
    input wire                       s_first,
    input wire                       s_last,
    input wire [     `BRQ_CTX_W-1:0] s_ctx,    // with s_first
    input wire [`BRQ_LANE_ACC_W-1:0] s_data,
    input wire [   `BRQ_PHASE_W-1:0] s_base,   // lane 0 index, with s_first

    // TARGET LOOKUP, ONE CYCLE BEFORE THE DELAYED s_first
    output wire [    `BRQ_CTX_W-1:0] look_ctx,
    input  wire [               3:0] target_valid,
    input  wire [4*`BRQ_PHASE_W-1:0] target_index,

    // CAPTURED VALUES, ONE CYCLE AFTER THE DELAYED s_last
    output wire                    m_valid,
    output wire [4*`BRQ_ACC_W-1:0] m_value
);

    // The stream is delayed by DELAY cycles, so that the previous cell's kept peaks, which are
    // known ten cycles after its last word, are in place before this pass reaches its first word.
    localparam DELAY = 12;
    localparam ACC_W = `BRQ_ACC_W;
    localparam PHASE_W = `BRQ_PHASE_W;
    localparam DATA_W = `BRQ_LANE_ACC_W;

    integer index;

    // DELAY LINE
    reg [DATA_W-1:0] data_reg[0:DELAY-1];
    reg [DELAY-1:0] valid_reg;
    reg [DELAY-1:0] first_reg;
    reg [DELAY-1:0] last_reg;
    reg [`BRQ_CTX_W-1:0] ctx_reg;
    reg [PHASE_W-1:0] base_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {DELAY{1'b0}};
            first_reg <= {DELAY{1'b0}};
            last_reg  <= {DELAY{1'b0}};
        end else begin
            valid_reg <= {valid_reg[DELAY-2:0], s_valid};
            first_reg <= {first_reg[DELAY-2:0], s_valid && s_first};
            last_reg  <= {last_reg[DELAY-2:0], s_valid && s_last};
        end
    end

    always @(posedge clk) begin
        data_reg[0] <= s_data;
        for (index = 1; index < DELAY; index = index + 1) begin
            data_reg[index] <= data_reg[index-1];
        end
        if (s_valid && s_first) begin
            ctx_reg  <= s_ctx;
            base_reg <= s_base;
        end
    end

    // TARGET POSITIONS
    // Index g sits in lane (g - base)[10:9] at cycle (g - base)[8:0].
    wire look_valid = first_reg[DELAY-2];

    assign look_ctx = ctx_reg;

    reg [3:0] armed_reg;
    reg [8:0] when_reg[0:3];
    reg [1:0] where_reg[0:3];
    reg [4*PHASE_W-1:0] offset;

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            offset[index*PHASE_W+:PHASE_W] = target_index[index*PHASE_W+:PHASE_W] - base_reg;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            armed_reg <= 4'd0;
        end else if (look_valid) begin
            armed_reg <= target_valid;
        end
    end

    always @(posedge clk) begin
        for (index = 0; index < 4; index = index + 1) begin
            if (look_valid) begin
                when_reg[index]  <= offset[index*PHASE_W+:9];
                where_reg[index] <= offset[index*PHASE_W+9+:2];
            end
        end
    end

    // CAPTURE
    wire               delayed_valid = valid_reg[DELAY-1];
    wire               delayed_first = first_reg[DELAY-1];
    wire [ DATA_W-1:0] delayed_data = data_reg[DELAY-1];

    reg  [        8:0] time_reg;
    wire [        8:0] now = delayed_first ? 9'd0 : time_reg;
    reg  [4*ACC_W-1:0] value_reg;
    reg                done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            time_reg <= 9'd0;
            done_reg <= 1'b0;
        end else begin
            if (delayed_valid) begin
                time_reg <= now + 9'd1;
            end
            done_reg <= delayed_valid && last_reg[DELAY-1];
        end
    end

    always @(posedge clk) begin
        for (index = 0; index < 4; index = index + 1) begin
            if (delayed_valid && armed_reg[index] && now == when_reg[index]) begin
                value_reg[index*ACC_W+:ACC_W] <= delayed_data[where_reg[index]*ACC_W+:ACC_W];
            end
        end
    end

    assign m_valid = done_reg;
    assign m_value = value_reg;

endmodule

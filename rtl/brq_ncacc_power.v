// Squared magnitude of one correlation lane, aligned to the job exponent.
`include "brq_defs.vh"

module brq_ncacc_power (
    input  wire                   clk,
    input  wire [`BRQ_CPLX_W-1:0] s_data,        // {Q, I}
    input  wire                   shift_left,    // with the sample in the sixth stage
    input  wire [            7:0] shift_amount,  // with the sample in the sixth stage
    output wire [ `BRQ_ACC_W-1:0] m_value,       // truncated contribution
    output wire                   m_round,       // add one to round to nearest
    output wire                   m_over         // contribution above the accumulator range
);

    localparam DATA_W = `BRQ_DATA_W;
    localparam ACC_W = `BRQ_ACC_W;
    localparam WINDOW_W = 56;
    localparam [ACC_W-1:0] ACC_MAX = {ACC_W{1'b1}};

    // MAGNITUDES
    wire [DATA_W-1:0] in_i = s_data[DATA_W-1:0];
    wire [DATA_W-1:0] in_q = s_data[2*DATA_W-1:DATA_W];

    reg  [DATA_W-1:0] abs_i_reg;
    reg  [DATA_W-1:0] abs_q_reg;

    always @(posedge clk) begin
        abs_i_reg <= in_i[DATA_W-1] ? (~in_i + 1'b1) : in_i;
        abs_q_reg <= in_q[DATA_W-1] ? (~in_q + 1'b1) : in_q;
    end

    // BYTE PRODUCTS
    // With a = 256 h + l, the square needs l l, l h and h h only.
    reg [15:0] ll_i_reg;
    reg [15:0] lh_i_reg;
    reg [15:0] hh_i_reg;
    reg [15:0] ll_q_reg;
    reg [15:0] lh_q_reg;
    reg [15:0] hh_q_reg;

    always @(posedge clk) begin
        ll_i_reg <= abs_i_reg[7:0] * abs_i_reg[7:0];
        lh_i_reg <= abs_i_reg[7:0] * abs_i_reg[15:8];
        hh_i_reg <= abs_i_reg[15:8] * abs_i_reg[15:8];
        ll_q_reg <= abs_q_reg[7:0] * abs_q_reg[7:0];
        lh_q_reg <= abs_q_reg[7:0] * abs_q_reg[15:8];
        hh_q_reg <= abs_q_reg[15:8] * abs_q_reg[15:8];
    end

    // PARTIAL PRODUCTS l a AND h a
    reg [23:0] pp_i_low_reg;
    reg [23:0] pp_i_high_reg;
    reg [23:0] pp_q_low_reg;
    reg [23:0] pp_q_high_reg;

    always @(posedge clk) begin
        pp_i_low_reg  <= {lh_i_reg + {8'd0, ll_i_reg[15:8]}, ll_i_reg[7:0]};
        pp_i_high_reg <= {hh_i_reg + {8'd0, lh_i_reg[15:8]}, lh_i_reg[7:0]};
        pp_q_low_reg  <= {lh_q_reg + {8'd0, ll_q_reg[15:8]}, ll_q_reg[7:0]};
        pp_q_high_reg <= {hh_q_reg + {8'd0, lh_q_reg[15:8]}, lh_q_reg[7:0]};
    end

    // SQUARES, MIDDLE BITS
    wire [16:0] mid_i = {1'b0, pp_i_high_reg[15:0]} + {1'b0, pp_i_low_reg[23:8]};
    wire [16:0] mid_q = {1'b0, pp_q_high_reg[15:0]} + {1'b0, pp_q_low_reg[23:8]};

    reg  [15:0] sq_i_low_reg;
    reg  [15:0] sq_q_low_reg;
    reg  [ 7:0] sq_i_mid_reg;
    reg  [ 7:0] sq_q_mid_reg;
    reg  [ 7:0] sq_i_top_reg;
    reg  [ 7:0] sq_q_top_reg;
    reg         carry_i_reg;
    reg         carry_q_reg;

    always @(posedge clk) begin
        sq_i_low_reg <= {mid_i[7:0], pp_i_low_reg[7:0]};
        sq_q_low_reg <= {mid_q[7:0], pp_q_low_reg[7:0]};
        sq_i_mid_reg <= mid_i[15:8];
        sq_q_mid_reg <= mid_q[15:8];
        sq_i_top_reg <= pp_i_high_reg[23:16];
        sq_q_top_reg <= pp_q_high_reg[23:16];
        carry_i_reg  <= mid_i[16];
        carry_q_reg  <= mid_q[16];
    end

    // POWER, LOW HALF
    wire [16:0] power_low = {1'b0, sq_i_low_reg} + {1'b0, sq_q_low_reg};

    reg  [15:0] power_low_reg;
    reg         power_carry_reg;
    reg  [15:0] sq_i_high_reg;
    reg  [15:0] sq_q_high_reg;

    always @(posedge clk) begin
        power_low_reg   <= power_low[15:0];
        power_carry_reg <= power_low[16];
        sq_i_high_reg   <= {sq_i_top_reg + {7'd0, carry_i_reg}, sq_i_mid_reg};
        sq_q_high_reg   <= {sq_q_top_reg + {7'd0, carry_q_reg}, sq_q_mid_reg};
    end

    // POWER, HIGH HALF
    // The sum of two squares of 16-bit values is at most 2^31, so no carry leaves bit 31.
    reg [31:0] power_reg;

    always @(posedge clk) begin
        power_reg <= {sq_i_high_reg + sq_q_high_reg + {15'd0, power_carry_reg}, power_low_reg};
    end

    // COARSE SHIFT
    // A right shift rounds to nearest. The rounding bit is the highest bit shifted out, which is
    // kept here as the guard bit of the coarse shift and picked after the fine shift; it enters
    // the accumulator as a carry, so no adder is spent on it.
    wire [WINDOW_W-1:0] power_window = {{(WINDOW_W - 32) {1'b0}}, power_reg};
    wire [         4:0] coarse = {shift_amount[4:3], 3'b000};
    reg                 guard;

    always @(*) begin
        case (shift_amount[4:3])
            2'd1: guard = power_reg[7];
            2'd2: guard = power_reg[15];
            2'd3: guard = power_reg[23];
            default: guard = 1'b0;
        endcase
    end

    reg [WINDOW_W-1:0] window_reg;
    reg [         2:0] fine_reg;
    reg                left_reg;
    reg                lost_reg;
    reg                guard_reg;

    // The direction and fine shift of every lane and of each half of the shifter have their
    // own registers, which synthesis would otherwise merge across the lanes.
    reg [         2:0] fine_over_reg;
    reg                left_over_reg;

    (* keep *)
    always @(posedge clk) begin
        fine_reg      <= shift_amount[2:0];
        left_reg      <= shift_left;
        fine_over_reg <= shift_amount[2:0];
        left_over_reg <= shift_left;
    end

    always @(posedge clk) begin
        lost_reg  <= 1'b0;
        guard_reg <= 1'b0;
        if (!shift_left) begin
            if (shift_amount >= 8'd32) begin
                window_reg <= {WINDOW_W{1'b0}};
            end else begin
                window_reg <= power_window >> coarse;
                guard_reg  <= guard;
            end
        end else if (shift_amount >= 8'd24) begin
            window_reg <= {WINDOW_W{1'b0}};
            lost_reg   <= |power_reg;
        end else begin
            window_reg <= power_window << coarse;
        end
    end

    // FINE SHIFT AND RANGE
    wire [WINDOW_W-1:0] aligned = left_reg ? (window_reg << fine_reg) : (window_reg >> fine_reg);
    wire [WINDOW_W-1:0] aligned_over = left_over_reg ? (window_reg << fine_over_reg) :
        (window_reg >> fine_over_reg);
    wire unused_aligned = ^{aligned[WINDOW_W-1:ACC_W], aligned_over[ACC_W-1:0]};
    wire [7:0] below = {window_reg[6:0], guard_reg};
    wire over = lost_reg | (|aligned_over[WINDOW_W-1:ACC_W]);

    reg [ACC_W-1:0] value_reg;
    reg round_reg;
    reg over_reg;

    always @(posedge clk) begin
        value_reg <= over ? ACC_MAX : aligned[ACC_W-1:0];
        round_reg <= !left_reg && !over && below[fine_reg];
        over_reg  <= over;
    end

    assign m_value = value_reg;
    assign m_round = round_reg;
    assign m_over  = over_reg;

endmodule

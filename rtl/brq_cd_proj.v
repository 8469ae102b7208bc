// Projection of one satellite's geometry on a bearing, with its rho step and row start.
`include "brq_defs.vh"

module brq_cd_proj (
    input wire clk,
    input wire rst_n,

    // REQUEST
    input wire                       flush,     // drops every request in flight
    input wire                       in_valid,
    input wire [     `BRQ_SAT_W-1:0] in_sat,
    input wire                       in_next,   // for the next bearing
    input wire [`BRQ_CD_THETA_W-1:0] in_theta,
    input wire [  `BRQ_CD_RHO_W-1:0] in_rho,
    input wire [               15:0] in_step,

    // GEOMETRY OF THE ACTIVE STATE
    input wire [`BRQ_NSAT*`BRQ_CD_PROJ_W-1:0] geo_tauref,
    input wire [            `BRQ_NSAT*16-1:0] geo_hn,
    input wire [            `BRQ_NSAT*16-1:0] geo_he,

    // RESULT
    output wire [    `BRQ_NSAT-1:0] out_current,  // by satellite
    output wire [    `BRQ_NSAT-1:0] out_next,     // by satellite
    output wire [`BRQ_CD_TAU_W-1:0] out_step,
    output wire [`BRQ_CD_TAU_W-1:0] out_base
);

    localparam STAGES = 13;
    localparam NSAT = `BRQ_NSAT;
    localparam SAT_W = `BRQ_SAT_W;
    localparam RHO_W = `BRQ_CD_RHO_W;
    localparam TAU_W = `BRQ_CD_TAU_W;

    genvar stage;
    genvar sat;

    // CONTROL PIPELINE
    reg [STAGES-1:1] valid_reg;
    reg [SAT_W:0] id_reg[1:STAGES-1];  // {next, sat}

    always @(posedge clk) begin
        if (!rst_n || flush) begin
            valid_reg <= {(STAGES - 1) {1'b0}};
        end else begin
            valid_reg <= {valid_reg[STAGES-2:1], in_valid};
        end
    end

    always @(posedge clk) begin
        id_reg[1] <= {in_next, in_sat};
    end

    generate
        for (stage = 2; stage < STAGES; stage = stage + 1) begin : g_id
            always @(posedge clk) begin
                id_reg[stage] <= id_reg[stage-1];
            end
        end
    endgenerate

    // SATELLITE SELECTS
    // The satellite is decoded in the last stage, so that each base takes its set and next
    // enables straight from a register of its own.
    reg [NSAT-1:0] current_reg;
    reg [NSAT-1:0] next_reg;

    wire last_valid = valid_reg[STAGES-1];
    wire last_next = id_reg[STAGES-1][SAT_W];
    wire [SAT_W-1:0] last_sat = id_reg[STAGES-1][SAT_W-1:0];

    generate
        for (sat = 0; sat < NSAT; sat = sat + 1) begin : g_select
            always @(posedge clk) begin
                if (!rst_n || flush) begin
                    current_reg[sat] <= 1'b0;
                    next_reg[sat]    <= 1'b0;
                end else begin
                    current_reg[sat] <= last_valid && !last_next && last_sat == sat;
                    next_reg[sat]    <= last_valid && last_next && last_sat == sat;
                end
            end
        end
    endgenerate

    // TABLE INDICES
    wire [1:0] sin_quadrant = in_theta[9:8];
    wire [1:0] cos_quadrant = in_theta[9:8] + 2'd1;
    wire [8:0] mirror = 9'd256 - {1'b0, in_theta[7:0]};

    reg [8:0] sin_index_reg;
    reg [8:0] cos_index_reg;
    reg [1:0] sign_reg;
    reg [RHO_W-1:0] rho_reg[1:7];
    reg [15:0] step_reg[1:7];
    reg [`BRQ_CD_PROJ_W-1:0] tauref_reg[1:12];
    reg signed [15:0] hn_reg[1:2];
    reg signed [15:0] he_reg[1:2];

    always @(posedge clk) begin
        sin_index_reg <= sin_quadrant[0] ? mirror : {1'b0, in_theta[7:0]};
        cos_index_reg <= cos_quadrant[0] ? mirror : {1'b0, in_theta[7:0]};
        sign_reg      <= {cos_quadrant[1], sin_quadrant[1]};
        rho_reg[1]    <= in_rho;
        step_reg[1]   <= in_step;
        tauref_reg[1] <= geo_tauref[in_sat*`BRQ_CD_PROJ_W+:`BRQ_CD_PROJ_W];
        hn_reg[1]     <= geo_hn[in_sat*16+:16];
        he_reg[1]     <= geo_he[in_sat*16+:16];
    end

    generate
        for (stage = 2; stage <= 12; stage = stage + 1) begin : g_tauref
            always @(posedge clk) begin
                tauref_reg[stage] <= tauref_reg[stage-1];
            end
        end
        for (stage = 2; stage <= 7; stage = stage + 1) begin : g_operands
            always @(posedge clk) begin
                rho_reg[stage]  <= rho_reg[stage-1];
                step_reg[stage] <= step_reg[stage-1];
            end
        end
        for (stage = 2; stage <= 2; stage = stage + 1) begin : g_coefficients
            always @(posedge clk) begin
                hn_reg[stage] <= hn_reg[stage-1];
                he_reg[stage] <= he_reg[stage-1];
            end
        end
    endgenerate

    // TABLE LOOKUP
    wire [14:0] sin_magnitude;
    wire [14:0] cos_magnitude;

    brq_cd_sin u_sin (
        .index(sin_index_reg),
        .value(sin_magnitude)
    );

    brq_cd_sin u_cos (
        .index(cos_index_reg),
        .value(cos_magnitude)
    );

    reg [14:0] sin_magnitude_reg;
    reg [14:0] cos_magnitude_reg;
    reg [ 1:0] sign2_reg;
    always @(posedge clk) begin
        sin_magnitude_reg <= sin_magnitude;
        cos_magnitude_reg <= cos_magnitude;
        sign2_reg <= sign_reg;
    end

    wire signed [15:0] sin_next = sign2_reg[0] ? -$signed(
        {1'b0, sin_magnitude_reg}
    ) : $signed(
        {1'b0, sin_magnitude_reg}
    );
    wire signed [15:0] cos_next = sign2_reg[1] ? -$signed(
        {1'b0, cos_magnitude_reg}
    ) : $signed(
        {1'b0, cos_magnitude_reg}
    );

    // COEFFICIENT PRODUCTS
    // Each 16x16 product is formed from four byte products. The upper bytes are signed. The
    // table values take two copies, one for each byte of the coefficient, so that no register
    // drives more than one byte product. The block is marked keep so that synthesis does not
    // merge the copies. The coefficients take two copies in the same way, one for each byte of
    // the table value.
    reg [31:0] sin_copies_reg;  // for he[7:0], he[15:8]
    reg [31:0] cos_copies_reg;  // for hn[7:0], hn[15:8]
    reg [31:0] hn_copies_reg;  // for cos[7:0], cos[15:8]
    reg [31:0] he_copies_reg;  // for sin[7:0], sin[15:8]

    (* keep *)
    always @(posedge clk) begin
        sin_copies_reg <= {2{sin_next}};
        cos_copies_reg <= {2{cos_next}};
        hn_copies_reg  <= {2{hn_reg[2]}};
        he_copies_reg  <= {2{he_reg[2]}};
    end

    wire signed [15:0] hn_low = hn_copies_reg[15:0];
    wire signed [15:0] hn_high = hn_copies_reg[31:16];
    wire signed [15:0] he_low = he_copies_reg[15:0];
    wire signed [15:0] he_high = he_copies_reg[31:16];
    wire signed [15:0] cos_low = cos_copies_reg[15:0];
    wire signed [15:0] cos_high = cos_copies_reg[31:16];
    wire signed [15:0] sin_low = sin_copies_reg[15:0];
    wire signed [15:0] sin_high = sin_copies_reg[31:16];

    reg [15:0] north_00_reg;
    reg signed [15:0] north_10_reg;
    reg signed [15:0] north_01_reg;
    reg signed [15:0] north_11_reg;
    reg [15:0] east_00_reg;
    reg signed [15:0] east_10_reg;
    reg signed [15:0] east_01_reg;
    reg signed [15:0] east_11_reg;

    wire signed [17:0] north_10 = $signed(hn_low[15:8]) * $signed({1'b0, cos_high[7:0]});
    wire signed [17:0] north_01 = $signed({1'b0, hn_high[7:0]}) * $signed(cos_low[15:8]);
    wire signed [17:0] east_10 = $signed(he_low[15:8]) * $signed({1'b0, sin_high[7:0]});
    wire signed [17:0] east_01 = $signed({1'b0, he_high[7:0]}) * $signed(sin_low[15:8]);
    wire unused_cross = ^{north_10[17:16], north_01[17:16], east_10[17:16], east_01[17:16]};

    always @(posedge clk) begin
        north_00_reg <= hn_low[7:0] * cos_low[7:0];
        north_10_reg <= north_10[15:0];
        north_01_reg <= north_01[15:0];
        north_11_reg <= $signed(hn_high[15:8]) * $signed(cos_high[15:8]);
        east_00_reg  <= he_low[7:0] * sin_low[7:0];
        east_10_reg  <= east_10[15:0];
        east_01_reg  <= east_01[15:0];
        east_11_reg  <= $signed(he_high[15:8]) * $signed(sin_high[15:8]);
    end

    // ROUNDED PROJECTION
    // The byte products are summed by position across both axes, with the rounding constant
    // in the low sum, so that no stage holds more than one add of about 16 bits.
    reg [16:0] low_sum_reg;
    reg signed [16:0] north_cross_reg;
    reg signed [16:0] east_cross_reg;
    reg [15:0] top_sum_reg;

    always @(posedge clk) begin
        low_sum_reg     <= {1'b0, north_00_reg} + {1'b0, east_00_reg};
        north_cross_reg <= north_10_reg + north_01_reg;
        east_cross_reg  <= east_10_reg + east_01_reg;
        top_sum_reg     <= north_11_reg + east_11_reg;
    end

    reg [16:0] low_round_reg;
    reg signed [17:0] cross_sum_reg;
    reg [15:0] top_sum2_reg;

    always @(posedge clk) begin
        low_round_reg <= low_sum_reg + 17'd128;
        cross_sum_reg <= north_cross_reg + east_cross_reg;
        top_sum2_reg  <= top_sum_reg;
    end

    reg [ 8:0] proj_byte_reg;
    reg [15:0] proj_upper_reg;

    always @(posedge clk) begin
        proj_byte_reg <= {1'b0, low_round_reg[15:8]} + {1'b0, cross_sum_reg[7:0]};
        proj_upper_reg <= top_sum2_reg + {{6{cross_sum_reg[17]}}, cross_sum_reg[17:8]} +
            {15'd0, low_round_reg[16]};
    end

    // OPERAND COPIES
    // The projection is held once for each byte of the step and rho that it meets (s0, s1,
    // r0, r1, r2), and the step and rho once for each byte of the projection, so that no
    // register drives more than one byte product. The block is marked keep so that
    // synthesis does not merge the copies.
    localparam PROJ_W = `BRQ_CD_PROJ_W;

    wire [PROJ_W-1:0] proj_next = {proj_upper_reg + {15'd0, proj_byte_reg[8]}, proj_byte_reg[7:0]};
    reg [5*PROJ_W-1:0] proj_copies_reg;
    reg [3*RHO_W-1:0] rho_copies_reg;
    reg [3*16-1:0] step_copies_reg;

    (* keep *)
    always @(posedge clk) begin
        proj_copies_reg <= {5{proj_next}};
        rho_copies_reg  <= {3{rho_reg[7]}};
        step_copies_reg <= {3{step_reg[7]}};
    end

    // STEP AND ROW START PRODUCTS
    // Byte products of the step (s), rho (r) and the projection (p), named by partner: p0_s1
    // is byte 0 of the projection's copy for s1, and s1_p0 byte 1 of the step's copy for p0.
    // Bytes p2 and r2 are signed, and terms that only reach bits 31:16 keep their low 16 bits.
    wire [7:0] p0_s0 = proj_copies_reg[0*PROJ_W+0+:8];
    wire [7:0] p1_s0 = proj_copies_reg[0*PROJ_W+8+:8];
    wire signed [7:0] p2_s0 = proj_copies_reg[0*PROJ_W+16+:8];
    wire [7:0] p0_s1 = proj_copies_reg[1*PROJ_W+0+:8];
    wire [7:0] p1_s1 = proj_copies_reg[1*PROJ_W+8+:8];
    wire signed [7:0] p2_s1 = proj_copies_reg[1*PROJ_W+16+:8];
    wire [7:0] p0_r0 = proj_copies_reg[2*PROJ_W+0+:8];
    wire [7:0] p1_r0 = proj_copies_reg[2*PROJ_W+8+:8];
    wire signed [7:0] p2_r0 = proj_copies_reg[2*PROJ_W+16+:8];
    wire [7:0] p0_r1 = proj_copies_reg[3*PROJ_W+0+:8];
    wire [7:0] p1_r1 = proj_copies_reg[3*PROJ_W+8+:8];
    wire signed [7:0] p2_r1 = proj_copies_reg[3*PROJ_W+16+:8];
    wire [7:0] p0_r2 = proj_copies_reg[4*PROJ_W+0+:8];
    wire [7:0] p1_r2 = proj_copies_reg[4*PROJ_W+8+:8];
    wire [7:0] s0_p0 = step_copies_reg[0*16+0+:8];
    wire [7:0] s1_p0 = step_copies_reg[0*16+8+:8];
    wire [7:0] s0_p1 = step_copies_reg[1*16+0+:8];
    wire [7:0] s1_p1 = step_copies_reg[1*16+8+:8];
    wire [7:0] s0_p2 = step_copies_reg[2*16+0+:8];
    wire [7:0] s1_p2 = step_copies_reg[2*16+8+:8];
    wire [7:0] r0_p0 = rho_copies_reg[0*RHO_W+0+:8];
    wire [7:0] r1_p0 = rho_copies_reg[0*RHO_W+8+:8];
    wire signed [7:0] r2_p0 = rho_copies_reg[0*RHO_W+16+:8];
    wire [7:0] r0_p1 = rho_copies_reg[1*RHO_W+0+:8];
    wire [7:0] r1_p1 = rho_copies_reg[1*RHO_W+8+:8];
    wire signed [7:0] r2_p1 = rho_copies_reg[1*RHO_W+16+:8];
    wire [7:0] r0_p2 = rho_copies_reg[2*RHO_W+0+:8];
    wire [7:0] r1_p2 = rho_copies_reg[2*RHO_W+8+:8];

    wire signed [16:0] s0p2 = $signed({1'b0, s0_p2}) * p2_s0;
    wire signed [16:0] s1p2 = $signed({1'b0, s1_p2}) * p2_s1;
    wire signed [16:0] r0p2 = $signed({1'b0, r0_p2}) * p2_r0;
    wire signed [16:0] r1p2 = $signed({1'b0, r1_p2}) * p2_r1;
    wire signed [16:0] r2p0 = r2_p0 * $signed({1'b0, p0_r2});
    wire signed [16:0] r2p1 = r2_p1 * $signed({1'b0, p1_r2});
    wire unused_products = ^{
        s0p2[16],
        s1p2[16:8],
        r0p2[16],
        r1p2[16:8],
        r2p0[16],
        r2p1[16:8],
        low_round_reg[7:0],
        proj_copies_reg[4*PROJ_W+16+:8],
        rho_copies_reg[2*RHO_W+16+:8]
    };

    reg [15:0] s0p0_reg;
    reg [15:0] s1p0_reg;
    reg [15:0] s0p1_reg;
    reg [15:0] s1p1_reg;
    reg [15:0] s0p2_reg;
    reg [7:0] s1p2_reg;
    reg [15:0] r0p0_reg;
    reg [15:0] r1p0_reg;
    reg [15:0] r0p1_reg;
    reg [15:0] r1p1_reg;
    reg [15:0] r0p2_reg;
    reg [7:0] r1p2_reg;
    reg [15:0] r2p0_reg;
    reg [7:0] r2p1_reg;

    always @(posedge clk) begin
        s0p0_reg <= s0_p0 * p0_s0;
        s1p0_reg <= s1_p0 * p0_s1;
        s0p1_reg <= s0_p1 * p1_s0;
        s1p1_reg <= s1_p1 * p1_s1;
        s0p2_reg <= s0p2[15:0];
        s1p2_reg <= s1p2[7:0];
        r0p0_reg <= r0_p0 * p0_r0;
        r1p0_reg <= r1_p0 * p0_r1;
        r0p1_reg <= r0_p1 * p1_r0;
        r1p1_reg <= r1_p1 * p1_r1;
        r0p2_reg <= r0p2[15:0];
        r1p2_reg <= r1p2[7:0];
        r2p0_reg <= r2p0[15:0];
        r2p1_reg <= r2p1[7:0];
    end

    // Products with 16 bits of one operand
    reg [23:0] step_a_reg;
    reg [23:0] step_b_reg;
    reg [15:0] step_c_reg;
    reg [23:0] rho_a_reg;
    reg [23:0] rho_b_reg;
    reg [15:0] rho_c_reg;
    reg [15:0] rho_d_reg;

    always @(posedge clk) begin
        step_a_reg <= {s1p0_reg + {8'd0, s0p0_reg[15:8]}, s0p0_reg[7:0]};
        step_b_reg <= {s1p1_reg + {8'd0, s0p1_reg[15:8]}, s0p1_reg[7:0]};
        step_c_reg <= {s1p2_reg + s0p2_reg[15:8], s0p2_reg[7:0]};
        rho_a_reg  <= {r1p0_reg + {8'd0, r0p0_reg[15:8]}, r0p0_reg[7:0]};
        rho_b_reg  <= {r1p1_reg + {8'd0, r0p1_reg[15:8]}, r0p1_reg[7:0]};
        rho_c_reg  <= {r1p2_reg + r0p2_reg[15:8], r0p2_reg[7:0]};
        rho_d_reg  <= {r2p1_reg + r2p0_reg[15:8], r2p0_reg[7:0]};
    end

    reg [31:0] step_low_reg;
    reg [15:0] step_high_reg;
    reg [31:0] rho_low_reg;
    reg [15:0] cross_reg;

    always @(posedge clk) begin
        step_low_reg  <= {8'd0, step_a_reg} + {step_b_reg, 8'd0};
        step_high_reg <= step_c_reg;
        rho_low_reg   <= {8'd0, rho_a_reg} + {rho_b_reg, 8'd0};
        cross_reg     <= rho_c_reg + rho_d_reg;
    end

    // ROW START
    // The low half of rho p is final a stage before the high half, so the row start adds it
    // to the table value in parallel.
    reg [TAU_W-1:0] step_out_reg[12:13];
    reg [15:0] rho_proj_high_reg;
    reg [16:0] base_low_reg;
    reg [TAU_W-1:0] base_reg;

    always @(posedge clk) begin
        step_out_reg[12] <= {step_low_reg[31:16] + step_high_reg, step_low_reg[15:0]};
        step_out_reg[13] <= step_out_reg[12];
        rho_proj_high_reg <= rho_low_reg[31:16] + cross_reg;
        base_low_reg <= {1'b0, tauref_reg[11][7:0], 8'd0} + {1'b0, rho_low_reg[15:0]};
        base_reg <= {
            tauref_reg[12][23:8] + rho_proj_high_reg + {15'd0, base_low_reg[16]}, base_low_reg[15:0]
        };
    end

    assign out_current = current_reg;
    assign out_next    = next_reg;
    assign out_step    = step_out_reg[13];
    assign out_base    = base_reg;

endmodule

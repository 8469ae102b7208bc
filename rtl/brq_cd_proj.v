// Projection of one satellite's geometry on a bearing, with its rho step and row start.
`include "brq_defs.vh"

module brq_cd_proj (
    input wire clk,
    input wire rst_n,

    // REQUEST
    input wire                       in_valid,
    input wire [     `BRQ_SAT_W-1:0] in_sat,
    input wire [                1:0] in_tag,
    input wire [`BRQ_CD_THETA_W-1:0] in_theta,
    input wire [  `BRQ_CD_RHO_W-1:0] in_rho,
    input wire [               15:0] in_step,

    // GEOMETRY OF THE ACTIVE STATE
    input wire [`BRQ_NSAT*`BRQ_CD_PROJ_W-1:0] geo_tauref,
    input wire [            `BRQ_NSAT*16-1:0] geo_hn,
    input wire [            `BRQ_NSAT*16-1:0] geo_he,

    // RESULT
    output wire                     out_valid,
    output wire [   `BRQ_SAT_W-1:0] out_sat,
    output wire [              1:0] out_tag,
    output wire [`BRQ_CD_TAU_W-1:0] out_step,
    output wire [`BRQ_CD_TAU_W-1:0] out_base
);

    localparam STAGES = 12;
    localparam SAT_W = `BRQ_SAT_W;
    localparam RHO_W = `BRQ_CD_RHO_W;
    localparam TAU_W = `BRQ_CD_TAU_W;

    genvar stage;

    // CONTROL PIPELINE
    reg [STAGES:1] valid_reg;
    reg [SAT_W+1:0] id_reg[1:STAGES];  // {tag, sat}

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= {STAGES{1'b0}};
        end else begin
            valid_reg <= {valid_reg[STAGES-1:1], in_valid};
        end
    end

    always @(posedge clk) begin
        id_reg[1] <= {in_tag, in_sat};
    end

    generate
        for (stage = 2; stage <= STAGES; stage = stage + 1) begin : g_id
            always @(posedge clk) begin
                id_reg[stage] <= id_reg[stage-1];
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
    reg [`BRQ_CD_PROJ_W-1:0] tauref_reg[1:11];
    reg signed [15:0] hn_reg[1:3];
    reg signed [15:0] he_reg[1:3];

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
        for (stage = 2; stage <= 11; stage = stage + 1) begin : g_tauref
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
        for (stage = 2; stage <= 3; stage = stage + 1) begin : g_coefficients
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
    reg [1:0] sign2_reg;
    reg signed [15:0] sin_reg;
    reg signed [15:0] cos_reg;

    always @(posedge clk) begin
        sin_magnitude_reg <= sin_magnitude;
        cos_magnitude_reg <= cos_magnitude;
        sign2_reg <= sign_reg;
        sin_reg <= sign2_reg[0] ? -$signed(
            {1'b0, sin_magnitude_reg}
        ) : $signed(
            {1'b0, sin_magnitude_reg}
        );
        cos_reg <= sign2_reg[1] ? -$signed(
            {1'b0, cos_magnitude_reg}
        ) : $signed(
            {1'b0, cos_magnitude_reg}
        );
    end

    // COEFFICIENT PRODUCTS
    reg signed [24:0] north_low_reg;
    reg signed [23:0] north_high_reg;
    reg signed [24:0] east_low_reg;
    reg signed [23:0] east_high_reg;
    reg        [31:0] north_reg;
    reg        [31:0] east_reg;

    always @(posedge clk) begin
        north_low_reg  <= hn_reg[3] * $signed({1'b0, cos_reg[7:0]});
        north_high_reg <= hn_reg[3] * $signed(cos_reg[15:8]);
        east_low_reg   <= he_reg[3] * $signed({1'b0, sin_reg[7:0]});
        east_high_reg  <= he_reg[3] * $signed(sin_reg[15:8]);
        north_reg      <= {{7{north_low_reg[24]}}, north_low_reg} + {north_high_reg, 8'd0};
        east_reg       <= {{7{east_low_reg[24]}}, east_low_reg} + {east_high_reg, 8'd0};
    end

    // ROUNDED PROJECTION
    reg [8:0] sum_low_reg;  // bits 16:8 of the rounded low sum
    reg [15:0] north_high_half_reg;
    reg [15:0] east_high_half_reg;
    reg [`BRQ_CD_PROJ_W-1:0] proj_reg;
    wire [16:0] sum_low = {1'b0, north_reg[15:0]} + {1'b0, east_reg[15:0]} + 17'd128;

    always @(posedge clk) begin
        sum_low_reg <= sum_low[16:8];
        north_high_half_reg <= north_reg[31:16];
        east_high_half_reg <= east_reg[31:16];
        proj_reg <= {
            north_high_half_reg + east_high_half_reg + {15'd0, sum_low_reg[8]}, sum_low_reg[7:0]
        };
    end

    // STEP AND ROW START PRODUCTS
    wire [15:0] proj_low = proj_reg[15:0];
    wire signed [7:0] proj_high = proj_reg[23:16];
    wire [15:0] rho_low = rho_reg[7][15:0];
    wire signed [7:0] rho_high = rho_reg[7][23:16];

    reg [23:0] step_a_reg;
    reg [23:0] step_b_reg;
    reg [15:0] step_c_reg;
    reg [23:0] rho_a_reg;
    reg [23:0] rho_b_reg;
    reg [15:0] rho_c_reg;
    reg [15:0] rho_d_reg;

    wire signed [24:0] step_c_full = $signed({1'b0, step_reg[7]}) * proj_high;
    wire signed [24:0] rho_c_full = $signed({1'b0, rho_low}) * proj_high;
    wire signed [24:0] rho_d_full = rho_high * $signed({1'b0, proj_low});
    wire unused_products = ^{step_c_full[24:16], rho_c_full[24:16], rho_d_full[24:16], sum_low[7:0]};

    always @(posedge clk) begin
        step_a_reg <= step_reg[7] * proj_low[7:0];
        step_b_reg <= step_reg[7] * proj_low[15:8];
        step_c_reg <= step_c_full[15:0];
        rho_a_reg  <= rho_low * proj_low[7:0];
        rho_b_reg  <= rho_low * proj_low[15:8];
        rho_c_reg  <= rho_c_full[15:0];
        rho_d_reg  <= rho_d_full[15:0];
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

    reg [TAU_W-1:0] step_out_reg [10:12];
    reg [TAU_W-1:0] rho_proj_reg;

    always @(posedge clk) begin
        step_out_reg[10] <= {step_low_reg[31:16] + step_high_reg, step_low_reg[15:0]};
        step_out_reg[11] <= step_out_reg[10];
        step_out_reg[12] <= step_out_reg[11];
        rho_proj_reg     <= {rho_low_reg[31:16] + cross_reg, rho_low_reg[15:0]};
    end

    // ROW START
    reg [16:0] base_low_reg;
    reg [15:0] rho_proj_high_reg;
    reg [TAU_W-1:0] base_reg;

    always @(posedge clk) begin
        base_low_reg <= {1'b0, tauref_reg[10][7:0], 8'd0} + {1'b0, rho_proj_reg[15:0]};
        rho_proj_high_reg <= rho_proj_reg[31:16];
        base_reg <= {
            tauref_reg[11][23:8] + rho_proj_high_reg + {15'd0, base_low_reg[16]}, base_low_reg[15:0]
        };
    end

    assign out_valid = valid_reg[STAGES];
    assign out_sat   = id_reg[STAGES][SAT_W-1:0];
    assign out_tag   = id_reg[STAGES][SAT_W+1:SAT_W];
    assign out_step  = step_out_reg[12];
    assign out_base  = base_reg;

endmodule

// Four largest of eight keyed entries, sorted, in two stages.
module brq_det_top4 #(
    parameter KEY_W  = 36,
    parameter DATA_W = 48
) (
    input  wire                clk,
    input  wire [ 8*KEY_W-1:0] s_key,   // an empty entry has an all-zero key
    input  wire [8*DATA_W-1:0] s_data,
    output wire [ 4*KEY_W-1:0] m_key,   // rank 0 first
    output wire [4*DATA_W-1:0] m_data
);

    localparam ITEMS = 8;
    localparam SEG_W = 12;
    localparam SEGS = (KEY_W + SEG_W - 1) / SEG_W;
    localparam PAD_W = SEGS * SEG_W;

    genvar row;
    genvar col;
    genvar seg;
    integer index;
    integer other;

    // SEGMENT COMPARES
    // Every ordered pair compares its keys segment by segment, and the next stage joins them.
    wire [ITEMS*ITEMS*SEGS-1:0] seg_gt;
    wire [ITEMS*ITEMS*SEGS-1:0] seg_eq;

    generate
        for (row = 0; row < ITEMS; row = row + 1) begin : g_row
            for (col = 0; col < ITEMS; col = col + 1) begin : g_col
                wire [PAD_W-1:0] key_a = {{(PAD_W - KEY_W) {1'b0}}, s_key[row*KEY_W+:KEY_W]};
                wire [PAD_W-1:0] key_b = {{(PAD_W - KEY_W) {1'b0}}, s_key[col*KEY_W+:KEY_W]};
                for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
                    assign seg_gt[(row*ITEMS+col)*SEGS+seg] =
                        key_a[seg*SEG_W+:SEG_W] > key_b[seg*SEG_W+:SEG_W];
                    assign seg_eq[(row*ITEMS+col)*SEGS+seg] =
                        key_a[seg*SEG_W+:SEG_W] == key_b[seg*SEG_W+:SEG_W];
                end
            end
        end
    endgenerate

    reg [ITEMS*ITEMS*SEGS-1:0] seg_gt_reg;
    reg [ITEMS*ITEMS*SEGS-1:0] seg_eq_reg;
    reg [     ITEMS*KEY_W-1:0] key_reg;
    reg [    ITEMS*DATA_W-1:0] data_reg;

    always @(posedge clk) begin
        seg_gt_reg <= seg_gt;
        seg_eq_reg <= seg_eq;
        key_reg    <= s_key;
        data_reg   <= s_data;
    end

    // RANKS
    // An entry ranks below every larger key and below equal keys at lower positions, so the
    // ranks are distinct even among empty entries.
    wire [ITEMS*ITEMS-1:0] ahead;

    generate
        for (row = 0; row < ITEMS; row = row + 1) begin : g_ahead_row
            for (col = 0; col < ITEMS; col = col + 1) begin : g_ahead_col
                wire    [SEGS-1:0] gt = seg_gt_reg[(row*ITEMS+col)*SEGS+:SEGS];
                wire    [SEGS-1:0] eq = seg_eq_reg[(row*ITEMS+col)*SEGS+:SEGS];
                reg                greater;
                reg                equal;
                integer            part;

                always @(*) begin
                    greater = 1'b0;
                    equal   = 1'b1;
                    for (part = SEGS - 1; part >= 0; part = part - 1) begin
                        greater = greater || (equal && gt[part]);
                        equal   = equal && eq[part];
                    end
                end

                assign ahead[row*ITEMS+col] = greater || (equal && row < col);
            end
        end
    endgenerate

    reg [3:0] rank[0:ITEMS-1];
    reg [4*KEY_W-1:0] out_key;
    reg [4*DATA_W-1:0] out_data;

    always @(*) begin
        for (index = 0; index < ITEMS; index = index + 1) begin
            rank[index] = 4'd0;
            for (other = 0; other < ITEMS; other = other + 1) begin
                if (other != index && ahead[other*ITEMS+index]) begin
                    rank[index] = rank[index] + 4'd1;
                end
            end
        end
        out_key  = {(4 * KEY_W) {1'b0}};
        out_data = {(4 * DATA_W) {1'b0}};
        for (index = 0; index < ITEMS; index = index + 1) begin
            for (other = 0; other < 4; other = other + 1) begin
                if (rank[index] == other[3:0]) begin
                    out_key[other*KEY_W+:KEY_W]    = out_key[other*KEY_W+:KEY_W] |
                        key_reg[index*KEY_W+:KEY_W];
                    out_data[other*DATA_W+:DATA_W] = out_data[other*DATA_W+:DATA_W] |
                        data_reg[index*DATA_W+:DATA_W];
                end
            end
        end
    end

    reg [ 4*KEY_W-1:0] m_key_reg;
    reg [4*DATA_W-1:0] m_data_reg;

    always @(posedge clk) begin
        m_key_reg  <= out_key;
        m_data_reg <= out_data;
    end

    assign m_key  = m_key_reg;
    assign m_data = m_data_reg;

endmodule

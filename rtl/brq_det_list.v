// Sorted list of the four largest keys seen, one insertion every second cycle.
module brq_det_list #(
    parameter KEY_W  = 36,
    parameter DATA_W = 48
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                clear,
    input  wire                s_valid,
    input  wire [   KEY_W-1:0] s_key,
    input  wire [  DATA_W-1:0] s_data,
    output wire [ 4*KEY_W-1:0] m_key,    // rank 0 first, empty entries have zero keys
    output wire [4*DATA_W-1:0] m_data
);

    localparam SEG_W = 12;
    localparam SEGS = (KEY_W + SEG_W - 1) / SEG_W;
    localparam PAD_W = SEGS * SEG_W;

    genvar entry;
    genvar seg;
    integer index;
    integer part;

    reg [4*KEY_W-1:0] key_reg;
    reg [4*DATA_W-1:0] data_reg;

    // SEGMENT COMPARES
    wire [4*SEGS-1:0] seg_gt;
    wire [4*SEGS-1:0] seg_eq;
    wire [PAD_W-1:0] item = {{(PAD_W - KEY_W) {1'b0}}, s_key};

    generate
        for (entry = 0; entry < 4; entry = entry + 1) begin : g_entry
            wire [PAD_W-1:0] held = {{(PAD_W - KEY_W) {1'b0}}, key_reg[entry*KEY_W+:KEY_W]};
            for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
                assign seg_gt[entry*SEGS+seg] = item[seg*SEG_W+:SEG_W] > held[seg*SEG_W+:SEG_W];
                assign seg_eq[entry*SEGS+seg] = item[seg*SEG_W+:SEG_W] == held[seg*SEG_W+:SEG_W];
            end
        end
    endgenerate

    reg              insert_reg;
    reg [ KEY_W-1:0] item_key_reg;
    reg [DATA_W-1:0] item_data_reg;
    reg [4*SEGS-1:0] seg_gt_reg;
    reg [4*SEGS-1:0] seg_eq_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            insert_reg <= 1'b0;
        end else begin
            insert_reg <= s_valid && !clear;
        end
    end

    always @(posedge clk) begin
        item_key_reg  <= s_key;
        item_data_reg <= s_data;
        seg_gt_reg    <= seg_gt;
        seg_eq_reg    <= seg_eq;
    end

    // INSERTION
    reg [         3:0] greater;
    reg                gt;
    reg                eq;
    reg [ 4*KEY_W-1:0] next_key;
    reg [4*DATA_W-1:0] next_data;

    always @(*) begin
        for (index = 0; index < 4; index = index + 1) begin
            gt = 1'b0;
            eq = 1'b1;
            for (part = SEGS - 1; part >= 0; part = part - 1) begin
                gt = gt || (eq && seg_gt_reg[index*SEGS+part]);
                eq = eq && seg_eq_reg[index*SEGS+part];
            end
            greater[index] = gt;
        end
        next_key  = key_reg;
        next_data = data_reg;
        for (index = 3; index >= 0; index = index - 1) begin
            if (greater[index]) begin
                next_key[index*KEY_W+:KEY_W]    = item_key_reg;
                next_data[index*DATA_W+:DATA_W] = item_data_reg;
                if (index < 3) begin
                    next_key[(index+1)*KEY_W+:KEY_W]    = key_reg[index*KEY_W+:KEY_W];
                    next_data[(index+1)*DATA_W+:DATA_W] = data_reg[index*DATA_W+:DATA_W];
                end
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            key_reg <= {(4 * KEY_W) {1'b0}};
        end else if (insert_reg) begin
            key_reg <= next_key;
        end
    end

    always @(posedge clk) begin
        if (insert_reg) begin
            data_reg <= next_data;
        end
    end

    assign m_key  = key_reg;
    assign m_data = data_reg;

endmodule

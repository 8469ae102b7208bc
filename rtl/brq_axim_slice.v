// Two-entry register slice for a valid/ready stream
module brq_axim_slice #(
    parameter WIDTH = 64
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

    reg              out_valid_reg;
    reg  [WIDTH-1:0] out_data_reg;
    reg              skid_valid_reg;
    reg  [WIDTH-1:0] skid_data_reg;

    wire             s_take = s_valid && !skid_valid_reg;
    wire             m_take = out_valid_reg && m_ready;

    // CONTROL
    always @(posedge clk) begin
        if (!rst_n) begin
            out_valid_reg  <= 1'b0;
            skid_valid_reg <= 1'b0;
        end else if (skid_valid_reg) begin
            if (m_take) begin
                skid_valid_reg <= 1'b0;
            end
        end else if (s_take) begin
            if (out_valid_reg && !m_ready) begin
                skid_valid_reg <= 1'b1;
            end else begin
                out_valid_reg <= 1'b1;
            end
        end else if (m_take) begin
            out_valid_reg <= 1'b0;
        end
    end

    // DATA
    always @(posedge clk) begin
        if (skid_valid_reg) begin
            if (m_take) begin
                out_data_reg <= skid_data_reg;
            end
        end else if (s_take) begin
            if (out_valid_reg && !m_ready) begin
                skid_data_reg <= s_data;
            end else begin
                out_data_reg <= s_data;
            end
        end
    end

    assign s_ready = !skid_valid_reg;
    assign m_valid = out_valid_reg;
    assign m_data  = out_data_reg;

endmodule

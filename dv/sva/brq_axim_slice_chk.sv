// Order and hold checks on the register slice
module brq_axim_slice_chk #(
    parameter int WIDTH = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

    logic [WIDTH-1:0] held[$];

    // REFERENCE QUEUE
    always_ff @(posedge clk) begin
        if (!rst_n) begin
            held.delete();
        end else begin
            if (m_valid && m_ready) begin
                a_order: assert (held.size() > 0 && m_data == held[0]);
                void'(held.pop_front());
            end
            if (s_valid && s_ready) begin
                held.push_back(s_data);
            end
        end
    end

    a_depth: assert property (@(posedge clk) disable iff (!rst_n) held.size() <= 2);
    a_out_hold: assert property (@(posedge clk) disable iff (!rst_n)
        m_valid && !m_ready |=> m_valid && $stable(m_data));
    a_no_loss: assert property (@(posedge clk) disable iff (!rst_n)
        held.size() > 0 |-> m_valid);

endmodule

bind brq_axim_slice brq_axim_slice_chk #(
    .WIDTH(WIDTH)
) u_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);

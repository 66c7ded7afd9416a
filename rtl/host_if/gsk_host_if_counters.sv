module gsk_host_if_counters #(
    parameter int N = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [N-1:0] i_pulse,

    input  logic [ 4:0] i_rd_index,
    output logic [31:0] o_rd_data
);

  logic [N-1:0]       pulse_r;
  logic [N-1:0][31:0] count_r;
  logic [ 31:0][31:0] padded;

  // pulses are registered first so the increment starts from a flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= '0;
      count_r <= '0;
    end else begin
      pulse_r <= i_pulse;
      for (int i = 0; i < N; i++) begin
        if (pulse_r[i]) begin
          count_r[i] <= count_r[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    padded = '0;
    padded[N-1:0] = count_r;
  end

  assign o_rd_data = padded[i_rd_index];

endmodule

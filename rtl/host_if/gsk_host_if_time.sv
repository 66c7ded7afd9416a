module gsk_host_if_time
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [31:0] i_ns_inc,
    input logic        i_load,
    input ts_t         i_load_value,

    output cyc_t o_cycle,
    output ts_t  o_ns_time
);

  localparam int FRAC_W = 28;
  localparam int LOW_INT_W = 32 - FRAC_W;
  localparam int HIGH_W = TS_W - LOW_INT_W;

  // The 92-bit sum is split at bit 32: the high part picks between itself and
  // its precomputed increment, so no carry crosses the whole width in a cycle.
  logic [      31:0] low_r;
  logic [HIGH_W-1:0] high_r;
  logic [      32:0] low_sum;
  logic [HIGH_W-1:0] high_inc;
  cyc_t              cycle_r;

  assign low_sum  = {1'b0, low_r} + {1'b0, i_ns_inc};
  assign high_inc = high_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r   <= '0;
      high_r  <= '0;
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      if (i_load) begin
        low_r  <= {i_load_value[LOW_INT_W-1:0], FRAC_W'(0)};
        high_r <= i_load_value[TS_W-1:LOW_INT_W];
      end else begin
        low_r <= low_sum[31:0];
        if (low_sum[32]) begin
          high_r <= high_inc;
        end
      end
    end
  end

  assign o_cycle   = cycle_r;
  assign o_ns_time = {high_r, low_r[31:FRAC_W]};

`ifndef SYNTHESIS
  cycle_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> cycle_r == $past(
      cycle_r
  ) + 1'b1);

  time_never_backwards_without_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_load && i_ns_inc != '0 && high_r != '1 |=> {high_r, low_r} != $past(
      {high_r, low_r}
  ));
`endif

endmodule

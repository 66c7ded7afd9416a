module gsk_mac_tx_arb
  import gsk_pkg::*;
  import gsk_mac_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_allow,
    input logic       [NUM_CLASSES-1:0]       i_valid,
    input frame_len_t [NUM_CLASSES-1:0]       i_len,
    input logic       [NUM_CLASSES-1:0][11:0] i_quantum,

    output logic      o_pick,
    output tx_class_e o_pick_class
);

  logic       [            1:0] ptr_r;
  logic                         fresh_r;
  frame_len_t [NUM_CLASSES-1:0] deficit_r;
  frame_len_t                   credit;
  logic                         fits;

  // the quantum is added once per visit, in the visit's first cycle
  assign credit = fresh_r ? deficit_r[ptr_r] : deficit_r[ptr_r] + frame_len_t'(i_quantum[ptr_r]);
  assign fits = credit >= i_len[ptr_r];
  assign o_pick = i_allow && i_valid[ptr_r] && fits;
  assign o_pick_class = tx_class_e'(ptr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r     <= '0;
      fresh_r   <= 1'b0;
      deficit_r <= '0;
    end else if (i_allow) begin
      if (!i_valid[ptr_r]) begin
        deficit_r[ptr_r] <= '0;
        ptr_r            <= ptr_r + 1'b1;
        fresh_r          <= 1'b0;
      end else if (fits) begin
        deficit_r[ptr_r] <= credit - i_len[ptr_r];
        fresh_r          <= 1'b1;
      end else begin
        deficit_r[ptr_r] <= credit;
        ptr_r            <= ptr_r + 1'b1;
        fresh_r          <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  pick_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick |-> i_valid[o_pick_class]);

  deficit_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deficit_r[ptr_r] < frame_len_t'(2 ** FRAME_LEN_W - 4096));
`endif

endmodule

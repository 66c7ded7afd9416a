module gsk_retx_handoff
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       [NUM_PORTS-1:0] i_port_valid,
    output logic       [NUM_PORTS-1:0] o_port_ready,
    input  hoff_beat_t [NUM_PORTS-1:0] i_port_beat,

    output logic       o_hoff_valid,
    input  logic       i_hoff_ready,
    output hoff_beat_t o_hoff,
    input  logic       i_hoff_idle,

    output logic o_idle
);

  logic       hoff_hold_r;
  logic       hoff_port_r;
  logic       hoff_port;
  logic       hoff_sel_valid;
  logic       hoff_sel_ready;
  hoff_beat_t hoff_sel;
  logic       hoff_out_valid_r;
  hoff_beat_t hoff_out_r;
  logic       hoff_skid_valid_r;
  hoff_beat_t hoff_skid_r;
  logic       hoff_idle_r;

  // one segment at a time from either port
  assign hoff_port = hoff_hold_r ? hoff_port_r
      : (i_port_valid[!hoff_port_r] ? !hoff_port_r : hoff_port_r);
  assign hoff_sel_valid = i_port_valid[hoff_port];
  assign hoff_sel = i_port_beat[hoff_port];

  always_comb begin
    o_port_ready = '0;
    o_port_ready[hoff_port] = hoff_sel_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hoff_hold_r <= 1'b0;
      hoff_port_r <= 1'b0;
    end else begin
      hoff_hold_r <= hoff_sel_valid && !(hoff_sel_ready && hoff_sel.beat.last);
      hoff_port_r <= hoff_port;
    end
  end

  // The handoff stream leaves straight from a register, with a skid
  // register behind it, because the select between the ports sits behind
  // half a cycle of clock tree on a die of this size.
  assign hoff_sel_ready = !hoff_skid_valid_r;
  assign o_hoff_valid = hoff_out_valid_r;
  assign o_hoff = hoff_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hoff_out_valid_r  <= 1'b0;
      hoff_skid_valid_r <= 1'b0;
    end else if (!hoff_out_valid_r || i_hoff_ready) begin
      hoff_out_valid_r  <= hoff_skid_valid_r || hoff_sel_valid;
      hoff_skid_valid_r <= 1'b0;
    end else if (hoff_sel_valid && hoff_sel_ready) begin
      hoff_skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!hoff_out_valid_r || i_hoff_ready) begin
      hoff_out_r <= hoff_skid_valid_r ? hoff_skid_r : hoff_sel;
    end
    if (hoff_sel_valid && hoff_sel_ready) begin
      hoff_skid_r <= hoff_sel;
    end
  end

  // nothing left in this stream or in the host interface
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hoff_idle_r <= 1'b0;
    end else begin
      hoff_idle_r <= i_hoff_idle && !o_hoff_valid && !hoff_skid_valid_r && !hoff_sel_valid;
    end
  end

  assign o_idle = hoff_idle_r;

`ifndef SYNTHESIS

  hoff_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hoff_valid && !i_hoff_ready |=> o_hoff_valid && $stable(
      o_hoff
  ));

  hoff_select_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hoff_sel_valid && !hoff_sel_ready |=> hoff_sel_valid && $stable(
      hoff_sel
  ));

  hoff_skid_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hoff_skid_valid_r |-> hoff_out_valid_r);
`endif

endmodule

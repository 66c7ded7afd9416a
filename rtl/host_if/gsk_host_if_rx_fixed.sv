module gsk_host_if_rx_fixed
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_push,
    output logic       o_room,
    input  fixed_rec_t i_rec,

    output logic            o_rec_valid,
    output rec_hdr_t        o_rec_hdr,
    output logic            o_body_valid,
    output logic     [31:0] o_body,
    input  logic            i_take
);

  localparam int INDEX_W = $clog2(FIXED_WORDS);

  logic                             head_valid;
  fixed_rec_t                       head;
  logic                             head_pop;
  logic       [        INDEX_W-1:0] index_r;
  logic       [     REC_WORD_W-1:0] words;
  logic                             started_r;
  logic       [$clog2(DEPTH+1)-1:0] fill;

  gsk_fifo #(
      .WIDTH($bits(fixed_rec_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(o_room),
      .i_data (i_rec),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(fill)
  );

  assign words = body_words(head.hdr.length);
  assign head_pop = i_take && ({{(REC_WORD_W - INDEX_W) {1'b0}}, index_r} == words - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r   <= '0;
      started_r <= 1'b0;
    end else if (head_pop) begin
      index_r   <= '0;
      started_r <= 1'b0;
    end else if (i_take) begin
      index_r   <= index_r + 1'b1;
      started_r <= 1'b1;
    end
  end

  assign o_rec_valid = head_valid && !started_r;
  assign o_rec_hdr = head.hdr;
  assign o_body_valid = head_valid;
  assign o_body = head.body[INDEX_W'(FIXED_WORDS-1)-index_r];

`ifndef SYNTHESIS
  take_only_with_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> head_valid);

  push_only_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);

  fifo_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fill) <= DEPTH);

  fixed_length_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> words != '0 && int'(words) <= FIXED_WORDS);
`endif

endmodule

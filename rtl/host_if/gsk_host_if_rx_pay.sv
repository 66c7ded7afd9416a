module gsk_host_if_rx_pay
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
#(
    parameter rec_type_e REC_TYPE = REC_PAYLOAD,
    parameter int        DEPTH    = PAY_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic      [15:0] o_pay_space,
    input  logic             i_pay_valid,
    output logic             o_pay_ready,
    input  beat_t            i_pay,
    input  logic             i_pay_first,
    input  pay_desc_t        i_pay_desc,

    output logic            o_rec_valid,
    output rec_hdr_t        o_rec_hdr,
    output logic            o_body_valid,
    output logic     [31:0] o_body,
    input  logic            i_take
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic                                     data_room;
  logic                                     data_push;
  logic                                     data_valid;
  logic      [                        31:0] data_head;
  logic                                     data_pop;
  logic      [                 COUNT_W-1:0] data_count;
  logic      [                        15:0] data_space_r;

  logic                                     desc_room;
  logic                                     desc_push;
  logic                                     desc_valid;
  pay_desc_t                                desc_head;
  logic      [$clog2(PAY_DESC_DEPTH+1)-1:0] desc_count;
  logic                                     desc_pop;
  pay_desc_t                                desc_r;
  pay_desc_t                                desc_in;

  logic                                     seq_sent_r;
  logic      [              REC_WORD_W-1:0] taken_r;
  logic      [              REC_WORD_W-1:0] data_words;

  // the descriptor waits for the last beat, so a record is whole once queued
  assign desc_in = i_pay_first ? i_pay_desc : desc_r;
  assign o_pay_ready = data_room && desc_room;
  assign data_push = i_pay_valid && o_pay_ready;
  assign desc_push = data_push && i_pay.last;

  always_ff @(posedge i_clk) begin
    if (data_push && i_pay_first) begin
      desc_r <= i_pay_desc;
    end
  end

  // free words kept in a register beside the count, to keep the subtract off
  // the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_space_r <= 16'(DEPTH);
    end else begin
      data_space_r <= data_space_r - 16'(data_push) + 16'(data_pop);
    end
  end

  assign o_pay_space = desc_room ? data_space_r : '0;

  gsk_fifo_ram #(
      .WIDTH(32),
      .DEPTH(DEPTH),
      .READY_REG(1'b1),
      .IN_REG(1'b1)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(data_push),
      .o_ready(data_room),
      .i_data (i_pay.data),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data (data_head),
      .o_count(data_count)
  );

  gsk_fifo #(
      .WIDTH($bits(pay_desc_t)),
      .DEPTH(PAY_DESC_DEPTH),
      .READY_REG(1'b1)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_push),
      .o_ready(desc_room),
      .i_data (desc_in),
      .o_valid(desc_valid),
      .i_ready(desc_pop),
      .o_data (desc_head),
      .o_count(desc_count)
  );

  // body is the sequence word, then the payload words
  assign data_words = (REC_WORD_W'(desc_head.len) + REC_WORD_W'(3)) >> 2;
  assign data_pop   = i_take && seq_sent_r;
  assign desc_pop   = data_pop && taken_r == data_words - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_sent_r <= 1'b0;
      taken_r    <= '0;
    end else if (desc_pop) begin
      seq_sent_r <= 1'b0;
      taken_r    <= '0;
    end else if (i_take) begin
      seq_sent_r <= 1'b1;
      if (seq_sent_r) begin
        taken_r <= taken_r + 1'b1;
      end
    end
  end

  assign o_rec_valid = desc_valid && !seq_sent_r;
  assign o_rec_hdr.rec_type = REC_TYPE;
  assign o_rec_hdr.flags = '0;
  assign o_rec_hdr.source = 8'(desc_head.session);
  assign o_rec_hdr.length = 16'(desc_head.len) + 16'd4;
  assign o_body_valid = seq_sent_r ? data_valid : desc_valid;
  assign o_body = seq_sent_r ? data_head : desc_head.seq;

`ifndef SYNTHESIS
  payload_never_refused_with_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pay_valid && i_pay_first && o_pay_space != '0 |-> o_pay_ready);

  fifos_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(data_count) <= DEPTH && int'(desc_count) <= PAY_DESC_DEPTH);

  space_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(data_space_r) + int'(data_count) == DEPTH);

  payload_has_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid |-> desc_head.len != '0);

  take_only_with_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_body_valid);

  payload_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pay_valid && !o_pay_ready |=> i_pay_valid && $stable(
      i_pay
  ));
`endif

endmodule

module gsk_host_if_rx_raw
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
#(
    parameter rec_type_e REC_TYPE = REC_RAW_FEED,
    parameter logic [7:0] SOURCE = 8'd0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_valid,
    input  raw_beat_t i_beat,
    output logic      o_drop,

    output logic            o_rec_valid,
    output rec_hdr_t        o_rec_hdr,
    output logic            o_body_valid,
    output logic     [31:0] o_body,
    input  logic            i_take
);

  localparam int BYTE_W = 16;

  typedef struct packed {
    logic                  keep;
    logic [RAW_WORD_W-1:0] out_words;
    logic [RAW_WORD_W-1:0] words;
    logic [BYTE_W-1:0]     length;
  } raw_desc_t;

  // write side
  logic                                   valid_r;
  raw_beat_t                              beat_r;
  logic                                   in_frame_r;
  logic                                   admitted_r;
  logic                                   overflow_r;
  logic      [            RAW_WORD_W-1:0] words_r;
  logic      [                BYTE_W-1:0] bytes_r;
  logic                                   admitted;
  logic                                   data_room;
  logic                                   data_write;
  logic                                   overflow;
  logic      [            RAW_WORD_W-1:0] words_in;
  logic      [                BYTE_W-1:0] bytes_in;
  logic                                   desc_room;
  logic                                   desc_push;
  raw_desc_t                              desc_in;
  logic      [                       2:0] beat_bytes;

  // read side
  logic      [   $clog2(RAW_DEPTH+1)-1:0] data_count;
  logic      [$clog2(RAW_DESC_DEPTH)-1:0] desc_count;
  logic                                   data_valid;
  logic      [                      31:0] data_head;
  logic                                   data_pop;
  logic                                   desc_valid;
  raw_desc_t                              desc_out;
  logic                                   desc_pop;
  logic                                   head_valid_r;
  raw_desc_t                              head_r;
  logic                                   head_done;
  logic      [            RAW_WORD_W-1:0] used_r;
  logic      [            RAW_WORD_W-1:0] out_words;
  logic                                   skipping;

  // Every beat waits one cycle in a register, so the admission logic, the
  // descriptor fifo and the RAM write pins are all driven from flops. The
  // whole write side runs one cycle behind the input.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= i_beat;
  end

  always_comb begin
    case (beat_r.keep)
      4'h1: beat_bytes = 3'd1;
      4'h3: beat_bytes = 3'd2;
      4'h7: beat_bytes = 3'd3;
      default: beat_bytes = 3'd4;
    endcase
  end

  // admission
  assign admitted = in_frame_r ? admitted_r : desc_room;
  assign overflow = overflow_r || (admitted && !data_room);
  assign data_write = valid_r && admitted && !overflow;
  assign words_in = words_r + RAW_WORD_W'(data_write);
  assign bytes_in = bytes_r + BYTE_W'(beat_bytes);

  assign desc_push = valid_r && beat_r.last && admitted;
  assign desc_in.keep = !beat_r.bad && !overflow;
  assign desc_in.out_words = desc_in.keep ? RAW_WORD_W'(body_words(bytes_in)) : '0;
  assign desc_in.words = words_in;
  assign desc_in.length = bytes_in;

  // a good frame that lost words or found no descriptor room is a counted drop
  assign o_drop = valid_r && beat_r.last && !beat_r.bad && (!admitted || overflow);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      admitted_r <= 1'b0;
      overflow_r <= 1'b0;
      words_r    <= '0;
      bytes_r    <= '0;
    end else if (valid_r) begin
      if (beat_r.last) begin
        in_frame_r <= 1'b0;
        overflow_r <= 1'b0;
        words_r    <= '0;
        bytes_r    <= '0;
      end else begin
        in_frame_r <= 1'b1;
        admitted_r <= admitted;
        overflow_r <= overflow;
        words_r    <= words_in;
        bytes_r    <= bytes_in;
      end
    end
  end

  gsk_fifo_ram #(
      .WIDTH(32),
      .DEPTH(RAW_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(data_write),
      .o_ready(data_room),
      .i_data (beat_r.data),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data (data_head),
      .o_count(data_count)
  );

  // The head descriptor is held in its own register, so the fifo is one entry shorter and the
  // store still holds RAW_DESC_DEPTH frames. This keeps the fifo's read mux off the pop of the
  // data fifo.
  gsk_fifo #(
      .WIDTH($bits(raw_desc_t)),
      .DEPTH(RAW_DESC_DEPTH - 1)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_push),
      .o_ready(desc_room),
      .i_data (desc_in),
      .o_valid(desc_valid),
      .i_ready(desc_pop),
      .o_data (desc_out),
      .o_count(desc_count)
  );

  assign desc_pop = !head_valid_r || head_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (desc_pop) begin
      head_valid_r <= desc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_pop) begin
      head_r <= desc_out;
    end
  end

  // head frame, record words first, then the fcs words and discarded frames
  assign out_words = head_r.out_words;
  assign skipping  = head_valid_r && used_r >= out_words && used_r < head_r.words;
  assign data_pop  = i_take || (skipping && data_valid);
  assign head_done = head_valid_r && (used_r + RAW_WORD_W'(data_pop)) == head_r.words;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (head_done) begin
      used_r <= '0;
    end else if (data_pop) begin
      used_r <= used_r + 1'b1;
    end
  end

  assign o_rec_valid = head_valid_r && head_r.keep && used_r == '0;
  assign o_rec_hdr.rec_type = REC_TYPE;
  assign o_rec_hdr.flags = '0;
  assign o_rec_hdr.source = SOURCE;
  assign o_rec_hdr.length = head_r.length;
  assign o_body_valid = data_valid;
  assign o_body = data_head;

`ifndef SYNTHESIS
  // set by a frame that ran out of words, cleared by the next pop
  logic full_after_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_after_drop_r <= 1'b0;
    end else if (data_pop) begin
      full_after_drop_r <= 1'b0;
    end else if (valid_r && overflow) begin
      full_after_drop_r <= 1'b1;
    end
  end

  nothing_kept_after_drop_until_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    full_after_drop_r |-> !data_room && !(desc_push && desc_in.keep));

  take_only_inside_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> head_valid_r && head_r.keep && used_r < out_words && data_valid);

  no_skip_while_taking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_take && skipping));

  data_fifo_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(data_count) <= RAW_DEPTH);

  head_filled_from_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_count != '0 |=> head_valid_r);

  desc_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> desc_room);

  kept_frame_holds_its_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && head_r.keep |-> out_words <= head_r.words);

  head_kept_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && !head_done |=> head_valid_r && $stable(
      head_r
  ));
`endif

endmodule

module gsk_tcp_rx_read
  import gsk_pkg::*;
  import gsk_tcp_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_action_valid,
    output logic    o_action_ready,
    input  action_t i_action,

    output logic             o_buf_re,
    output buf_addr_t        o_buf_addr,
    input  logic      [31:0] i_buf_data,
    output buf_ptr_t         o_rd_ptr,

    output logic      o_raw_valid,
    output raw_beat_t o_raw,

    output logic      o_pay_valid,
    input  logic      i_pay_ready,
    output beat_t     o_pay,
    output logic      o_pay_first,
    output pay_desc_t o_pay_desc
);

  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic                                      action_valid;
  action_t                                   action_head;
  logic                                      action_pop;
  logic         [$clog2(ACTION_DEPTH+1)-1:0] action_count;

  // current frame
  logic                                      busy_r;
  logic                                      raw_r;
  pay_desc_t                                 desc_r;
  buf_addr_t                                 addr_r;
  buf_ptr_t                                  end_ptr_r;
  buf_ptr_t                                  rd_ptr_r;
  logic         [                       1:0] shift_r;
  frame_bytes_t                              slot_r;
  frame_bytes_t                              last_slot_r;
  logic         [                       3:0] last_keep_r;
  logic                                      issue;

  // one word in flight from the buffer
  logic                                      tag_valid_r;
  logic                                      tag_emit_r;
  logic                                      tag_first_r;
  logic                                      tag_last_r;
  logic         [                       3:0] tag_keep_r;
  logic         [                       1:0] tag_shift_r;
  logic                                      tag_raw_r;
  pay_desc_t                                 tag_desc_r;
  logic         [                      31:8] prev_r;
  logic         [                      31:0] aligned;

  out_beat_t                                 out_in;
  out_beat_t                                 out_head;
  logic                                      out_valid;
  logic                                      out_pop;
  logic                                      out_ready_in;
  logic         [           OUT_COUNT_W-1:0] out_count;

  // action setup
  frame_bytes_t                              start_byte;
  frame_bytes_t                              beats;
  logic         [                       1:0] start_shift;
  logic         [                       1:0] tail_bytes;

  gsk_fifo #(
      .WIDTH($bits(action_t)),
      .DEPTH(ACTION_DEPTH)
  ) u_action (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_action_valid),
      .o_ready(o_action_ready),
      .i_data (i_action),
      .o_valid(action_valid),
      .i_ready(action_pop),
      .o_data (action_head),
      .o_count(action_count)
  );

  assign start_byte = action_head.offset;
  assign start_shift = start_byte[1:0];
  assign beats = (action_head.length + frame_bytes_t'(3)) >> 2;
  assign tail_bytes = action_head.length[1:0];
  assign action_pop = action_valid && !busy_r;

  // An unaligned start reads one word more than it sends, because every beat
  // takes bytes from two buffer words.
  assign issue = busy_r && int'(out_count) + int'(tag_valid_r) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      rd_ptr_r <= '0;
    end else begin
      if (action_pop) begin
        if (action_head.kind == ACT_FREE) begin
          rd_ptr_r <= rd_ptr_r + buf_ptr_t'(action_head.words);
        end else begin
          busy_r <= 1'b1;
        end
      end
      if (issue && slot_r == last_slot_r) begin
        busy_r   <= 1'b0;
        rd_ptr_r <= end_ptr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (action_pop) begin
      raw_r <= action_head.kind == ACT_RAW;
      desc_r <= action_head.desc;
      addr_r <= action_head.start + buf_addr_t'(start_byte >> 2);
      shift_r <= start_shift;
      slot_r <= '0;
      last_slot_r <= beats - frame_bytes_t'(start_shift == 2'd0);
      last_keep_r <= tail_bytes == 2'd0 ? 4'b1111 : ~(4'b1111 << tail_bytes);
    end else if (issue) begin
      addr_r <= addr_r + 1'b1;
      slot_r <= slot_r + 1'b1;
    end
  end

  // frames leave in the order they were written, so each starts at rd_ptr
  always_ff @(posedge i_clk) begin
    if (action_pop) begin
      end_ptr_r <= rd_ptr_r + buf_ptr_t'(action_head.words);
    end
  end

  assign o_buf_re   = issue;
  assign o_buf_addr = addr_r;
  assign o_rd_ptr   = rd_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= 1'b0;
    end else begin
      tag_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      tag_emit_r  <= shift_r == 2'd0 || slot_r != '0;
      tag_first_r <= slot_r == frame_bytes_t'(shift_r != 2'd0);
      tag_last_r  <= slot_r == last_slot_r;
      tag_keep_r  <= slot_r == last_slot_r ? last_keep_r : 4'b1111;
      tag_shift_r <= shift_r;
      tag_raw_r   <= raw_r;
      tag_desc_r  <= desc_r;
    end
    if (tag_valid_r) begin
      prev_r <= i_buf_data[31:8];
    end
  end

  // realign to lane 0
  always_comb begin
    case (tag_shift_r)
      2'd1: aligned = {i_buf_data[7:0], prev_r[31:8]};
      2'd2: aligned = {i_buf_data[15:0], prev_r[31:16]};
      2'd3: aligned = {i_buf_data[23:0], prev_r[31:24]};
      default: aligned = i_buf_data;
    endcase
  end

  assign out_in.raw = tag_raw_r;
  assign out_in.first = tag_first_r;
  assign out_in.desc = tag_desc_r;
  assign out_in.beat.data = aligned;
  assign out_in.beat.keep = tag_keep_r;
  assign out_in.beat.last = tag_last_r;

  gsk_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_valid_r && tag_emit_r),
      .o_ready(out_ready_in),
      .i_data (out_in),
      .o_valid(out_valid),
      .i_ready(out_pop),
      .o_data (out_head),
      .o_count(out_count)
  );

  // raw frames have no backpressure
  assign out_pop = out_valid && (out_head.raw || i_pay_ready);

  assign o_raw_valid = out_valid && out_head.raw;
  assign o_raw.data = out_head.beat.data;
  assign o_raw.keep = out_head.beat.keep;
  assign o_raw.last = out_head.beat.last;
  assign o_raw.bad = 1'b0;

  assign o_pay_valid = out_valid && !out_head.raw;
  assign o_pay = out_head.beat;
  assign o_pay_first = out_head.first;
  assign o_pay_desc = out_head.desc;

`ifndef SYNTHESIS
  out_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_valid_r && tag_emit_r |-> out_ready_in);

  actions_within_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(action_count) <= ACTION_DEPTH);

  streamed_frame_has_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_pop && action_head.kind != ACT_FREE |-> action_head.length != '0);

  frame_starts_at_read_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_pop |-> action_head.start == rd_ptr_r[BUF_ADDR_W-1:0]);

  free_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_pop |-> !busy_r);

  payload_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pay_valid && !i_pay_ready |=> o_pay_valid && $stable(
      o_pay
  ) && $stable(
      o_pay_desc
  ));
`endif

endmodule

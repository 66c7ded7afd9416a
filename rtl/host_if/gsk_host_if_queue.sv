module gsk_host_if_queue #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 3) begin : g_bad_depth
    $error("gsk_host_if_queue: DEPTH must be at least 3");
  end

  logic               head_valid_r;
  logic [  WIDTH-1:0] head_r;
  logic               head_free;
  logic               pop;
  logic               rest_ready;
  logic               rest_push;
  logic               rest_valid;
  logic               rest_pop;
  logic [  WIDTH-1:0] rest_data;
  logic [COUNT_W-1:0] count_r;

  // The head is a register of its own in front of a fifo of the other
  // entries, so the output leaves from flops and a pop loads only the head.
  // A word goes straight to the head when the fifo behind it is empty.
  assign pop = head_valid_r && i_ready;
  assign head_free = !head_valid_r || pop;
  assign rest_pop = head_free && rest_valid;
  assign rest_push = i_valid && rest_ready && !(head_free && !rest_valid);

  assign o_ready = rest_ready;
  assign o_valid = head_valid_r;
  assign o_data = head_r;
  assign o_count = count_r;

  gsk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH - 1)
  ) u_rest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rest_push),
      .o_ready(rest_ready),
      .i_data (i_data),
      .o_valid(rest_valid),
      .i_ready(rest_pop),
      .o_data (rest_data),
      // the count of the whole queue is kept below
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      count_r      <= '0;
    end else begin
      if (head_free) begin
        head_valid_r <= rest_valid || (i_valid && rest_ready);
      end
      count_r <= count_r + COUNT_W'(i_valid && rest_ready) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_r <= rest_valid ? rest_data : i_data;
    end
  end

`ifndef SYNTHESIS
  valid_when_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_count != '0));

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) <= DEPTH);

  // the head is refilled at once, so the fifo behind it never holds the oldest word
  rest_only_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_valid |-> head_valid_r);

  ready_only_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> int'(o_count) < DEPTH);

  ready_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_count) < DEPTH |-> o_ready);

  head_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  push_into_empty_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && o_ready && o_count == '0 |=> o_valid && o_data == $past(
      i_data
  ));
`endif

endmodule

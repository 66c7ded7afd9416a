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
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("gsk_host_if_queue: DEPTH must be at least 2");
  end

  logic [DEPTH-1:0][WIDTH-1:0] slot_r;
  logic [DEPTH-1:0][WIDTH-1:0] slot_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] kept;
  logic full_r;
  logic valid_r;
  logic push;
  logic pop;

  // The head is always slot 0, so the output leaves from flops and a pop
  // shifts every slot down by one.
  assign o_ready = i_rst_n && !full_r;
  assign o_valid = valid_r;
  assign o_data = slot_r[0];
  assign o_count = count_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign kept = count_r - COUNT_W'(pop);
  assign count_nxt = kept + COUNT_W'(push);

  always_comb begin
    slot_nxt = slot_r;
    if (pop) begin
      for (int slot = 0; slot < DEPTH - 1; slot++) begin
        slot_nxt[slot] = slot_r[slot+1];
      end
    end
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push && kept == COUNT_W'(slot)) begin
        slot_nxt[slot] = i_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      full_r  <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      full_r  <= count_nxt == FULL_COUNT;
      valid_r <= count_nxt != '0;
    end
  end

`ifndef SYNTHESIS
  ready_only_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (count_r < FULL_COUNT));

  valid_when_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0));

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  head_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  // a word pushed into an empty queue is the head in the next cycle
  push_into_empty_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && count_r == '0 |=> o_valid && o_data == $past(
      i_data
  ));

  // a word pushed behind the head moves up one slot at each pop
  push_behind_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && count_r == COUNT_W'(1) && !pop |=> slot_r[1] == $past(
      i_data
  ));
`endif

endmodule

module gsk_sched_done_fifo
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
#(
    parameter int NUM_IN = NUM_PORTS,
    parameter int DEPTH  = FRAME_DONE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [NUM_IN-1:0] i_valid,
    input done_t [NUM_IN-1:0] i_data,

    output logic                        o_valid,
    input  logic                        i_ready,
    output done_t                       o_data,
    output logic  [$clog2(DEPTH+1)-1:0] o_count,

    // the head of the next cycle, for a registered output behind the fifo
    output logic  o_valid_nxt,
    output done_t o_data_nxt
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  done_t               mem        [DEPTH];
  done_t               mem_nxt    [DEPTH];
  logic  [  PTR_W-1:0] rd_ptr_nxt;
  logic  [COUNT_W-1:0] count_nxt;
  logic  [  PTR_W-1:0] wr_ptr_r;
  logic  [  PTR_W-1:0] rd_ptr_r;
  logic  [COUNT_W-1:0] count_r;
  logic  [COUNT_W-1:0] push_count;
  logic                pop;
  logic  [ NUM_IN-1:0] valid_r;
  done_t [ NUM_IN-1:0] data_r;

  // Events are staged for a cycle to keep the write decode off the paths
  // that raise them. The count includes the staged events.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_valid;
    end
    data_r <= i_data;
  end

  // staged events are written in index order into consecutive places
  always_comb begin
    push_count = '0;
    for (int i = 0; i < NUM_IN; i++) begin
      push_count = push_count + COUNT_W'(valid_r[i]);
    end
  end

  assign pop = o_valid && i_ready;
  assign o_valid = count_r != '0;
  assign o_data = mem[rd_ptr_r];
  assign o_count = count_r + push_count;
  assign rd_ptr_nxt = rd_ptr_r + PTR_W'(pop);
  assign count_nxt = count_r + push_count - COUNT_W'(pop);
  assign o_valid_nxt = count_nxt != '0;
  assign o_data_nxt = mem_nxt[rd_ptr_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push_count);
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  always_comb begin
    logic [PTR_W-1:0] place;
    mem_nxt = mem;
    place   = wr_ptr_r;
    for (int i = 0; i < NUM_IN; i++) begin
      if (valid_r[i]) begin
        mem_nxt[place] = data_r[i];
        place = place + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mem <= mem_nxt;
  end

`ifndef SYNTHESIS
  if (DEPTH != 2 ** PTR_W) begin : g_bad_depth
    $error("gsk_sched_done_fifo: DEPTH must be a power of two");
  end

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) + int'(push_count) - int'(pop) <= DEPTH);

  next_head_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid_nxt |=> o_valid && o_data == $past(
      o_data_nxt
  ));

  head_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule

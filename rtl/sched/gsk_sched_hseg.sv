module gsk_sched_hseg
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_take,
    // verilator lint_off UNUSEDSIGNAL
    // the session of a host segment is queued outside
    input hseg_t i_hseg,
    // verilator lint_on UNUSEDSIGNAL

    // a committed host segment, or one dropped at the head
    input logic [  NUM_PORTS-1:0]                  i_sent_valid,
    input logic [  NUM_PORTS-1:0][HSEG_SLOT_W-1:0] i_sent_slot,
    input logic                                    i_drop_valid,
    input logic [HSEG_NODE_W-1:0]                  i_drop_node,

    output seg_len_t [NUM_HSEG_NODES-1:0] o_len,
    output csum_t    [NUM_HSEG_NODES-1:0] o_psum,

    output logic       o_free_valid,
    output hseg_free_t o_free
);

  logic     [NUM_HSEG_NODES-1:0] valid_r;
  seg_len_t [NUM_HSEG_NODES-1:0] len_r;
  csum_t    [NUM_HSEG_NODES-1:0] psum_r;
  logic     [NUM_HSEG_NODES-1:0] release_now;
  logic     [NUM_HSEG_NODES-1:0] pend_r;
  logic     [NUM_HSEG_NODES-1:0] first;
  logic     [   HSEG_NODE_W-1:0] in_slot;

  assign in_slot = HSEG_NODE_W'(int'(i_hseg.port) * HSEG_SLOTS + int'(i_hseg.slot));
  assign o_len   = len_r;
  assign o_psum  = psum_r;

  always_comb begin
    release_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_sent_valid[p]) begin
        release_now[p*HSEG_SLOTS+int'(i_sent_slot[p])] = 1'b1;
      end
    end
    if (i_drop_valid) begin
      release_now[i_drop_node] = 1'b1;
    end
    first = pend_r & ~(pend_r - 1'b1);
  end

  // one release a cycle, lowest slot first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      pend_r <= '0;
      o_free_valid <= 1'b0;
      o_free <= '0;
    end else begin
      valid_r <= valid_r & ~release_now;
      if (i_take) begin
        valid_r[in_slot] <= 1'b1;
      end
      pend_r <= (pend_r & ~first) | release_now;
      o_free_valid <= first != '0;
      o_free <= '0;
      for (int h = 0; h < NUM_HSEG_NODES; h++) begin
        if (first[h]) begin
          o_free.port <= (h / HSEG_SLOTS) != 0;
          o_free.slot <= HSEG_SLOT_W'(h % HSEG_SLOTS);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      len_r[in_slot]  <= i_hseg.len;
      psum_r[in_slot] <= i_hseg.psum;
    end
  end

`ifndef SYNTHESIS
  slot_free_on_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !valid_r[in_slot]);

  released_slot_was_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_now & ~valid_r) == '0);

  free_follows_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first != '0 |=> o_free_valid);

  release_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_now & pend_r) == '0);
`endif

endmodule

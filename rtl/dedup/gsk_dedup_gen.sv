module gsk_dedup_gen
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_sweep_done,
    input logic        i_xinit_done,
    input logic [31:0] i_gen_period,

    // operations that sampled the roles, counted per tag parity
    input logic            i_insert,
    input logic [1:0][2:0] i_op_enter,
    input logic [1:0][2:0] i_op_finish,

    // standby clear
    output logic o_clear_start,
    output set_t o_clear_set,
    input  logic i_clear_done,

    // exact-table scrub
    output logic     o_xscrub_valid,
    input  logic     i_xscrub_ready,
    output gen_tag_t o_xscrub_tag,
    input  logic     i_xscrub_busy,

    output set_t     o_cur_set,
    output set_t     o_prev_set,
    output set_t     o_stby_set,
    output gen_tag_t o_tag,
    output set_t     o_ins_set,
    output gen_tag_t o_ins_tag,
    output logic     o_swap,
    output logic     o_init_done
);

  localparam int INS_CNT_W = $clog2(GEN_INSERTS + 1);

  typedef enum logic [1:0] {
    SCRUB_IDLE = 2'd0,
    SCRUB_REQ  = 2'd1,
    SCRUB_WAIT = 2'd2,
    SCRUB_BUSY = 2'd3
  } scrub_state_e;

  set_t                                       cur_set_r;
  set_t                                       prev_set_r;
  set_t                                       stby_set_r;
  gen_tag_t                                   tag_r;
  logic                                       init_done_r;
  logic         [INS_CNT_W-1:0]               ins_count_r;
  logic         [         31:0]               age_r;
  logic                                       closed_r;
  logic                                       stby_clean_r;
  logic                                       drain_r;
  logic                                       drained;
  logic         [          1:0][OP_CNT_W-1:0] op_count_r;
  scrub_state_e                               scrub_state_r;
  gen_tag_t                                   scrub_tag_r;
  logic                                       swap;

  // operations in flight per tag parity
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_count_r <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        op_count_r[parity] <= op_count_r[parity] + OP_CNT_W'(i_op_enter[parity]) -
            OP_CNT_W'(i_op_finish[parity]);
      end
    end
  end

  // The clear of the set that left and the scrub of the tag that died wait
  // for every operation that sampled the roles before the swap.
  assign drained = drain_r && op_count_r[!tag_r[0]] == '0;

  // Closing. The close is taken from the insert that reaches the count, so
  // the swap can follow in the next cycle. An insert in the swap cycle
  // samples the new roles and opens the count of the new generation. The
  // age restarts at 2, as it is first seen in the cycle after the swap and
  // the close is registered, which puts swaps exactly i_gen_period apart.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_count_r <= '0;
      age_r <= '0;
      closed_r <= 1'b0;
    end else if (swap) begin
      ins_count_r <= INS_CNT_W'(i_insert);
      age_r <= 32'd2;
      closed_r <= 1'b0;
    end else if (init_done_r) begin
      if (i_insert && !closed_r) begin
        ins_count_r <= ins_count_r + 1'b1;
      end
      if (!closed_r) begin
        age_r <= age_r + 1'b1;
      end
      if ((i_insert && !closed_r && ins_count_r == INS_CNT_W'(GEN_INSERTS - 1)) ||
          (i_gen_period != '0 && age_r >= i_gen_period)) begin
        closed_r <= 1'b1;
      end
    end
  end

  // swap
  assign swap = closed_r && stby_clean_r && !drain_r && scrub_state_r == SCRUB_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_set_r <= set_t'(0);
      prev_set_r <= set_t'(1);
      stby_set_r <= set_t'(2);
      tag_r <= '0;
      init_done_r <= 1'b0;
      stby_clean_r <= 1'b0;
      drain_r <= 1'b0;
    end else begin
      if (i_sweep_done && i_xinit_done && !init_done_r) begin
        init_done_r  <= 1'b1;
        stby_clean_r <= 1'b1;
      end
      if (swap) begin
        cur_set_r <= stby_set_r;
        prev_set_r <= cur_set_r;
        stby_set_r <= prev_set_r;
        tag_r <= tag_r + 1'b1;
        stby_clean_r <= 1'b0;
        drain_r <= 1'b1;
      end else if (drained) begin
        drain_r <= 1'b0;
      end
      if (i_clear_done) begin
        stby_clean_r <= 1'b1;
      end
    end
  end

  assign o_clear_start = drained;
  assign o_clear_set   = stby_set_r;

  // scrub of the tag that died, two behind the current one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_state_r <= SCRUB_IDLE;
      scrub_tag_r   <= '0;
    end else begin
      case (scrub_state_r)
        SCRUB_IDLE: begin
          if (drained) begin
            scrub_state_r <= SCRUB_REQ;
            scrub_tag_r   <= tag_r - 2'd2;
          end
        end
        SCRUB_REQ: begin
          if (i_xscrub_ready) begin
            scrub_state_r <= SCRUB_WAIT;
          end
        end
        SCRUB_WAIT: begin
          scrub_state_r <= SCRUB_BUSY;
        end
        default: begin
          if (!i_xscrub_busy) begin
            scrub_state_r <= SCRUB_IDLE;
          end
        end
      endcase
    end
  end

  assign o_xscrub_valid = scrub_state_r == SCRUB_REQ;
  assign o_xscrub_tag = scrub_tag_r;

  assign o_cur_set = cur_set_r;
  assign o_prev_set = prev_set_r;
  assign o_stby_set = stby_set_r;
  assign o_tag = tag_r;
  assign o_ins_set = swap ? stby_set_r : cur_set_r;
  assign o_ins_tag = swap ? tag_r + 1'b1 : tag_r;
  assign o_swap = swap;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  roles_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_set_r != prev_set_r && cur_set_r != stby_set_r && prev_set_r != stby_set_r &&
        int'(cur_set_r) < BLOOM_SETS && int'(prev_set_r) < BLOOM_SETS &&
        int'(stby_set_r) < BLOOM_SETS);

  swap_only_when_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap |-> stby_clean_r && scrub_state_r == SCRUB_IDLE && !i_xscrub_busy && init_done_r);

  swap_then_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |=> drain_r);

  op_count_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(op_count_r[0]) + int'(i_op_enter[0]) >= int'(i_op_finish[0]) &&
        int'(op_count_r[1]) + int'(i_op_enter[1]) >= int'(i_op_finish[1]));

  op_count_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(op_count_r[0]) + int'(i_op_enter[0]) < 2 ** OP_CNT_W &&
        int'(op_count_r[1]) + int'(i_op_enter[1]) < 2 ** OP_CNT_W);

  // the epoch before the current one has drained by the time of a swap
  stale_epoch_empty_at_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap |-> op_count_r[!tag_r[0]] == '0);

  scrub_handshake_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xscrub_valid && !i_xscrub_ready |=> o_xscrub_valid && $stable(
      o_xscrub_tag
  ));

  // every generation that closes on its count holds exactly GEN_INSERTS inserts
  insert_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(ins_count_r) <= GEN_INSERTS && (ins_count_r == INS_CNT_W'(GEN_INSERTS) -> closed_r));

  clear_done_when_draining_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_done |-> !drain_r);
`endif

endmodule

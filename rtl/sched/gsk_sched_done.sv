module gsk_sched_done
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one source per port, then the head actions
    input logic  [NUM_DONE_SOURCES-1:0] i_push,
    input done_t [NUM_DONE_SOURCES-1:0] i_data,

    // room for every done event that can still arrive
    output logic o_frame_room,
    output logic o_action_room,

    output logic                    o_done_valid,
    input  logic                    i_frame_done_ready,
    input  logic                    i_action_done_ready,
    output done_t                   o_done,
    output logic  [NUM_ENTRIES-1:0] o_commit_wait
);

  localparam int FRAME_COUNT_W = $clog2(FRAME_DONE_DEPTH + 1);
  localparam int ACTION_COUNT_W = $clog2(ACTION_DONE_DEPTH + 1);
  localparam int DONE_ACTION = NUM_PORTS;

  logic                       frame_done_valid;
  logic                       frame_done_pop;
  done_t                      frame_done;
  logic  [ FRAME_COUNT_W-1:0] frame_done_count;
  logic                       action_done_valid;
  logic                       action_done_pop;
  done_t                      action_done;
  logic  [ACTION_COUNT_W-1:0] action_done_count;
  logic                       done_fire;
  logic                       frame_done_valid_nxt;
  done_t                      frame_done_nxt;
  logic                       action_done_valid_nxt;
  done_t                      action_done_nxt;
  logic  [   NUM_ENTRIES-1:0] commit_wait_r;
  logic  [   NUM_ENTRIES-1:0] commit_push;
  logic  [   NUM_ENTRIES-1:0] commit_pop;

  // Entries whose commit waits in the done fifo or at the dedup front are
  // exported, so that a later copy of the ID is not taken as a standby copy
  // while the dedup front cannot yet take the commit.
  always_comb begin
    commit_push = '0;
    for (int source = 0; source < NUM_DONE_SOURCES; source++) begin
      if (i_push[source] && i_data[source].kind inside {DONE_SENT, DONE_RETIRE}) begin
        commit_push[i_data[source].entry] = 1'b1;
      end
    end
    commit_pop = '0;
    if (done_fire && o_done.kind inside {DONE_SENT, DONE_RETIRE}) begin
      commit_pop[o_done.entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_wait_r <= '0;
    end else begin
      commit_wait_r <= (commit_wait_r | commit_push) & ~commit_pop;
    end
  end

  assign o_commit_wait = commit_wait_r;

  gsk_sched_done_fifo #(
      .NUM_IN(NUM_PORTS),
      .DEPTH (FRAME_DONE_DEPTH)
  ) u_frame_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push[NUM_PORTS-1:0]),
      .i_data (i_data[NUM_PORTS-1:0]),
      .o_valid(frame_done_valid),
      .i_ready(frame_done_pop),
      .o_data (frame_done),
      .o_count(frame_done_count),

      .o_valid_nxt(frame_done_valid_nxt),
      .o_data_nxt (frame_done_nxt)
  );

  gsk_sched_done_fifo #(
      .NUM_IN(1),
      .DEPTH (ACTION_DONE_DEPTH)
  ) u_action_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push[DONE_ACTION]),
      .i_data (i_data[DONE_ACTION]),
      .o_valid(action_done_valid),
      .i_ready(action_done_pop),
      .o_data (action_done),
      .o_count(action_done_count),

      .o_valid_nxt(action_done_valid_nxt),
      .o_data_nxt (action_done_nxt)
  );

  assign o_frame_room  = int'(frame_done_count) <= FRAME_DONE_DEPTH - FRAME_DONE_SPARE;
  assign o_action_room = int'(action_done_count) <= ACTION_DONE_DEPTH - ACTION_DONE_SPARE;

  // A frame done is offered ahead of a waiting action done and takes its
  // place, because the dedup front takes the two kinds on separate readies.
  // The choice is made on the heads of the next cycle and registered, so
  // o_done leaves straight from a register. Behind the clock tree of the
  // whole unit the fifo read mux does not fit in the output budget.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= frame_done_valid_nxt || action_done_valid_nxt;
    end
    o_done <= frame_done_valid_nxt ? frame_done_nxt : action_done_nxt;
  end
  assign frame_done_pop = frame_done_valid && i_frame_done_ready;
  assign action_done_pop = !frame_done_valid && action_done_valid && i_action_done_ready;
  assign done_fire = frame_done_pop || action_done_pop;

`ifndef SYNTHESIS
  commit_wait_set_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_push & commit_wait_r) == '0);

  commit_pop_was_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (commit_pop & ~commit_wait_r) == '0);

  frame_done_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done_valid |-> frame_done.kind inside {DONE_SENT, DONE_ABORT});

  action_done_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    action_done_valid |-> action_done.kind inside {DONE_RETIRE, DONE_UNLINK});

  frame_done_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_done_valid && !frame_done_pop |=> o_done_valid && $stable(
      o_done
  ));

  done_is_fifo_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid == (frame_done_valid || action_done_valid)
      && (!o_done_valid || o_done == (frame_done_valid ? frame_done : action_done)));

  action_done_held_or_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !done_fire |=> o_done_valid && ($stable(
      o_done
  ) || frame_done_valid));
`endif

endmodule

module gsk_sched_risk
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // picks that ask for a check
    input logic    [NUM_PORTS-1:0] i_pick_fire,
    input logic    [NUM_PORTS-1:0] i_pick_check,
    // verilator lint_off UNUSEDSIGNAL
    // the request takes the order's fields of the pick
    input tx_req_t [NUM_PORTS-1:0] i_pick,
    // verilator lint_on UNUSEDSIGNAL

    output logic      [NUM_PORTS-1:0] o_chk_valid,
    output risk_req_t [NUM_PORTS-1:0] o_chk,
    input  logic      [NUM_PORTS-1:0] i_vrd_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the session of a verdict ends its check, the rest goes to the port
    input  risk_vrd_t [NUM_PORTS-1:0] i_vrd,
    // verilator lint_on UNUSEDSIGNAL

    // frame ends with their records
    input logic        [NUM_PORTS-1:0] i_end_valid,
    input logic        [NUM_PORTS-1:0] i_end_failed,
    // verilator lint_off UNUSEDSIGNAL
    // the record, the entry and the copy are read
    input issue_slot_t [NUM_PORTS-1:0] i_end,
    // verilator lint_on UNUSEDSIGNAL

    // a new trigger in an entry clears its reject mark
    input logic   i_enq_valid,
    input entry_t i_enq_entry,

    output logic         [NUM_PORTS-1:0] o_shrink_valid,
    output risk_shrink_t [NUM_PORTS-1:0] o_shrink,
    input  logic         [NUM_PORTS-1:0] i_shrink_ready,

    output logic         [NUM_SESSIONS-1:0] o_busy,
    output logic         [NUM_SESSIONS-1:0] o_unoffered,
    output logic         [NUM_SESSIONS-1:0] o_shrink_wait,
    output logic         [ NUM_ENTRIES-1:0] o_rejected,
    output logic         [ NUM_ENTRIES-1:0] o_reject_copy,
    output risk_reason_e [ NUM_ENTRIES-1:0] o_reason
);

  logic         [   NUM_PORTS-1:0]                   chk_valid_r;
  risk_req_t    [   NUM_PORTS-1:0]                   chk_r;
  logic         [NUM_SESSIONS-1:0]                   busy_r;
  logic         [NUM_SESSIONS-1:0]                   unoffered_r;
  logic         [NUM_SESSIONS-1:0]                   shrink_wait_r;
  logic         [ NUM_ENTRIES-1:0]                   rejected_r;
  logic         [ NUM_ENTRIES-1:0]                   reject_copy_r;
  risk_reason_e [ NUM_ENTRIES-1:0]                   reason_r;
  logic         [   NUM_PORTS-1:0][SHRINK_DEPTH-1:0] shrink_valid_r;
  risk_shrink_t [   NUM_PORTS-1:0][SHRINK_DEPTH-1:0] shrink_r;
  logic         [   NUM_PORTS-1:0]                   shrink_push;
  logic         [   NUM_PORTS-1:0]                   shrink_pop;
  logic         [   NUM_PORTS-1:0]                   end_reject;

  // the request leaves a register loaded at the pick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= '0;
    end else begin
      chk_valid_r <= i_pick_fire & i_pick_check;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_pick_fire[p]) begin
        chk_r[p].session   <= i_pick[p].session;
        chk_r[p].entry     <= i_pick[p].entry;
        chk_r[p].copy      <= i_pick[p].copy;
        chk_r[p].tpl       <= i_pick[p].tpl;
        chk_r[p].patch_cnt <= i_pick[p].patch_cnt;
      end
    end
  end

  assign o_chk_valid = chk_valid_r;
  assign o_chk = chk_r;

  // sessions with a check in flight, from the pick to the verdict
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_pick_fire[p] && i_pick_check[p]) begin
          busy_r[i_pick[p].session] <= 1'b1;
        end
        if (i_vrd_valid[p]) begin
          busy_r[i_vrd[p].session] <= 1'b0;
        end
      end
    end
  end

  // Sessions with a frame picked and not yet offered, registered for the
  // retransmit manager. A checked order hidden until its verdict is offered
  // in the cycle after it, and any other pick in the cycle after the pick, so
  // the register covers every cycle from the one after the pick to the first
  // cycle of the offer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unoffered_r <= '0;
    end else begin
      logic [NUM_SESSIONS-1:0] picked;
      picked = busy_r;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_pick_fire[p]) begin
          picked[i_pick[p].session] = 1'b1;
        end
      end
      unoffered_r <= picked;
    end
  end

  // Every frame with an added amount that rolls back gives back exactly
  // that amount, poisoned and dropped frames included.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_shrink
    assign shrink_push[p] = i_end_valid[p] && i_end_failed[p] && i_end[p].risk.checked
        && i_end[p].risk.added;
    assign shrink_pop[p] = shrink_valid_r[p][0] && i_shrink_ready[p];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        shrink_valid_r[p] <= '0;
      end else begin
        logic         [SHRINK_DEPTH-1:0] valid;
        risk_shrink_t [SHRINK_DEPTH-1:0] data;
        logic                            placed;
        valid = shrink_valid_r[p];
        data  = shrink_r[p];
        if (shrink_pop[p]) begin
          for (int i = 0; i < SHRINK_DEPTH - 1; i++) begin
            valid[i] = valid[i+1];
            data[i]  = data[i+1];
          end
          valid[SHRINK_DEPTH-1] = 1'b0;
        end
        placed = 1'b0;
        for (int i = 0; i < SHRINK_DEPTH; i++) begin
          if (shrink_push[p] && !valid[i] && !placed) begin
            valid[i]         = 1'b1;
            data[i].session  = i_end[p].req.session;
            data[i].sell     = i_end[p].risk.sell;
            data[i].qty      = i_end[p].risk.qty;
            data[i].notional = i_end[p].risk.notional;
            placed           = 1'b1;
          end
        end
        shrink_valid_r[p] <= valid;
        shrink_r[p] <= data;
      end
    end

    assign o_shrink_valid[p] = shrink_valid_r[p][0];
    assign o_shrink[p] = shrink_r[p][0];
  end

  // Sessions with a shrink waiting, one cycle late. The end that makes a
  // shrink holds its session's ready bits for the two cycles before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shrink_wait_r <= '0;
    end else begin
      logic [NUM_SESSIONS-1:0] wait_now;
      wait_now = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < SHRINK_DEPTH; i++) begin
          if (shrink_valid_r[p][i]) begin
            wait_now[shrink_r[p][i].session] = 1'b1;
          end
        end
      end
      shrink_wait_r <= wait_now;
    end
  end

  // A reject keeps its copy at the queue head unless the frame was marked
  // failed behind an earlier one, which makes the reject void.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_reject
    assign end_reject[p] = i_end_valid[p] && i_end_failed[p] && !i_end[p].poison
        && !i_end[p].req.is_hseg && i_end[p].risk.checked && !i_end[p].risk.pass;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rejected_r <= '0;
    end else begin
      if (i_enq_valid) begin
        rejected_r[i_enq_entry] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_reject[p]) begin
          rejected_r[i_end[p].req.entry] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (end_reject[p]) begin
        reject_copy_r[i_end[p].req.entry] <= i_end[p].req.copy;
        reason_r[i_end[p].req.entry] <= i_end[p].risk.reason;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_unoffered = unoffered_r;
  assign o_shrink_wait = shrink_wait_r;
  assign o_rejected = rejected_r;
  assign o_reject_copy = reject_copy_r;
  assign o_reason = reason_r;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    // one check per session in flight, picked no earlier than the verdict
    // of the one before and never while its shrink waits
    check_session_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_fire[p] && i_pick_check[p] |-> !busy_r[i_pick[p].session]);

    for (genvar i = 0; i < SHRINK_DEPTH; i++) begin : g_slot
      pick_without_shrink :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_pick_fire[p] && shrink_valid_r[p][i] |-> shrink_r[p][i].session != i_pick[p].session);
    end

    // one verdict for each request, seven cycles after it
    verdict_follows_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_chk_valid[p] |-> ##RISK_VRD_CYCLES i_vrd_valid[p]
        && i_vrd[p].entry == $past(
        o_chk[p].entry, RISK_VRD_CYCLES
    ) && i_vrd[p].session == $past(
        o_chk[p].session, RISK_VRD_CYCLES
    ));

    verdict_was_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vrd_valid[p] |-> $past(
        o_chk_valid[p], RISK_VRD_CYCLES
    ));

    verdict_of_busy_session :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vrd_valid[p] |-> busy_r[i_vrd[p].session]);

    verdict_pass_has_no_reason :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vrd_valid[p] |-> i_vrd[p].pass == (i_vrd[p].reason == RISK_NONE)
        && (i_vrd[p].pass || !i_vrd[p].added));

    // the shrink handshake holds its data until taken
    shrink_held_until_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shrink_valid[p] && !i_shrink_ready[p] |=> o_shrink_valid[p] && $stable(
        o_shrink[p]
    ));

    shrink_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shrink_push[p] |-> !shrink_valid_r[p][SHRINK_DEPTH-1] || shrink_pop[p]);

    shrink_fifo_packed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(shrink_valid_r[p] + 1'b1));

    // a shrink follows the verdict, at the end of a frame
    shrink_after_verdict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shrink_push[p] |-> i_end[p].risk.known && i_end[p].risk.pass);

    reject_never_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end_valid[p] && i_end[p].risk.checked && !i_end[p].risk.pass |-> i_end_failed[p]);
  end

  // the register follows a check from its pick to the cycle after its verdict
  unoffered_covers_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r & ~unoffered_r) == '0);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unoffered_check
    picked_session_unoffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_fire[p] |=> unoffered_r[$past(
        i_pick[p].session
    )]);

    verdict_session_unoffered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vrd_valid[p] |=> unoffered_r[$past(
        i_vrd[p].session
    )]);
  end

  two_ports_check_two_sessions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chk_valid[0] && o_chk_valid[NUM_PORTS-1] && NUM_PORTS > 1
      |-> o_chk[0].session != o_chk[NUM_PORTS-1].session);
`endif

endmodule

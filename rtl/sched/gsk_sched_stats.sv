module gsk_sched_stats
  import gsk_pkg::*;
  import gsk_sched_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_enq_valid,
    input logic     [   NUM_PORTS-1:0] i_issue_valid,
    input logic     [   NUM_PORTS-1:0] i_issue_order,
    input logic     [   NUM_PORTS-1:0] i_commit,
    input logic     [   NUM_PORTS-1:0] i_rollback,
    input logic                        i_retire_valid,
    input outcome_e                    i_retire_outcome,
    input logic     [NUM_SESSIONS-1:0] i_wnd_blocked,
    input logic     [NUM_SESSIONS-1:0] i_cap_wait,

    output logic [SST_COUNT-1:0] o_stat
);

  logic                                  enq_r;
  logic [SST_COUNT-1:0][STAT_PEND_W-1:0] stat_pend_r;
  logic [SST_COUNT-1:0][STAT_PEND_W-1:0] stat_events;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_r <= 1'b0;
    end else begin
      enq_r <= i_enq_valid;
    end
  end

  // spread over later cycles when several land at once
  always_comb begin
    stat_events = '0;
    stat_events[SST_ENQ] = STAT_PEND_W'(enq_r);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_issue_valid[p]) begin
        if (i_issue_order[p]) begin
          stat_events[SST_ISSUE] = stat_events[SST_ISSUE] + 1'b1;
        end else begin
          stat_events[SST_HSEG_ISSUE] = stat_events[SST_HSEG_ISSUE] + 1'b1;
        end
      end
      stat_events[SST_COMMIT]   = stat_events[SST_COMMIT] + STAT_PEND_W'(i_commit[p]);
      stat_events[SST_ROLLBACK] = stat_events[SST_ROLLBACK] + STAT_PEND_W'(i_rollback[p]);
    end
    if (i_retire_valid) begin
      case (i_retire_outcome)
        OUT_BACKLOG: stat_events[SST_BACKLOG] = STAT_PEND_W'(1);
        OUT_STALE: stat_events[SST_STALE] = STAT_PEND_W'(1);
        OUT_MALFORMED: stat_events[SST_MALFORMED] = STAT_PEND_W'(1);
        OUT_NO_SESSION: stat_events[SST_NO_SESSION] = STAT_PEND_W'(1);
        OUT_TPL_DISABLED: stat_events[SST_TPL_DISABLED] = STAT_PEND_W'(1);
        default: ;
      endcase
    end
    stat_events[SST_WND_BLOCK] = STAT_PEND_W'(|i_wnd_blocked);
    stat_events[SST_CAP_WAIT]  = STAT_PEND_W'(|i_cap_wait);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_pend_r <= '0;
    end else begin
      for (int i = 0; i < SST_COUNT; i++) begin
        stat_pend_r[i] <= stat_pend_r[i] + stat_events[i] - STAT_PEND_W'(stat_pend_r[i] != '0);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SST_COUNT; i++) begin
      o_stat[i] = stat_pend_r[i] != '0;
    end
  end

`ifndef SYNTHESIS
  stat_pending_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stat_pend_r[SST_COMMIT] < '1 && stat_pend_r[SST_ISSUE] < '1);
`endif

endmodule

module gsk_mac_tx
  import gsk_pkg::*;
  import gsk_mac_tx_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CLASSES-1:0][11:0] i_quantum,
    input logic                         i_vlan_en,

    // class heads
    input logic     i_new_valid,
    input seg_len_t i_new_len,
    input logic     i_rtx_valid,
    input seg_len_t i_rtx_len,
    input logic     i_ack_valid,
    input logic     i_raw_valid,
    input seg_len_t i_raw_len,

    output logic   o_grant_valid,
    output grant_t o_grant,

    // tcp header for the new, retransmit and ack classes
    input  logic  i_hdr_valid,
    output logic  o_hdr_ready,
    input  beat_t i_hdr,

    // payload per class, raw frames carry the whole frame without fcs
    input  logic  i_new_pay_valid,
    output logic  o_new_pay_ready,
    input  beat_t i_new_pay,
    input  logic  i_rtx_pay_valid,
    output logic  o_rtx_pay_ready,
    input  beat_t i_rtx_pay,
    input  logic  i_raw_pay_valid,
    output logic  o_raw_pay_ready,
    input  beat_t i_raw_pay,

    input wire_vrd_t i_wire_vrd,
    input logic      i_void,

    output logic     o_tx_start,
    output logic     o_tx_commit,
    output logic     o_tx_done_valid,
    output tx_done_t o_tx_done,

    output logic [XGMII_DW-1:0] o_txd,
    output logic [XGMII_CW-1:0] o_txc,

    output logic [TST_COUNT-1:0] o_stat,
    output logic [          2:0] o_stat_bytes
);

  typedef struct packed {
    tx_class_e  class_id;
    logic       has_hdr;
    logic       vlan;
    seg_len_t   len;
    frame_len_t data_len;
  } frame_t;

  typedef enum logic [2:0] {
    A_IDLE,
    A_PRE,
    A_BODY,
    A_FCS,
    A_TAIL,
    A_BADFCS,
    A_TERM
  } asm_state_e;

  localparam int FRAMES = 2;

  // class offers
  logic          [NUM_CLASSES-1:0]      offer_valid;
  frame_len_t    [NUM_CLASSES-1:0]      offer_len;
  seg_len_t      [NUM_CLASSES-1:0]      offer_pay_len;
  frame_len_t    [NUM_CLASSES-1:0]      class_hdr_len;
  logic                                 vlan_r;
  logic                                 allow;
  logic                                 pick;
  tx_class_e                            pick_class;
  frame_t                               grant_frame;
  logic                                 grant_slot;
  tx_class_e                            head_class;

  // granted frames, the head is on the wire or next to start
  frame_t        [     FRAMES-1:0]      frame_r;
  logic          [            1:0]      count_r;
  logic          [            1:0]      hold_r;
  logic                                 started_r;
  frame_t                               head;
  logic                                 head_new;

  // assembler
  asm_state_e                           state_r;
  frame_len_t                           pos_r;
  logic          [           15:0]      carry_r;
  logic          [            1:0]      gap_r;
  logic          [            1:0]      dic_r;
  logic          [            1:0]      dic_pend_r;
  logic                                 dic_pend_valid_r;
  logic                                 dic_apply_r;
  logic                                 hdr_done_r;
  logic                                 pay_done_r;
  logic                                 ended_r;
  logic                                 aborted_r;
  abort_reason_e                        reason_r;
  logic                                 cancelled_r;
  frame_len_t                           hdr_len;
  frame_len_t                           pay_start;
  frame_len_t                           data_end;
  logic          [            1:0]      tail_bytes;
  logic                                 need_hdr;
  logic                                 need_pay;
  logic                                 last_data;
  logic                                 vrd_bad;
  logic                                 vrd_good;
  abort_reason_e                        vrd_abort;
  logic                                 void_head;
  logic                                 stop_start;
  logic                                 starved;
  logic                                 can_start;
  logic                                 verdict_due;
  logic                                 kill;
  logic                                 finish;
  logic                                 drained;
  logic                                 drain;

  logic                                 pay_valid;
  beat_t                                pay;
  logic                                 pay_take;
  logic                                 hdr_take;
  logic                                 pay_ready;

  // stream readies for the next cycle
  // the readies need every field of the next head but its data length
  // verilator lint_off UNUSEDSIGNAL
  frame_t                               head_nxt;
  // verilator lint_on UNUSEDSIGNAL
  logic          [            1:0]      count_nxt;
  logic                                 body_nxt;
  frame_len_t                           pos_nxt;
  frame_len_t                           hdr_len_nxt;
  frame_len_t                           pay_start_nxt;
  logic                                 drain_nxt;
  logic                                 hdr_done_nxt;
  logic                                 pay_done_nxt;
  logic                                 hdr_ready_nxt;
  logic                                 pay_ready_nxt;
  logic                                 hdr_ready_r;
  logic                                 pay_ready_r;
  logic                                 new_pay_ready_r;
  logic                                 rtx_pay_ready_r;
  logic                                 raw_pay_ready_r;
  logic          [  TST_COUNT-1:0]      stat_nxt;
  logic          [  TST_COUNT-1:0]      stat_r;

  wire_kind_e                           kind;
  logic          [           31:0]      data;
  logic                                 begin_frame;
  logic                                 end_wire;
  logic          [            1:0]      term_lane;
  logic                                 abort_now;
  abort_reason_e                        abort_reason;

  logic          [            1:0]      done_pipe_r;
  tx_done_t      [            1:0]      done_info_r;
  logic          [            1:0][2:0] bytes_pipe_r;
  logic          [            2:0]      wire_bytes;

  // frame lengths for the deficit
  assign offer_valid = {i_raw_valid, i_ack_valid, i_rtx_valid, i_new_valid};
  assign offer_len[CLS_NEW] = data_bytes(1'b1, vlan_r, i_new_len);
  assign offer_len[CLS_RETX] = data_bytes(1'b1, vlan_r, i_rtx_len);
  assign offer_len[CLS_ACK] = data_bytes(1'b1, vlan_r, '0);
  assign offer_len[CLS_RAW] = data_bytes(1'b0, 1'b0, i_raw_len);
  assign offer_pay_len = {i_raw_len, seg_len_t'(0), i_rtx_len, i_new_len};

  // The arbiter registers the settings itself, a change applies to frames granted from the
  // next cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vlan_r <= 1'b0;
    end else begin
      vlan_r <= i_vlan_en;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_hdr_len[c] = tx_class_e'(c) == CLS_RAW ? '0
          : frame_len_t'(i_vlan_en ? HDR_VLAN_BYTES : HDR_BYTES);
    end
  end

  // one frame may wait besides the one on the wire
  assign allow = !o_grant_valid && (count_r == 2'd0 || (count_r == 2'd1 && started_r));

  gsk_mac_tx_arb u_arb (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_allow     (allow),
      .i_valid     (offer_valid),
      .i_len       (offer_pay_len),
      .i_hdr_len   (class_hdr_len),
      .i_quantum   (i_quantum),
      .o_pick      (pick),
      .o_pick_class(pick_class)
  );

  // The frame is queued from the offer in the grant cycle, where it is still held unchanged,
  // to keep the length mux off the pick path. Until then only its class is known.
  always_comb begin
    grant_frame.class_id = o_grant.class_id;
    grant_frame.has_hdr = o_grant.class_id != CLS_RAW;
    grant_frame.vlan = vlan_r;
    grant_frame.data_len = offer_len[o_grant.class_id];
    grant_frame.len = offer_pay_len[o_grant.class_id];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant_valid <= 1'b0;
      o_grant       <= '0;
    end else begin
      o_grant_valid    <= pick;
      o_grant.class_id <= pick_class;
    end
  end

  // frame queue
  assign head = frame_r[0];
  assign head_class = o_grant_valid && count_r == 2'd1 ? o_grant.class_id : head.class_id;
  assign head_new = head_class == CLS_NEW;
  assign grant_slot = count_r == 2'd2 && !finish;

  // the verdict input follows grants and dones one cycle late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      hold_r  <= '0;
    end else begin
      count_r <= count_r + 2'(pick) - 2'(finish);
      if (finish) begin
        hold_r <= 2'd2;
      end else if (pick && count_r == '0) begin
        hold_r <= 2'd1;
      end else if (hold_r != '0) begin
        hold_r <= hold_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) begin
      frame_r[0] <= frame_r[1];
    end
    if (o_grant_valid) begin
      frame_r[grant_slot] <= grant_frame;
    end
  end

  // position of the beat in the frame
  assign hdr_len = head.has_hdr ? frame_len_t'(head.vlan ? HDR_VLAN_BYTES : HDR_BYTES) : '0;
  assign pay_start = head.has_hdr ? hdr_len - frame_len_t'(2) : '0;
  assign data_end = hdr_len + frame_len_t'(head.len);
  assign tail_bytes = head.data_len[1:0];
  assign need_hdr = head.has_hdr && pos_r < hdr_len;
  assign need_pay = head.len != '0 && pos_r >= pay_start && pos_r - pay_start < frame_len_t'(head.len);
  assign last_data = head.data_len - pos_r <= frame_len_t'(4);

  // A failed risk check stops the frame whatever the copy's verdict says.
  assign vrd_bad = head_new && ((i_wire_vrd.known && !i_wire_vrd.good) || i_wire_vrd.risk);
  assign vrd_good = !head_new || (i_wire_vrd.known && i_wire_vrd.good && !i_wire_vrd.risk);
  assign vrd_abort = i_wire_vrd.risk ? ABORT_RISK : ABORT_VERDICT;

  // A void pure ACK or resend is cancelled like an order with a bad verdict,
  // but only before its start character leaves. Once started it is sent whole.
  assign void_head = i_void && (head_class == CLS_ACK || head_class == CLS_RETX);
  assign stop_start = vrd_bad || void_head;

  always_comb begin
    case (head.class_id)
      CLS_NEW: begin
        pay_valid = i_new_pay_valid;
        pay = i_new_pay;
      end
      CLS_RETX: begin
        pay_valid = i_rtx_pay_valid;
        pay = i_rtx_pay;
      end
      default: begin
        pay_valid = i_raw_pay_valid;
        pay = i_raw_pay;
      end
    endcase
  end

  assign starved = (need_hdr && !i_hdr_valid) || (need_pay && !pay_valid);

  // A frame with a header starts on the grant alone, and its verdict is checked one cycle later
  // while the start word is still in the encoder. A raw frame has no header to cover the
  // latency of its source, so it waits for its first beat.
  assign verdict_due = hold_r == '0;
  assign can_start = count_r != '0 && hold_r <= 2'd1 && !started_r && !cancelled_r && gap_r == '0
      && (head_class != CLS_RAW || i_raw_pay_valid);

  // stream handshakes
  assign drain = count_r != '0 && aborted_r;
  assign o_hdr_ready = hdr_ready_r;
  assign pay_ready = pay_ready_r;
  assign o_new_pay_ready = new_pay_ready_r;
  assign o_rtx_pay_ready = rtx_pay_ready_r;
  assign o_raw_pay_ready = raw_pay_ready_r;
  assign hdr_take = o_hdr_ready && i_hdr_valid;
  assign pay_take = pay_ready && count_r != '0 && pay_valid;

  // The readies are decided a cycle ahead from the state, position and head
  // that the registers below will hold, so they leave the unit from flops.
  always_comb begin
    head_nxt = frame_r[0];
    if (finish) begin
      head_nxt = frame_r[1];
    end
    if (o_grant_valid && !grant_slot) begin
      head_nxt = grant_frame;
    end
    count_nxt = count_r + 2'(pick) - 2'(finish);

    body_nxt = (state_r == A_PRE && !kill)
        || (state_r == A_BODY && !abort_now && kind != K_LAST && !last_data);
    pos_nxt = state_r == A_PRE ? '0 : pos_r + frame_len_t'(4);
    hdr_len_nxt = head_nxt.has_hdr ? frame_len_t'(head_nxt.vlan ? HDR_VLAN_BYTES : HDR_BYTES) : '0;
    pay_start_nxt = head_nxt.has_hdr ? hdr_len_nxt - frame_len_t'(2) : '0;

    drain_nxt = count_nxt != '0 && !finish && (aborted_r || abort_now
        || (state_r == A_IDLE && can_start && verdict_due && stop_start) || kill);
    hdr_done_nxt = !finish && (hdr_done_r || (hdr_take && i_hdr.last));
    pay_done_nxt = !finish && (pay_done_r || (pay_take && pay.last));

    hdr_ready_nxt = (body_nxt && head_nxt.has_hdr && pos_nxt < hdr_len_nxt)
        || (drain_nxt && head_nxt.has_hdr && !hdr_done_nxt);
    pay_ready_nxt = (body_nxt && head_nxt.len != '0 && pos_nxt >= pay_start_nxt
        && pos_nxt - pay_start_nxt < frame_len_t'(head_nxt.len))
        || (drain_nxt && head_nxt.len != '0 && !pay_done_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_ready_r     <= 1'b0;
      pay_ready_r     <= 1'b0;
      new_pay_ready_r <= 1'b0;
      rtx_pay_ready_r <= 1'b0;
      raw_pay_ready_r <= 1'b0;
    end else begin
      hdr_ready_r     <= hdr_ready_nxt;
      pay_ready_r     <= pay_ready_nxt;
      new_pay_ready_r <= pay_ready_nxt && count_nxt != '0 && head_nxt.class_id == CLS_NEW;
      rtx_pay_ready_r <= pay_ready_nxt && count_nxt != '0 && head_nxt.class_id == CLS_RETX;
      raw_pay_ready_r <= pay_ready_nxt && count_nxt != '0 && head_nxt.class_id == CLS_RAW;
    end
  end

  assign drained = (!head.has_hdr || hdr_done_r || (hdr_take && i_hdr.last))
      && (head.len == '0 || pay_done_r || (pay_take && pay.last));

  // beat contents
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      frame_len_t index;
      logic [7:0] byte_value;
      index = pos_r + frame_len_t'(lane);
      if (!head.has_hdr) begin
        byte_value = pay.data[8*lane+:8];
      end else if (index < hdr_len) begin
        byte_value = i_hdr.data[8*lane+:8];
      end else if (lane < 2) begin
        byte_value = carry_r[8*lane+:8];
      end else begin
        byte_value = pay.data[8*(lane-2)+:8];
      end
      data[8*lane+:8] = index < data_end ? byte_value : 8'd0;
    end
  end

  // wire sequence
  always_comb begin
    kind = K_IDLE;
    begin_frame = 1'b0;
    end_wire = 1'b0;
    term_lane = '0;
    abort_now = 1'b0;
    abort_reason = ABORT_VERDICT;
    case (state_r)
      A_IDLE: begin
        if (can_start && !(verdict_due && stop_start)) begin
          kind = K_START;
          begin_frame = 1'b1;
        end
      end
      A_PRE: begin
        kind = stop_start ? K_IDLE : K_PRE;
      end
      A_BODY: begin
        kind = last_data && tail_bytes != '0 ? K_LAST : K_DATA;
        if (vrd_bad) begin
          abort_now = 1'b1;
          abort_reason = vrd_abort;
        end else if (starved) begin
          abort_now = 1'b1;
          abort_reason = ABORT_UNDERRUN;
        end else if (kind == K_LAST && !vrd_good) begin
          abort_now = 1'b1;
          abort_reason = ABORT_LATE;
        end
      end
      A_FCS: begin
        kind = K_FCS;
        if (!vrd_good) begin
          abort_now = 1'b1;
          abort_reason = vrd_bad ? vrd_abort : ABORT_LATE;
        end
      end
      A_TAIL: begin
        kind = K_TAIL;
        end_wire = 1'b1;
        term_lane = tail_bytes;
      end
      A_BADFCS: kind = K_BADFCS;
      A_TERM: begin
        kind = K_TERM;
        end_wire = 1'b1;
      end
      default: begin
        kind = K_IDLE;
      end
    endcase
    if (abort_now) begin
      kind = K_ABORT;
    end
  end

  // a bad verdict or a void in the preamble cycle takes back the start word before it reaches
  // the pins
  assign kill = state_r == A_PRE && stop_start;

  // The preamble cycle is the last in which a verdict can stop the start, so a verdict that
  // turns bad from this cycle on finds the start character on the pins.
  assign o_tx_commit = state_r == A_PRE;

  // a frame ends once its terminate is out and both streams are drained
  assign finish = count_r != '0 && (ended_r || cancelled_r || end_wire) && drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= A_IDLE;
      pos_r            <= '0;
      gap_r            <= '0;
      dic_r            <= '0;
      dic_pend_r       <= '0;
      dic_pend_valid_r <= 1'b0;
      dic_apply_r      <= 1'b0;
      started_r        <= 1'b0;
      ended_r          <= 1'b0;
      aborted_r        <= 1'b0;
      cancelled_r      <= 1'b0;
      reason_r         <= ABORT_VERDICT;
      hdr_done_r       <= 1'b0;
      pay_done_r       <= 1'b0;
    end else begin
      if (gap_r != '0 && state_r == A_IDLE) begin
        gap_r <= gap_r - 1'b1;
      end
      if (hdr_take && i_hdr.last) begin
        hdr_done_r <= 1'b1;
      end
      if (pay_take && pay.last) begin
        pay_done_r <= 1'b1;
      end

      // the count moves only when the next frame follows at the shortest gap
      if (state_r == A_IDLE && gap_r == '0 && dic_pend_valid_r) begin
        dic_pend_valid_r <= 1'b0;
        dic_apply_r      <= begin_frame;
      end
      if (state_r == A_PRE) begin
        dic_apply_r <= 1'b0;
        if (dic_apply_r && !kill) begin
          dic_r <= dic_pend_r;
        end
      end

      case (state_r)
        A_IDLE: begin
          if (can_start && verdict_due && stop_start) begin
            cancelled_r <= 1'b1;
            aborted_r   <= 1'b1;
            reason_r    <= vrd_bad ? vrd_abort : ABORT_VERDICT;
          end else if (begin_frame) begin
            state_r   <= A_PRE;
            started_r <= 1'b1;
          end
        end
        A_PRE: begin
          if (kill) begin
            state_r     <= A_IDLE;
            cancelled_r <= 1'b1;
            aborted_r   <= 1'b1;
            reason_r    <= vrd_bad ? vrd_abort : ABORT_VERDICT;
          end else begin
            state_r <= A_BODY;
          end
          pos_r <= '0;
        end
        A_BODY: begin
          if (abort_now) begin
            state_r <= A_BADFCS;
          end else if (kind == K_LAST) begin
            state_r <= A_TAIL;
          end else if (last_data) begin
            state_r <= A_FCS;
          end
          pos_r <= pos_r + frame_len_t'(4);
        end
        A_FCS:    state_r <= abort_now ? A_BADFCS : A_TERM;
        A_BADFCS: state_r <= A_TERM;
        A_TAIL, A_TERM: begin
          state_r          <= A_IDLE;
          ended_r          <= 1'b1;
          dic_pend_r       <= dic_r + term_lane;
          dic_pend_valid_r <= 1'b1;
          if (term_lane == '0) begin
            gap_r <= 2'd2;
          end else if (int'(dic_r) + int'(term_lane) <= 3) begin
            gap_r <= 2'd2;
          end else begin
            // the count drops by 4 - term_lane, which is the same sum modulo 4
            gap_r <= 2'd3;
          end
        end
        default:  state_r <= A_IDLE;
      endcase

      if (abort_now) begin
        aborted_r <= 1'b1;
        reason_r  <= abort_reason;
      end

      if (finish) begin
        started_r   <= 1'b0;
        ended_r     <= 1'b0;
        aborted_r   <= 1'b0;
        cancelled_r <= 1'b0;
        hdr_done_r  <= 1'b0;
        pay_done_r  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_take) begin
      carry_r <= pay.data[31:16];
    end
  end

  gsk_mac_tx_enc u_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_kind (kind),
      .i_kill (kill),
      .i_data (data),
      .i_bytes(tail_bytes),
      .o_start(o_tx_start),
      .o_txd  (o_txd),
      .o_txc  (o_txc)
  );

  // frame bytes on the wire, the inverted fcs of an abort included
  always_comb begin
    case (kind)
      K_DATA, K_LAST, K_FCS, K_BADFCS: wire_bytes = 3'd4;
      K_TAIL: wire_bytes = {1'b0, tail_bytes};
      default: wire_bytes = '0;
    endcase
  end

  // done and statistics line up with the terminate on the pins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pipe_r  <= '0;
      bytes_pipe_r <= '0;
    end else begin
      done_pipe_r  <= {done_pipe_r[0], finish};
      bytes_pipe_r <= {bytes_pipe_r[0], wire_bytes};
    end
  end

  always_ff @(posedge i_clk) begin
    done_info_r[0].class_id  <= head.class_id;
    done_info_r[0].aborted   <= aborted_r || abort_now;
    done_info_r[0].cancelled <= cancelled_r;
    done_info_r[0].reason    <= aborted_r ? reason_r : abort_reason;
    done_info_r[1]           <= done_info_r[0];
  end

  assign o_tx_done_valid = done_pipe_r[1];
  assign o_tx_done = done_info_r[1];

  // TST_BYTES takes its count from o_stat_bytes
  assign o_stat_bytes = bytes_pipe_r[1];

  // done statistics decoded from the first done stage, a cycle early
  always_comb begin
    stat_nxt = '0;
    if (done_pipe_r[0]) begin
      stat_nxt[TST_ABORTS]   = done_info_r[0].aborted && !done_info_r[0].cancelled;
      stat_nxt[TST_UNDERRUN] = done_info_r[0].aborted && done_info_r[0].reason == ABORT_UNDERRUN;
      if (!done_info_r[0].aborted) begin
        stat_nxt[TST_ORDERS] = done_info_r[0].class_id == CLS_NEW;
        stat_nxt[TST_RETX] = done_info_r[0].class_id == CLS_RETX;
        stat_nxt[TST_ACKS] = done_info_r[0].class_id == CLS_ACK;
        stat_nxt[TST_RAW] = done_info_r[0].class_id == CLS_RAW;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= stat_nxt;
    end
  end

  always_comb begin
    o_stat = stat_r;
    o_stat[TST_FRAMES] = o_tx_start;
  end

`ifndef SYNTHESIS
  hdr_ready_decided_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr_ready == ((state_r == A_BODY && need_hdr) || (drain && head.has_hdr && !hdr_done_r)));

  pay_ready_decided_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pay_ready == ((state_r == A_BODY && need_pay) || (drain && head.len != '0 && !pay_done_r)));

  class_ready_decided_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_new_pay_ready == (pay_ready && count_r != '0 && head.class_id == CLS_NEW)
      && o_rtx_pay_ready == (pay_ready && count_r != '0 && head.class_id == CLS_RETX)
      && o_raw_pay_ready == (pay_ready && count_r != '0 && head.class_id == CLS_RAW));

  done_stat_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_tx_done_valid |-> o_stat[TST_ABORTS] == 1'b0 && o_stat[TST_ORDERS] == 1'b0
      && o_stat[TST_RETX] == 1'b0 && o_stat[TST_ACKS] == 1'b0 && o_stat[TST_RAW] == 1'b0
      && o_stat[TST_UNDERRUN] == 1'b0);

  at_most_two_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2);

  grant_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid |-> offer_valid[o_grant.class_id]);

  done_only_for_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> count_r != '0);

  header_last_where_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == A_BODY && hdr_take |-> i_hdr.last == (pos_r + frame_len_t'(4) >= hdr_len));

  payload_last_where_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == A_BODY && pay_take |-> pay.last == (pos_r - pay_start + frame_len_t'(4) >= frame_len_t'(head.len)));

  // the underrun test turns this one off, the abort itself is handled
  no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == A_BODY |-> !starved)
  else $error("port %0d: payload or header source ran dry", PORT);

  fcs_only_when_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind inside {K_LAST, K_FCS} |-> vrd_good);

  start_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_grant_valid && count_r == 2'd1 && !started_r && hold_r <= 2'd1 && gap_r == '0
      && o_grant.class_id != CLS_RAW |-> begin_frame);

  start_on_pins_unless_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    begin_frame ##1 !kill |=> o_tx_start && o_txd[7:0] == XGMII_START);

  killed_start_not_on_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kill |=> !o_tx_start && o_txc == '1 && o_txd == {4{XGMII_IDLE}});

  gap_at_least_nine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_wire |-> ##1 !begin_frame [* 2]);

  header_ends_with_two_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_take && i_hdr.last |-> i_hdr.keep == 4'b0011);

  payload_keep_matches_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pay_take && pay.last && !drain |->
      pay.keep == 4'((5'd2 << 2'(head.len - 1'b1)) - 1'b1));

  void_never_on_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == A_PRE && void_head |=> !o_tx_start);

  // a failed risk check ends the frame with ABORT_RISK, on the wire or before it
  risk_aborts_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {A_BODY, A_FCS} && head_new && i_wire_vrd.risk |->
      abort_now && abort_reason == ABORT_RISK);

  risk_cancels_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kill && vrd_bad && i_wire_vrd.risk |=> cancelled_r && reason_r == ABORT_RISK);

  risk_reason_only_for_orders :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_done_valid && o_tx_done.aborted && o_tx_done.reason == ABORT_RISK |->
      o_tx_done.class_id == CLS_NEW);

  start_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_start |-> $past(o_tx_commit));

  // A frame on the wire is stopped only by its copy's own bad verdict or its risk check, never
  // by a late or poison mark, which the scheduler reports with the copy's good reason.
  committed_order_stopped_by_its_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {A_BODY, A_FCS} && vrd_bad && !i_wire_vrd.risk |->
      i_wire_vrd.reason != VRD_GOOD);

  good_verdict_has_good_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wire_vrd.known && i_wire_vrd.good |-> i_wire_vrd.reason == VRD_GOOD);
`endif

endmodule

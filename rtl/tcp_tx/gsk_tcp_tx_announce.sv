module gsk_tcp_tx_announce
  import gsk_pkg::*;
  import gsk_tcp_tx_pkg::*;
#(
    parameter int SESSIONS = NUM_SESSIONS
) (
    input logic i_clk,
    input logic i_rst_n,

    // event applied in s2
    input logic       i_changed,
    input logic       i_dup_ack,
    input logic       i_state_write,
    input logic       i_nxt_write,
    input logic       i_una_advance,
    input logic       i_shrink,
    input sess_t      i_session,
    input seq_t       i_seq,
    input seq_t       i_ack,
    input snd_state_t i_state,
    input seq_t       i_snd_nxt,

    output logic     o_wnd_upd_valid,
    output wnd_upd_t o_wnd_upd,
    output logic     o_dupack_valid,
    output sess_t    o_dupack,

    output logic                        o_sess_evt_valid,
    input  logic                        i_sess_evt_ready,
    output sess_evt_t                   o_sess_evt,
    output logic      [SEV_COUNT_W-1:0] o_sev_count,
    output logic      [SEV_COUNT_W-1:0] o_sev_count_nxt,

    output seq_t [SESSIONS-1:0] o_snd_una,

    input  logic                       i_rd_valid,
    input  sess_t                      i_rd_session,
    input  logic        [SESSIONS-1:0] i_installed,
    input  seq_t        [SESSIONS-1:0] i_ack_sent,
    output sess_state_t                o_rd_state
);

  // readback copy, written together with snd_nxt
  typedef struct packed {
    seq_t una;
    seq_t wnd;
    seq_t wl1;
    seq_t wl2;
    seq_t nxt;
  } readback_t;

  localparam int ADDR_W = $clog2(SESSIONS);
  localparam int READBACK_W = $bits(readback_t);
  localparam int SEV_W = $bits(sess_evt_t);

  // per-session flops
  seq_t       [   SESSIONS-1:0] snd_una_r;

  // s3 announce
  logic                         s3_changed_r;
  logic                         s3_dup_ack_r;
  logic                         s3_record_r;
  sess_t                        s3_session_r;
  snd_state_t                   s3_state_r;
  seq_t                         s3_snd_nxt_r;
  logic                         s3_una_moved_r;
  seq_t                         s3_wnd;
  readback_t                    s3_readback;

  // window events
  logic                         sev_push_ready;
  logic       [SEV_COUNT_W-1:0] sev_count;
  logic       [SEV_COUNT_W-1:0] sev_count_nxt;
  sess_evt_t                    sev_in;
  logic                         sev_head_valid;
  sess_evt_t                    sev_head;
  logic                         sev_pop;

  // readback
  seq_t                         rd_ack_sent_r;
  logic                         rd_installed_r;
  readback_t                    rd_ram;

  // s3: the state of s2 is registered before snd_wnd is formed for the
  // window announcement and the readback copy, so the duplicate-ACK pulse is
  // held back with it to keep the two in order

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_changed_r <= 1'b0;
      s3_dup_ack_r <= 1'b0;
      s3_record_r  <= 1'b0;
    end else begin
      s3_changed_r <= i_changed;
      s3_dup_ack_r <= i_dup_ack;
      s3_record_r  <= i_state_write || i_nxt_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_changed || i_dup_ack || i_state_write || i_nxt_write) begin
      s3_session_r   <= i_session;
      s3_state_r     <= i_state;
      s3_snd_nxt_r   <= i_snd_nxt;
      s3_una_moved_r <= i_una_advance;
    end
  end

  assign s3_wnd = prefix_add(s3_state_r.right, ~s3_state_r.una, 1'b1);
  assign s3_readback = '{
          una: s3_state_r.una,
          wnd: s3_wnd,
          wl1: s3_state_r.wl1,
          wl2: s3_state_r.wl2,
          nxt: s3_snd_nxt_r
      };

  // snd_una for the probes moves with the window announcement
  always_ff @(posedge i_clk) begin
    if (s3_record_r) begin
      snd_una_r[s3_session_r] <= s3_state_r.una;
    end
  end

  assign o_snd_una = snd_una_r;

  // outputs, registered

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wnd_upd_valid <= 1'b0;
      o_dupack_valid  <= 1'b0;
    end else begin
      o_wnd_upd_valid <= s3_changed_r;
      o_dupack_valid  <= s3_dup_ack_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_changed_r) begin
      o_wnd_upd <= '{
          session: s3_session_r,
          snd_una: s3_state_r.una,
          snd_wnd: s3_wnd,
          snd_nxt: s3_snd_nxt_r,
          una_moved: s3_una_moved_r
      };
    end
    if (s3_dup_ack_r) begin
      o_dupack <= s3_session_r;
    end
  end

  // window events to the host

  assign sev_in = '{session: i_session, kind: SEV_WND_BACK, seq: i_seq, ack: i_ack};

  gsk_fifo #(
      .WIDTH(SEV_W),
      .DEPTH(SEV_DEPTH)
  ) u_sev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_shrink),
      .o_ready(sev_push_ready),
      .i_data (sev_in),
      .o_valid(sev_head_valid),
      .i_ready(sev_pop),
      .o_data (sev_head),
      .o_count(sev_count)
  );

  assign sev_count_nxt = sev_count + SEV_COUNT_W'(i_shrink && sev_push_ready) -
      SEV_COUNT_W'(sev_pop);

  assign o_sev_count = sev_count;
  assign o_sev_count_nxt = sev_count_nxt;

  // output register behind the queue's read mux
  assign sev_pop = sev_head_valid && (!o_sess_evt_valid || i_sess_evt_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sess_evt_valid <= 1'b0;
    end else if (!o_sess_evt_valid || i_sess_evt_ready) begin
      o_sess_evt_valid <= sev_head_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sev_pop) begin
      o_sess_evt <= sev_head;
    end
  end

  // readback

  gsk_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(READBACK_W)
  ) u_readback_ram (
      .i_clk    (i_clk),
      .i_wr_en  (s3_record_r),
      .i_wr_addr(ADDR_W'(s3_session_r)),
      .i_wr_data(s3_readback),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(ADDR_W'(i_rd_session)),
      .o_rd_data(rd_ram)
  );

  // A reset leaves the copy and ack_sent as they were, so the host can read
  // where each session stood. A session never installed reads undefined.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_installed_r <= 1'b0;
    end else if (i_rd_valid) begin
      rd_installed_r <= i_installed[i_rd_session];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_ack_sent_r <= i_ack_sent[i_rd_session];
    end
  end

  assign o_rd_state = '{
          snd_una: rd_ram.una,
          snd_nxt: rd_ram.nxt,
          snd_wnd: rd_ram.wnd,
          snd_wl1: rd_ram.wl1,
          snd_wl2: rd_ram.wl2,
          ack_sent: rd_ack_sent_r,
          installed: rd_installed_r
      };

`ifndef SYNTHESIS
  sev_never_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shrink |-> sev_push_ready);

  sev_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sess_evt_valid && !i_sess_evt_ready |=> o_sess_evt_valid && $stable(
      o_sess_evt
  ));

  // the copy moves only for an installed session, so after a reset it keeps
  // every word until the install
  readback_only_installed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_record_r |-> i_installed[s3_session_r]);

  una_not_above_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wnd_upd_valid |-> seq_le(
      o_wnd_upd.snd_una, o_wnd_upd.snd_nxt
  ));
`endif

endmodule

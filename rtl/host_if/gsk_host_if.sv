module gsk_host_if
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register slave
    input  logic               i_axil_awvalid,
    output logic               o_axil_awready,
    input  logic [AXIL_AW-1:0] i_axil_awaddr,
    input  logic               i_axil_wvalid,
    output logic               o_axil_wready,
    input  logic [       31:0] i_axil_wdata,
    input  logic [        3:0] i_axil_wstrb,
    output logic               o_axil_bvalid,
    input  logic               i_axil_bready,
    output logic [        1:0] o_axil_bresp,
    input  logic               i_axil_arvalid,
    output logic               o_axil_arready,
    input  logic [AXIL_AW-1:0] i_axil_araddr,
    output logic               o_axil_rvalid,
    input  logic               i_axil_rready,
    output logic [       31:0] o_axil_rdata,
    output logic [        1:0] o_axil_rresp,

    // host streams
    output logic        o_hrx_tvalid,
    input  logic        i_hrx_tready,
    output logic [31:0] o_hrx_tdata,
    output logic [ 3:0] o_hrx_tkeep,
    output logic        o_hrx_tlast,
    input  logic        i_htx_tvalid,
    output logic        o_htx_tready,
    input  logic [31:0] i_htx_tdata,
    input  logic [ 3:0] i_htx_tkeep,
    input  logic        i_htx_tlast,

    output logic o_irq,

    // configuration out
    output cfg_t                       o_cfg,
    output group_t    [NUM_GROUPS-1:0] o_groups,
    output cyc_t                       o_cycle,
    output ts_t                        o_ns_time,
    output logic                       o_sess_cmd_valid,
    output sess_cmd_t                  o_sess_cmd,
    input  logic                       i_init_done,

    // template and descriptor windows in the order builder
    output logic     o_tpl_cfg_valid,
    output cfg_req_t o_tpl_cfg_req,
    input  logic     i_tpl_cfg_done,
    input  cfg_rsp_t i_tpl_cfg_rsp,

    // risk window in the risk unit
    output logic     o_risk_cfg_valid,
    output cfg_req_t o_risk_cfg_req,
    input  logic     i_risk_cfg_done,
    input  cfg_rsp_t i_risk_cfg_rsp,

    // session state readback
    output logic                           o_sess_rd_valid,
    output sess_t                          o_sess_rd_session,
    input  sess_state_t                    i_sess_rd_state,
    input  seq_t        [NUM_SESSIONS-1:0] i_rcv_nxt,
    input  gen_tag_t                       i_gen_tag,

    // records toward the host
    input  logic       [      NUM_FEEDS-1:0] i_feed_raw_valid,
    input  raw_beat_t  [      NUM_FEEDS-1:0] i_feed_raw,
    input  logic       [      NUM_PORTS-1:0] i_port_raw_valid,
    input  raw_beat_t  [      NUM_PORTS-1:0] i_port_raw,
    output logic       [               15:0] o_pay_space,
    input  logic                             i_pay_valid,
    output logic                             o_pay_ready,
    input  beat_t                            i_pay,
    input  logic                             i_pay_first,
    input  pay_desc_t                        i_pay_desc,
    input  logic                             i_trig_rpt_valid,
    output logic                             o_trig_rpt_ready,
    input  trig_rpt_t                        i_trig_rpt,
    input  logic                             i_sent_rpt_valid,
    input  trig_rpt_t                        i_sent_rpt,
    input  logic                             i_abort_rpt_valid,
    input  abort_rpt_t                       i_abort_rpt,
    input  logic       [NUM_SEV_SOURCES-1:0] i_sess_evt_valid,
    output logic       [NUM_SEV_SOURCES-1:0] o_sess_evt_ready,
    input  sess_evt_t  [NUM_SEV_SOURCES-1:0] i_sess_evt,
    input  logic                             i_hoff_valid,
    output logic                             o_hoff_ready,
    input  hoff_beat_t                       i_hoff,
    output logic                             o_hoff_idle,

    // host transmit: session segments to the scheduler
    output logic                                        o_hseg_valid,
    input  logic                                        i_hseg_ready,
    output hseg_t                                       o_hseg,
    input  logic                                        i_hseg_free_valid,
    input  hseg_free_t                                  i_hseg_free,
    input  logic       [NUM_PORTS-1:0]                  i_hseg_rd_valid,
    input  logic       [NUM_PORTS-1:0][HSEG_SLOT_W-1:0] i_hseg_rd_slot,
    input  logic       [NUM_PORTS-1:0][HSEG_WORD_W-1:0] i_hseg_rd_addr,
    output logic       [NUM_PORTS-1:0][           31:0] o_hseg_rd_data,

    // host transmit: raw frames to each mac
    output logic     [NUM_PORTS-1:0] o_raw_tx_valid,
    output seg_len_t [NUM_PORTS-1:0] o_raw_tx_len,
    input  logic     [NUM_PORTS-1:0] i_grant_valid,
    input  grant_t   [NUM_PORTS-1:0] i_grant,
    output logic     [NUM_PORTS-1:0] o_raw_pay_valid,
    input  logic     [NUM_PORTS-1:0] i_raw_pay_ready,
    output beat_t    [NUM_PORTS-1:0] o_raw_pay,

    // abort and start times per port for statistics
    input logic     [NUM_PORTS-1:0] i_tx_done_valid,
    input tx_done_t [NUM_PORTS-1:0] i_tx_done,

    // statistics pulses
    input logic [   NUM_FEEDS-1:0][FST_COUNT-1:0] i_feed_stat,
    input logic [   DST_COUNT-1:0]                i_dedup_stat,
    input logic [   XST_COUNT-1:0]                i_exact_stat,
    input logic [   SST_COUNT-1:0]                i_sched_stat,
    input logic [   OST_COUNT-1:0]                i_build_stat,
    input logic [   CST_COUNT-1:0]                i_tcp_tx_stat,
    input logic [   BST_COUNT-1:0]                i_retx_stat,
    input logic [   NUM_PORTS-1:0][RST_COUNT-1:0] i_tcp_rx_stat,
    input logic [   NUM_PORTS-1:0][TST_COUNT-1:0] i_mac_stat,
    input logic [   NUM_PORTS-1:0][          2:0] i_mac_bytes,
    input logic [   NUM_PORTS-1:0][PST_COUNT-1:0] i_risk_stat,
    input logic [NUM_SESSIONS-1:0]                i_risk_stat_reject
);

  import gsk_host_if_pkg::*;

  localparam int NUM_RAW = NUM_FEEDS + NUM_PORTS;
  localparam int IRQ_HRX_DROP = 3;
  localparam int IRQ_HTX_BAD = 4;
  localparam int IRQ_OVERLOAD = 5;
  localparam int IRQ_EXACT_OVERFLOW = 6;
  localparam int IRQ_ABORT = 7;

  logic                                         req_valid;
  logic                                         req_ready;
  logic                                         req_write;
  logic           [          AXIL_AW-1:2]       req_addr;
  logic           [                 31:0]       req_wdata;
  logic           [                  3:0]       req_strb;
  logic                                         rsp_valid;
  logic                                         rsp_write;
  logic           [                  1:0]       rsp_resp;
  logic           [                 31:0]       rsp_rdata;

  logic                                         ns_load;
  ts_t                                          ns_load_value;
  logic           [                 31:0]       ns_inc;

  logic           [     NUM_SESSIONS-1:0]       sess_active;
  logic           [     NUM_SESSIONS-1:0]       sess_installed;
  logic           [     NUM_SESSIONS-1:0]       sess_port;
  logic           [     NUM_SESSIONS-1:0][15:0] sess_mss;
  logic                                         evt_taken;
  sess_t                                        evt_session;
  sess_evt_kind_e                               evt_kind;

  logic           [                  3:0]       stat_block;
  logic           [                  4:0]       stat_index;
  logic                                         stat_hit;
  logic                                         stat_rd_valid;
  logic                                         stat_valid;
  logic           [                 31:0]       stat_data;
  logic           [        HST_COUNT-1:0]       host_stat;
  logic           [                  7:0]       irq_events;

  logic                                         rx_rec_sent;
  logic                                         rx_drop_sent;
  logic                                         rx_drop_abort;
  logic           [$clog2(NUM_RAW+1)-1:0]       raw_drop_count;
  logic           [                  7:0]       raw_drop_pending_r;
  logic           [          NUM_RAW-1:0]       raw_drop;
  logic                                         tx_rec_ok;
  logic                                         tx_bad_type;
  logic                                         tx_bad_length;
  logic                                         tx_bad_keep;
  logic                                         tx_bad_session;
  logic                                         pay_refused;
  logic                                         frame_aborted;

  gsk_host_if_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .o_axil_bresp  (o_axil_bresp),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .i_axil_araddr (i_axil_araddr),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_req_valid   (req_valid),
      .i_req_ready   (req_ready),
      .o_req_write   (req_write),
      .o_req_addr    (req_addr),
      .o_req_wdata   (req_wdata),
      .o_req_strb    (req_strb),
      .i_rsp_valid   (rsp_valid),
      .i_rsp_write   (rsp_write),
      .i_rsp_resp    (rsp_resp),
      .i_rsp_rdata   (rsp_rdata)
  );

  gsk_host_if_regs u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req_write      (req_write),
      .i_req_addr       (req_addr),
      .i_req_wdata      (req_wdata),
      .i_req_strb       (req_strb),
      .o_rsp_valid      (rsp_valid),
      .o_rsp_write      (rsp_write),
      .o_rsp_resp       (rsp_resp),
      .o_rsp_rdata      (rsp_rdata),
      .i_init_done      (i_init_done),
      .i_gen_tag        (i_gen_tag),
      .i_irq_events     (irq_events),
      .o_irq            (o_irq),
      .o_cfg            (o_cfg),
      .o_groups         (o_groups),
      .o_ns_load        (ns_load),
      .o_ns_load_value  (ns_load_value),
      .o_ns_inc         (ns_inc),
      .i_ns_time        (o_ns_time),
      .o_sess_cmd_valid (o_sess_cmd_valid),
      .o_sess_cmd       (o_sess_cmd),
      .i_evt_taken      (evt_taken),
      .i_evt_session    (evt_session),
      .i_evt_kind       (evt_kind),
      .o_sess_active    (sess_active),
      .o_sess_installed (sess_installed),
      .o_sess_port      (sess_port),
      .o_sess_mss       (sess_mss),
      .o_tpl_cfg_valid  (o_tpl_cfg_valid),
      .o_tpl_cfg_req    (o_tpl_cfg_req),
      .i_tpl_cfg_done   (i_tpl_cfg_done),
      .i_tpl_cfg_rsp    (i_tpl_cfg_rsp),
      .o_risk_cfg_valid (o_risk_cfg_valid),
      .o_risk_cfg_req   (o_risk_cfg_req),
      .i_risk_cfg_done  (i_risk_cfg_done),
      .i_risk_cfg_rsp   (i_risk_cfg_rsp),
      .o_sess_rd_valid  (o_sess_rd_valid),
      .o_sess_rd_session(o_sess_rd_session),
      .i_sess_rd_state  (i_sess_rd_state),
      .i_rcv_nxt        (i_rcv_nxt),
      .o_stat_block     (stat_block),
      .o_stat_index     (stat_index),
      .i_stat_hit       (stat_hit),
      .o_stat_rd_valid  (stat_rd_valid),
      .i_stat_valid     (stat_valid),
      .i_stat_data      (stat_data)
  );

  gsk_host_if_time u_time (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ns_inc    (ns_inc),
      .i_load      (ns_load),
      .i_load_value(ns_load_value),
      .o_cycle     (o_cycle),
      .o_ns_time   (o_ns_time)
  );

  gsk_host_if_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_sent_rpt_en    (o_cfg.sent_rpt_en),
      .i_compact_rpt    (o_cfg.compact_rpt),
      .i_sess_installed (sess_installed),
      .i_sess_port      (sess_port),
      .o_hrx_tvalid     (o_hrx_tvalid),
      .i_hrx_tready     (i_hrx_tready),
      .o_hrx_tdata      (o_hrx_tdata),
      .o_hrx_tkeep      (o_hrx_tkeep),
      .o_hrx_tlast      (o_hrx_tlast),
      .i_feed_raw_valid (i_feed_raw_valid),
      .i_feed_raw       (i_feed_raw),
      .i_port_raw_valid (i_port_raw_valid),
      .i_port_raw       (i_port_raw),
      .o_pay_space      (o_pay_space),
      .i_pay_valid      (i_pay_valid),
      .o_pay_ready      (o_pay_ready),
      .i_pay            (i_pay),
      .i_pay_first      (i_pay_first),
      .i_pay_desc       (i_pay_desc),
      .i_trig_rpt_valid (i_trig_rpt_valid),
      .o_trig_rpt_ready (o_trig_rpt_ready),
      .i_trig_rpt       (i_trig_rpt),
      .i_sent_rpt_valid (i_sent_rpt_valid),
      .i_sent_rpt       (i_sent_rpt),
      .i_abort_rpt_valid(i_abort_rpt_valid),
      .i_abort_rpt      (i_abort_rpt),
      .i_sess_evt_valid (i_sess_evt_valid),
      .o_sess_evt_ready (o_sess_evt_ready),
      .i_sess_evt       (i_sess_evt),
      .i_hoff_valid     (i_hoff_valid),
      .o_hoff_ready     (o_hoff_ready),
      .i_hoff           (i_hoff),
      .o_hoff_idle      (o_hoff_idle),
      .o_evt_taken      (evt_taken),
      .o_evt_session    (evt_session),
      .o_evt_kind       (evt_kind),
      .o_rec_sent       (rx_rec_sent),
      .o_drop_sent      (rx_drop_sent),
      .o_drop_abort     (rx_drop_abort),
      .o_drop_raw       (raw_drop)
  );

  gsk_host_if_tx u_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_htx_tvalid     (i_htx_tvalid),
      .o_htx_tready     (o_htx_tready),
      .i_htx_tdata      (i_htx_tdata),
      .i_htx_tkeep      (i_htx_tkeep),
      .i_htx_tlast      (i_htx_tlast),
      .i_sess_active    (sess_active),
      .i_sess_port      (sess_port),
      .i_sess_mss       (sess_mss),
      .o_hseg_valid     (o_hseg_valid),
      .i_hseg_ready     (i_hseg_ready),
      .o_hseg           (o_hseg),
      .i_hseg_free_valid(i_hseg_free_valid),
      .i_hseg_free      (i_hseg_free),
      .i_hseg_rd_valid  (i_hseg_rd_valid),
      .i_hseg_rd_slot   (i_hseg_rd_slot),
      .i_hseg_rd_addr   (i_hseg_rd_addr),
      .o_hseg_rd_data   (o_hseg_rd_data),
      .o_raw_tx_valid   (o_raw_tx_valid),
      .o_raw_tx_len     (o_raw_tx_len),
      .i_grant_valid    (i_grant_valid),
      .i_grant          (i_grant),
      .o_raw_pay_valid  (o_raw_pay_valid),
      .i_raw_pay_ready  (i_raw_pay_ready),
      .o_raw_pay        (o_raw_pay),
      .o_rec_ok         (tx_rec_ok),
      .o_bad_type       (tx_bad_type),
      .o_bad_length     (tx_bad_length),
      .o_bad_keep       (tx_bad_keep),
      .o_bad_session    (tx_bad_session)
  );

  // Raw drops of several sources can land in one cycle, and a counter takes
  // one pulse a cycle, so they are queued here and paid out one at a time.
  always_comb begin
    raw_drop_count = '0;
    for (int r = 0; r < NUM_RAW; r++) begin
      raw_drop_count = raw_drop_count + ($clog2(NUM_RAW + 1))'(raw_drop[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_drop_pending_r <= '0;
    end else begin
      raw_drop_pending_r <= raw_drop_pending_r + 8'(raw_drop_count) - 8'(raw_drop_pending_r != '0);
    end
  end

  // host stream counters
  always_comb begin
    host_stat = '0;
    host_stat[HST_RX_RECORDS] = rx_rec_sent;
    host_stat[HST_RX_DROP_SENT] = rx_drop_sent;
    host_stat[HST_RX_DROP_ABORT] = rx_drop_abort;
    host_stat[HST_RX_DROP_RAW] = raw_drop_pending_r != '0;
    host_stat[HST_TX_RECORDS] = tx_rec_ok;
    host_stat[HST_TX_BAD_TYPE] = tx_bad_type;
    host_stat[HST_TX_BAD_LENGTH] = tx_bad_length;
    host_stat[HST_TX_BAD_KEEP] = tx_bad_keep;
    host_stat[HST_TX_BAD_SESSION] = tx_bad_session;
  end

  gsk_host_if_stats u_stats (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_feed_stat       (i_feed_stat),
      .i_dedup_stat      (i_dedup_stat),
      .i_exact_stat      (i_exact_stat),
      .i_sched_stat      (i_sched_stat),
      .i_build_stat      (i_build_stat),
      .i_tcp_tx_stat     (i_tcp_tx_stat),
      .i_retx_stat       (i_retx_stat),
      .i_tcp_rx_stat     (i_tcp_rx_stat),
      .i_mac_stat        (i_mac_stat),
      .i_mac_bytes       (i_mac_bytes),
      .i_host_stat       (host_stat),
      .i_risk_stat       (i_risk_stat),
      .i_risk_stat_reject(i_risk_stat_reject),
      .i_rd_block        (stat_block),
      .i_rd_index        (stat_index),
      .o_rd_hit          (stat_hit),
      .i_rd_valid        (stat_rd_valid),
      .o_rd_data_valid   (stat_valid),
      .o_rd_data         (stat_data)
  );

  // interrupt sources outside the register file
  always_comb begin
    pay_refused   = 1'b0;
    frame_aborted = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pay_refused   = pay_refused || i_tcp_rx_stat[p][RST_NO_ROOM];
      frame_aborted = frame_aborted || (i_tx_done_valid[p] && i_tx_done[p].aborted);
    end
    irq_events = '0;
    irq_events[IRQ_HRX_DROP] = rx_drop_sent || rx_drop_abort || (|raw_drop) || pay_refused ||
        i_dedup_stat[DST_OVL_DROP];
    irq_events[IRQ_HTX_BAD] = tx_bad_type || tx_bad_length || tx_bad_keep || tx_bad_session;
    irq_events[IRQ_OVERLOAD] = i_dedup_stat[DST_OVERLOAD];
    irq_events[IRQ_EXACT_OVERFLOW] = i_exact_stat[XST_INSERT_FULL];
    irq_events[IRQ_ABORT] = frame_aborted;
  end

`ifndef SYNTHESIS
  raw_drop_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) raw_drop_pending_r != '1);
`endif

endmodule

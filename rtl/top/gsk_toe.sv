module gsk_toe
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // feed receive, index 0 is feed A
    input logic [NUM_FEEDS-1:0][XGMII_DW-1:0] i_feed_rxd,
    input logic [NUM_FEEDS-1:0][XGMII_CW-1:0] i_feed_rxc,

    // order ports
    input  logic [NUM_PORTS-1:0][XGMII_DW-1:0] i_port_rxd,
    input  logic [NUM_PORTS-1:0][XGMII_CW-1:0] i_port_rxc,
    output logic [NUM_PORTS-1:0][XGMII_DW-1:0] o_port_txd,
    output logic [NUM_PORTS-1:0][XGMII_CW-1:0] o_port_txc,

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

    // host receive stream, block to host
    output logic        o_hrx_tvalid,
    input  logic        i_hrx_tready,
    output logic [31:0] o_hrx_tdata,
    output logic [ 3:0] o_hrx_tkeep,
    output logic        o_hrx_tlast,

    // host transmit stream, host to block
    input  logic        i_htx_tvalid,
    output logic        o_htx_tready,
    input  logic [31:0] i_htx_tdata,
    input  logic [ 3:0] i_htx_tkeep,
    input  logic        i_htx_tlast,

    output logic o_irq
);

  // configuration
  cfg_t                                                cfg;
  group_t         [   NUM_GROUPS-1:0]                  groups;
  cyc_t                                                cycle;
  ts_t                                                 ns_time;
  logic                                                sess_cmd_valid;
  sess_cmd_t                                           sess_cmd;
  logic                                                init_done;
  logic                                                dedup_init_done;
  logic                                                exact_init_done;
  logic                                                retx_init_done;

  // feed events
  trig_id_t       [    NUM_FEEDS-1:0]                  hdr_id;
  logic           [    NUM_FEEDS-1:0]                  hdr_valid;
  trig_hdr_t      [    NUM_FEEDS-1:0]                  hdr;
  logic           [    NUM_FEEDS-1:0]                  fld_valid;
  patches_t       [    NUM_FEEDS-1:0]                  fld;
  logic           [    NUM_FEEDS-1:0]                  vrd_valid;
  verdict_t       [    NUM_FEEDS-1:0]                  vrd;
  logic           [    NUM_FEEDS-1:0]                  feed_raw_valid;
  raw_beat_t      [    NUM_FEEDS-1:0]                  feed_raw;

  // dedup and exact table
  logic                                                enq_valid;
  enq_t                                                enq;
  ent_status_t    [  NUM_ENTRIES-1:0]                  ent_status;
  entry_t                                              arrival_entry;
  cyc_t                                                arrival;
  logic                                                done_valid;
  logic                                                frame_done_ready;
  logic                                                action_done_ready;
  done_t                                               done;
  logic           [  NUM_ENTRIES-1:0]                  commit_wait;
  logic                                                fld_rd_valid;
  entry_t                                              fld_rd_entry;
  logic                                                fld_rd_copy;
  patches_t                                            fld_rd_data;
  logic                                                xlkp_valid;
  logic                                                xlkp_ready;
  exact_req_t                                          xlkp;
  logic                                                xlkp_rsp_valid;
  exact_rsp_t                                          xlkp_rsp;
  logic                                                xins_valid;
  logic                                                xins_ready;
  exact_req_t                                          xins;
  logic                                                xins_rsp_valid;
  exact_ins_rsp_t                                      xins_rsp;
  logic                                                xscrub_valid;
  logic                                                xscrub_ready;
  gen_tag_t                                            xscrub_tag;
  logic                                                xscrub_busy;
  gen_tag_t                                            gen_tag;
  logic                                                trig_rpt_valid;
  logic                                                trig_rpt_ready;
  trig_rpt_t                                           trig_rpt;
  logic                                                sent_rpt_valid;
  trig_rpt_t                                           sent_rpt;
  logic                                                abort_rpt_valid;
  abort_rpt_t                                          abort_rpt;

  // scheduler and templates
  tpl_info_t      [NUM_TEMPLATES-1:0]                  tpl_info;
  logic           [NUM_TEMPLATES-1:0]                  tpl_held;
  logic                                                tpl_cfg_valid;
  cfg_req_t                                            tpl_cfg_req;
  logic                                                tpl_cfg_done;
  cfg_rsp_t                                            tpl_cfg_rsp;
  logic                                                hseg_valid;
  logic                                                hseg_ready;
  hseg_t                                               hseg;
  logic                                                hseg_free_valid;
  hseg_free_t                                          hseg_free;
  logic           [    NUM_PORTS-1:0]                  hseg_rd_valid;
  logic           [    NUM_PORTS-1:0][HSEG_SLOT_W-1:0] hseg_rd_slot;
  logic           [    NUM_PORTS-1:0][HSEG_WORD_W-1:0] hseg_rd_addr;
  logic           [    NUM_PORTS-1:0][           31:0] hseg_rd_data;

  // tcp state
  logic                                                wnd_upd_valid;
  wnd_upd_t                                            wnd_upd;
  logic                                                dupack_valid;
  sess_t                                               dupack;
  logic                                                ack_evt_valid;
  logic                                                ack_evt_ready;
  ack_evt_t                                            ack_evt;
  logic                                                ack_force_valid;
  sess_t                                               ack_force;
  seq_t           [ NUM_SESSIONS-1:0]                  rcv_nxt;
  logic           [ NUM_SESSIONS-1:0][           15:0] rcv_wnd;
  logic                                                sess_close_valid;
  sess_t                                               sess_close;
  logic                                                sess_rd_valid;
  sess_t                                               sess_rd_session;
  sess_state_t                                         sess_rd_state;
  block_cnt_t     [    NUM_PORTS-1:0]                  free_blocks;
  block_cnt_t     [ NUM_SESSIONS-1:0]                  sess_blocks;
  logic           [ NUM_SESSIONS-1:0]                  wnd_blocked;
  logic           [ NUM_SESSIONS-1:0]                  unoffered;
  logic                                                probe_valid;
  sess_t                                               probe;
  logic                                                halt_valid;
  sess_t                                               halt;
  logic                                                release_valid;
  sess_t                                               release_session;

  // host receive sources
  logic           [    NUM_PORTS-1:0]                  port_raw_valid;
  raw_beat_t      [    NUM_PORTS-1:0]                  port_raw;
  logic           [             15:0]                  pay_space;
  logic                                                pay_valid;
  logic                                                pay_ready;
  beat_t                                               pay;
  logic                                                pay_first;
  pay_desc_t                                           pay_desc;

  // per port transmit
  logic           [    NUM_PORTS-1:0]                  tx_req_valid;
  tx_req_t        [    NUM_PORTS-1:0]                  tx_req;
  logic           [    NUM_PORTS-1:0]                  rtx_req_valid;
  rtx_req_t       [    NUM_PORTS-1:0]                  rtx_req;
  logic           [    NUM_PORTS-1:0]                  ack_req_valid;
  logic           [    NUM_PORTS-1:0]                  raw_tx_valid;
  seg_len_t       [    NUM_PORTS-1:0]                  raw_tx_len;
  logic           [    NUM_PORTS-1:0]                  grant_valid;
  grant_t         [    NUM_PORTS-1:0]                  grant;
  logic           [    NUM_PORTS-1:0]                  psum_valid;
  csum_t          [    NUM_PORTS-1:0]                  psum;
  logic           [    NUM_PORTS-1:0]                  hdr_tx_valid;
  logic           [    NUM_PORTS-1:0]                  tx_void;
  logic                                                rx_halt_valid;
  logic           [    NUM_PORTS-1:0]                  hdr_tx_ready;
  beat_t          [    NUM_PORTS-1:0]                  hdr_tx;
  logic           [    NUM_PORTS-1:0]                  new_pay_valid;
  logic           [    NUM_PORTS-1:0]                  new_pay_ready;
  beat_t          [    NUM_PORTS-1:0]                  new_pay;
  logic           [    NUM_PORTS-1:0]                  rtx_pay_valid;
  logic           [    NUM_PORTS-1:0]                  rtx_pay_ready;
  beat_t          [    NUM_PORTS-1:0]                  rtx_pay;
  logic           [    NUM_PORTS-1:0]                  raw_pay_valid;
  logic           [    NUM_PORTS-1:0]                  raw_pay_ready;
  beat_t          [    NUM_PORTS-1:0]                  raw_pay;
  wire_vrd_t      [    NUM_PORTS-1:0]                  wire_vrd;
  logic           [    NUM_PORTS-1:0]                  tx_start;
  logic           [    NUM_PORTS-1:0]                  tx_commit;
  logic           [    NUM_PORTS-1:0]                  tx_done_valid;
  tx_done_t       [    NUM_PORTS-1:0]                  tx_done;

  // statistics
  logic           [    NUM_FEEDS-1:0][  FST_COUNT-1:0] feed_stat;
  logic           [    DST_COUNT-1:0]                  dedup_stat;
  logic           [    XST_COUNT-1:0]                  exact_stat;
  logic           [    SST_COUNT-1:0]                  sched_stat;
  logic           [    OST_COUNT-1:0]                  build_stat;
  logic           [    CST_COUNT-1:0]                  tcp_tx_stat;
  logic           [    BST_COUNT-1:0]                  retx_stat;
  logic           [    NUM_PORTS-1:0][  RST_COUNT-1:0] tcp_rx_stat;
  logic           [    NUM_PORTS-1:0][  TST_COUNT-1:0] mac_stat;
  logic           [    NUM_PORTS-1:0][            2:0] mac_stat_bytes;

  // risk check
  logic           [    NUM_PORTS-1:0]                  risk_chk_valid;
  risk_req_t      [    NUM_PORTS-1:0]                  risk_chk;
  logic           [    NUM_PORTS-1:0]                  risk_vrd_valid;
  risk_vrd_t      [    NUM_PORTS-1:0]                  risk_vrd;
  logic           [    NUM_PORTS-1:0]                  risk_shrink_valid;
  logic           [    NUM_PORTS-1:0]                  risk_shrink_ready;
  risk_shrink_t   [    NUM_PORTS-1:0]                  risk_shrink;
  logic           [    NUM_PORTS-1:0]                  risk_fld_rd_valid;
  entry_t         [    NUM_PORTS-1:0]                  risk_fld_rd_entry;
  logic           [    NUM_PORTS-1:0]                  risk_fld_rd_copy;
  patches_t       [    NUM_PORTS-1:0]                  risk_fld_rd_data;
  slot_widths_t   [NUM_TEMPLATES-1:0]                  tpl_width;
  logic                                                risk_cfg_valid;
  cfg_req_t                                            risk_cfg_req;
  logic                                                risk_cfg_done;
  cfg_rsp_t                                            risk_cfg_rsp;
  logic           [    NUM_PORTS-1:0][  PST_COUNT-1:0] risk_stat;
  logic           [ NUM_SESSIONS-1:0]                  risk_stat_reject;

  assign init_done = dedup_init_done & exact_init_done & retx_init_done;

  // session events and the handoff of unacknowledged data
  logic       [NUM_SEV_SOURCES-1:0] sess_evt_valid;
  logic       [NUM_SEV_SOURCES-1:0] sess_evt_ready;
  sess_evt_t  [NUM_SEV_SOURCES-1:0] sess_evt;
  logic                             tcp_tx_evt_valid;
  sess_evt_t                        tcp_tx_evt;
  logic                             tcp_tx_evt_ready;
  logic                             hoff_valid;
  logic                             hoff_ready;
  hoff_beat_t                       hoff;
  logic                             hoff_idle;

  assign sess_evt_valid[SEV_SRC_TCP_TX] = tcp_tx_evt_valid;
  assign sess_evt[SEV_SRC_TCP_TX] = tcp_tx_evt;
  assign tcp_tx_evt_ready = sess_evt_ready[SEV_SRC_TCP_TX];

  // RST and SYN halt a session in the cycle the host interface takes their event
  assign rx_halt_valid = sess_evt_valid[0] && sess_evt_ready[0]
      && (sess_evt[0].kind == SEV_RST || sess_evt[0].kind == SEV_SYN);

  // triggers are off while ctrl enable is clear, so no group matches
  group_t [NUM_GROUPS-1:0] feed_groups;

  always_comb begin
    feed_groups = groups;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!cfg.enable) begin
        feed_groups[g].feed_en = '0;
      end
    end
  end

  // feed receive
  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    gsk_feed_rx #(
        .FEED(f)
    ) u_feed_rx (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_rxd      (i_feed_rxd[f]),
        .i_rxc      (i_feed_rxc[f]),
        .i_init_done(init_done),
        .i_vlan     (cfg.feed_vlan[f]),
        .i_raw_fwd  (cfg.raw_fwd_feed[f]),
        .i_groups   (feed_groups),
        .i_cycle    (cycle),
        .i_ns_time  (ns_time),
        .o_hdr_id   (hdr_id[f]),
        .o_hdr_valid(hdr_valid[f]),
        .o_hdr      (hdr[f]),
        .o_fld_valid(fld_valid[f]),
        .o_fld      (fld[f]),
        .o_vrd_valid(vrd_valid[f]),
        .o_vrd      (vrd[f]),
        .o_raw_valid(feed_raw_valid[f]),
        .o_raw      (feed_raw[f]),
        .o_stat     (feed_stat[f])
    );
  end

  // dedup front
  gsk_dedup u_dedup (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_hdr_id           (hdr_id),
      .i_hdr_valid        (hdr_valid),
      .i_hdr              (hdr),
      .i_fld_valid        (fld_valid),
      .i_fld              (fld),
      .i_vrd_valid        (vrd_valid),
      .i_vrd              (vrd),
      .i_gen_period       (cfg.gen_period),
      .i_ns_time          (ns_time),
      .o_enq_valid        (enq_valid),
      .o_enq              (enq),
      .o_ent_status       (ent_status),
      .i_done_valid       (done_valid),
      .o_frame_done_ready (frame_done_ready),
      .o_action_done_ready(action_done_ready),
      .i_done             (done),
      .i_commit_wait      (commit_wait),
      .i_fld_rd_valid     (fld_rd_valid),
      .i_fld_rd_entry     (fld_rd_entry),
      .i_fld_rd_copy      (fld_rd_copy),
      .o_fld_rd_data      (fld_rd_data),
      .i_risk_fld_rd_valid(risk_fld_rd_valid),
      .i_risk_fld_rd_entry(risk_fld_rd_entry),
      .i_risk_fld_rd_copy (risk_fld_rd_copy),
      .o_risk_fld_rd_data (risk_fld_rd_data),
      .i_arrival_entry    (arrival_entry),
      .o_arrival          (arrival),
      .o_xlkp_valid       (xlkp_valid),
      .i_xlkp_ready       (xlkp_ready),
      .o_xlkp             (xlkp),
      .i_xlkp_rsp_valid   (xlkp_rsp_valid),
      .i_xlkp_rsp         (xlkp_rsp),
      .o_xins_valid       (xins_valid),
      .i_xins_ready       (xins_ready),
      .o_xins             (xins),
      .i_xins_rsp_valid   (xins_rsp_valid),
      .i_xins_rsp         (xins_rsp),
      .o_xscrub_valid     (xscrub_valid),
      .i_xscrub_ready     (xscrub_ready),
      .o_xscrub_tag       (xscrub_tag),
      .i_xscrub_busy      (xscrub_busy),
      .i_xinit_done       (exact_init_done),
      .o_trig_rpt_valid   (trig_rpt_valid),
      .i_trig_rpt_ready   (trig_rpt_ready),
      .o_trig_rpt         (trig_rpt),
      .o_sent_rpt_valid   (sent_rpt_valid),
      .o_sent_rpt         (sent_rpt),
      .o_abort_rpt_valid  (abort_rpt_valid),
      .o_abort_rpt        (abort_rpt),
      .o_init_done        (dedup_init_done),
      .o_gen_tag          (gen_tag),
      .o_stat             (dedup_stat)
  );

  // exact id table
  gsk_exact_table u_exact (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lkp_valid    (xlkp_valid),
      .o_lkp_ready    (xlkp_ready),
      .i_lkp          (xlkp),
      .o_lkp_rsp_valid(xlkp_rsp_valid),
      .o_lkp_rsp      (xlkp_rsp),
      .i_ins_valid    (xins_valid),
      .o_ins_ready    (xins_ready),
      .i_ins          (xins),
      .o_ins_rsp_valid(xins_rsp_valid),
      .o_ins_rsp      (xins_rsp),
      .i_scrub_valid  (xscrub_valid),
      .o_scrub_ready  (xscrub_ready),
      .i_scrub_tag    (xscrub_tag),
      .o_scrub_busy   (xscrub_busy),
      .o_init_done    (exact_init_done),
      .o_stat         (exact_stat)
  );

  // trigger scheduler
  gsk_trigger_sched u_sched (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_spec_en          (cfg.spec_en),
      .i_risk_en          (cfg.risk_en),
      .i_port_entry_cap   (cfg.port_entry_cap),
      .i_entry_reserve    (cfg.entry_reserve),
      .i_cycle            (cycle),
      .i_ns_time          (ns_time),
      .i_sess_cmd_valid   (sess_cmd_valid),
      .i_sess_cmd         (sess_cmd),
      .i_enq_valid        (enq_valid),
      .i_enq              (enq),
      .i_ent_status       (ent_status),
      .o_arrival_entry    (arrival_entry),
      .i_arrival          (arrival),
      .o_done_valid       (done_valid),
      .i_frame_done_ready (frame_done_ready),
      .i_action_done_ready(action_done_ready),
      .o_done             (done),
      .o_commit_wait      (commit_wait),
      .i_tpl_info         (tpl_info),
      .i_wnd_upd_valid    (wnd_upd_valid),
      .i_wnd_upd          (wnd_upd),
      .i_sess_close_valid (sess_close_valid),
      .i_sess_close       (sess_close),
      .i_halt_valid       (halt_valid),
      .i_halt             (halt),
      .i_release_valid    (release_valid),
      .i_release          (release_session),
      .o_wnd_blocked      (wnd_blocked),
      .o_unoffered        (unoffered),
      .o_tpl_held         (tpl_held),
      .i_free_blocks      (free_blocks),
      .i_sess_blocks      (sess_blocks),
      .i_hseg_valid       (hseg_valid),
      .o_hseg_ready       (hseg_ready),
      .i_hseg             (hseg),
      .o_hseg_free_valid  (hseg_free_valid),
      .o_hseg_free        (hseg_free),
      .o_tx_req_valid     (tx_req_valid),
      .o_tx_req           (tx_req),
      .i_grant_valid      (grant_valid),
      .i_grant            (grant),
      .i_tx_start         (tx_start),
      .i_tx_commit        (tx_commit),
      .i_tx_done_valid    (tx_done_valid),
      .i_tx_done          (tx_done),
      .o_wire_vrd         (wire_vrd),
      .o_risk_chk_valid   (risk_chk_valid),
      .o_risk_chk         (risk_chk),
      .i_risk_vrd_valid   (risk_vrd_valid),
      .i_risk_vrd         (risk_vrd),
      .o_risk_shrink_valid(risk_shrink_valid),
      .o_risk_shrink      (risk_shrink),
      .i_risk_shrink_ready(risk_shrink_ready),
      .o_stat             (sched_stat)
  );

  // pre-trade risk check
  gsk_risk u_risk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chk_valid   (risk_chk_valid),
      .i_chk         (risk_chk),
      .o_vrd_valid   (risk_vrd_valid),
      .o_vrd         (risk_vrd),
      .i_shrink_valid(risk_shrink_valid),
      .o_shrink_ready(risk_shrink_ready),
      .i_shrink      (risk_shrink),
      .i_tpl_width   (tpl_width),
      .o_fld_rd_valid(risk_fld_rd_valid),
      .o_fld_rd_entry(risk_fld_rd_entry),
      .o_fld_rd_copy (risk_fld_rd_copy),
      .i_fld_rd_data (risk_fld_rd_data),
      .i_cfg_valid   (risk_cfg_valid),
      .i_cfg_req     (risk_cfg_req),
      .o_cfg_done    (risk_cfg_done),
      .o_cfg_rsp     (risk_cfg_rsp),
      .i_kill_all    (cfg.risk_kill),
      .o_stat        (risk_stat),
      .o_stat_reject (risk_stat_reject)
  );

  // order builder
  gsk_order_build u_build (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg_valid    (tpl_cfg_valid),
      .i_cfg_req      (tpl_cfg_req),
      .o_cfg_done     (tpl_cfg_done),
      .o_cfg_rsp      (tpl_cfg_rsp),
      .o_tpl_info     (tpl_info),
      .i_tpl_held     (tpl_held),
      .o_tpl_width    (tpl_width),
      .i_tx_req       (tx_req),
      .i_grant_valid  (grant_valid),
      .i_grant        (grant),
      .o_psum_valid   (psum_valid),
      .o_psum         (psum),
      .o_pay_valid    (new_pay_valid),
      .i_pay_ready    (new_pay_ready),
      .o_pay          (new_pay),
      .o_fld_rd_valid (fld_rd_valid),
      .o_fld_rd_entry (fld_rd_entry),
      .o_fld_rd_copy  (fld_rd_copy),
      .i_fld_rd_data  (fld_rd_data),
      .o_hseg_rd_valid(hseg_rd_valid),
      .o_hseg_rd_slot (hseg_rd_slot),
      .o_hseg_rd_addr (hseg_rd_addr),
      .i_hseg_rd_data (hseg_rd_data),
      .o_stat         (build_stat)
  );

  // tcp transmit
  gsk_tcp_tx u_tcp_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_local_mac      (cfg.local_mac),
      .i_next_hop_mac   (cfg.next_hop_mac),
      .i_local_ip       (cfg.local_ip),
      .i_port_vlan      (cfg.port_vlan),
      .i_ip_ttl         (cfg.ip_ttl),
      .i_sess_cmd_valid (sess_cmd_valid),
      .i_sess_cmd       (sess_cmd),
      .i_probe_valid    (probe_valid),
      .i_probe          (probe),
      .i_halt_valid     (halt_valid),
      .i_halt           (halt),
      .i_release_valid  (release_valid),
      .i_release        (release_session),
      .i_rx_halt_valid  (rx_halt_valid),
      .i_rx_halt        (sess_evt[0].session),
      .i_tx_req_valid   (tx_req_valid),
      .i_tx_req         (tx_req),
      .i_rtx_req        (rtx_req),
      .i_grant_valid    (grant_valid),
      .i_grant          (grant),
      .i_psum_valid     (psum_valid),
      .i_psum           (psum),
      .o_ack_req_valid  (ack_req_valid),
      .o_hdr_valid      (hdr_tx_valid),
      .i_hdr_ready      (hdr_tx_ready),
      .o_hdr            (hdr_tx),
      .o_void           (tx_void),
      .i_tx_done_valid  (tx_done_valid),
      .i_tx_done        (tx_done),
      .i_ack_evt_valid  (ack_evt_valid),
      .o_ack_evt_ready  (ack_evt_ready),
      .i_ack_evt        (ack_evt),
      .i_rcv_nxt        (rcv_nxt),
      .i_rcv_wnd        (rcv_wnd),
      .i_ack_force_valid(ack_force_valid),
      .i_ack_force      (ack_force),
      .o_wnd_upd_valid  (wnd_upd_valid),
      .o_wnd_upd        (wnd_upd),
      .o_dupack_valid   (dupack_valid),
      .o_dupack         (dupack),
      .o_sess_evt_valid (tcp_tx_evt_valid),
      .i_sess_evt_ready (tcp_tx_evt_ready),
      .o_sess_evt       (tcp_tx_evt),
      .i_rd_valid       (sess_rd_valid),
      .i_rd_session     (sess_rd_session),
      .o_rd_state       (sess_rd_state),
      .o_stat           (tcp_tx_stat)
  );


  // retransmit manager
  gsk_retx u_retx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sess_cmd_valid(sess_cmd_valid),
      .i_sess_cmd      (sess_cmd),
      .i_tx_req_valid  (tx_req_valid),
      .i_tx_req        (tx_req),
      .i_grant_valid   (grant_valid),
      .i_grant         (grant),
      .i_psum_valid    (psum_valid),
      .i_psum          (psum),
      .i_pay_valid     (new_pay_valid),
      .i_pay_ready     (new_pay_ready),
      .i_pay           (new_pay),
      .i_tx_done_valid (tx_done_valid),
      .i_tx_done       (tx_done),
      .i_wnd_upd_valid (wnd_upd_valid),
      .i_wnd_upd       (wnd_upd),
      .i_dupack_valid  (dupack_valid),
      .i_dupack        (dupack),
      .i_wnd_blocked   (wnd_blocked),
      .i_unoffered     (unoffered),
      .i_rx_evt_valid  (sess_evt_valid[0] && sess_evt_ready[0]),
      .i_rx_evt        (sess_evt[0]),
      .o_rtx_req_valid (rtx_req_valid),
      .o_rtx_req       (rtx_req),
      .o_rtx_pay_valid (rtx_pay_valid),
      .i_rtx_pay_ready (rtx_pay_ready),
      .o_rtx_pay       (rtx_pay),
      .o_free_blocks   (free_blocks),
      .o_sess_blocks   (sess_blocks),
      .o_sess_evt_valid(sess_evt_valid[1]),
      .i_sess_evt_ready(sess_evt_ready[1]),
      .o_sess_evt      (sess_evt[1]),
      .o_probe_valid   (probe_valid),
      .o_probe         (probe),
      .o_halt_valid    (halt_valid),
      .o_halt          (halt),
      .o_release_valid (release_valid),
      .o_release       (release_session),
      .o_hoff_valid    (hoff_valid),
      .i_hoff_ready    (hoff_ready),
      .o_hoff          (hoff),
      .i_hoff_idle     (hoff_idle),
      .o_init_done     (retx_init_done),
      .o_stat          (retx_stat)
  );

  // tcp receive
  gsk_tcp_rx u_tcp_rx (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rxd             (i_port_rxd),
      .i_rxc             (i_port_rxc),
      .i_init_done       (init_done),
      .i_local_mac       (cfg.local_mac),
      .i_local_ip        (cfg.local_ip),
      .i_port_vlan       (cfg.port_vlan),
      .i_sess_cmd_valid  (sess_cmd_valid),
      .i_sess_cmd        (sess_cmd),
      .i_wnd_upd_valid   (wnd_upd_valid),
      .i_wnd_upd         (wnd_upd),
      .i_halt_valid      (halt_valid),
      .i_halt            (halt),
      .i_release_valid   (release_valid),
      .i_release         (release_session),
      .o_ack_evt_valid   (ack_evt_valid),
      .i_ack_evt_ready   (ack_evt_ready),
      .o_ack_evt         (ack_evt),
      .o_ack_force_valid (ack_force_valid),
      .o_ack_force       (ack_force),
      .o_rcv_nxt         (rcv_nxt),
      .o_rcv_wnd         (rcv_wnd),
      .o_sess_close_valid(sess_close_valid),
      .o_sess_close      (sess_close),
      .i_pay_space       (pay_space),
      .o_pay_valid       (pay_valid),
      .i_pay_ready       (pay_ready),
      .o_pay             (pay),
      .o_pay_first       (pay_first),
      .o_pay_desc        (pay_desc),
      .o_raw_valid       (port_raw_valid),
      .o_raw             (port_raw),
      .o_sess_evt_valid  (sess_evt_valid[0]),
      .i_sess_evt_ready  (sess_evt_ready[0]),
      .o_sess_evt        (sess_evt[0]),
      .o_stat            (tcp_rx_stat)
  );

  // mac transmit
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gsk_mac_tx #(
        .PORT(p)
    ) u_mac_tx (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_quantum      (cfg.quantum[p]),
        .i_vlan_en      (cfg.port_vlan[p].tag_en),
        .i_new_valid    (tx_req_valid[p]),
        .i_new_len      (tx_req[p].len),
        .i_rtx_valid    (rtx_req_valid[p]),
        .i_rtx_len      (rtx_req[p].len),
        .i_ack_valid    (ack_req_valid[p]),
        .i_raw_valid    (raw_tx_valid[p]),
        .i_raw_len      (raw_tx_len[p]),
        .o_grant_valid  (grant_valid[p]),
        .o_grant        (grant[p]),
        .i_hdr_valid    (hdr_tx_valid[p]),
        .o_hdr_ready    (hdr_tx_ready[p]),
        .i_hdr          (hdr_tx[p]),
        .i_new_pay_valid(new_pay_valid[p]),
        .o_new_pay_ready(new_pay_ready[p]),
        .i_new_pay      (new_pay[p]),
        .i_rtx_pay_valid(rtx_pay_valid[p]),
        .o_rtx_pay_ready(rtx_pay_ready[p]),
        .i_rtx_pay      (rtx_pay[p]),
        .i_raw_pay_valid(raw_pay_valid[p]),
        .o_raw_pay_ready(raw_pay_ready[p]),
        .i_raw_pay      (raw_pay[p]),
        .i_wire_vrd     (wire_vrd[p]),
        .i_void         (tx_void[p]),
        .o_tx_start     (tx_start[p]),
        .o_tx_commit    (tx_commit[p]),
        .o_tx_done_valid(tx_done_valid[p]),
        .o_tx_done      (tx_done[p]),
        .o_txd          (o_port_txd[p]),
        .o_txc          (o_port_txc[p]),
        .o_stat         (mac_stat[p]),
        .o_stat_bytes   (mac_stat_bytes[p])
    );
  end

  // host interface
  gsk_host_if u_host_if (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_hrx_tvalid      (o_hrx_tvalid),
      .i_hrx_tready      (i_hrx_tready),
      .o_hrx_tdata       (o_hrx_tdata),
      .o_hrx_tkeep       (o_hrx_tkeep),
      .o_hrx_tlast       (o_hrx_tlast),
      .i_htx_tvalid      (i_htx_tvalid),
      .o_htx_tready      (o_htx_tready),
      .i_htx_tdata       (i_htx_tdata),
      .i_htx_tkeep       (i_htx_tkeep),
      .i_htx_tlast       (i_htx_tlast),
      .o_irq             (o_irq),
      .o_cfg             (cfg),
      .o_groups          (groups),
      .o_cycle           (cycle),
      .o_ns_time         (ns_time),
      .o_sess_cmd_valid  (sess_cmd_valid),
      .o_sess_cmd        (sess_cmd),
      .i_init_done       (init_done),
      .o_tpl_cfg_valid   (tpl_cfg_valid),
      .o_tpl_cfg_req     (tpl_cfg_req),
      .i_tpl_cfg_done    (tpl_cfg_done),
      .i_tpl_cfg_rsp     (tpl_cfg_rsp),
      .o_risk_cfg_valid  (risk_cfg_valid),
      .o_risk_cfg_req    (risk_cfg_req),
      .i_risk_cfg_done   (risk_cfg_done),
      .i_risk_cfg_rsp    (risk_cfg_rsp),
      .o_sess_rd_valid   (sess_rd_valid),
      .o_sess_rd_session (sess_rd_session),
      .i_sess_rd_state   (sess_rd_state),
      .i_rcv_nxt         (rcv_nxt),
      .i_gen_tag         (gen_tag),
      .i_feed_raw_valid  (feed_raw_valid),
      .i_feed_raw        (feed_raw),
      .i_port_raw_valid  (port_raw_valid),
      .i_port_raw        (port_raw),
      .o_pay_space       (pay_space),
      .i_pay_valid       (pay_valid),
      .o_pay_ready       (pay_ready),
      .i_pay             (pay),
      .i_pay_first       (pay_first),
      .i_pay_desc        (pay_desc),
      .i_trig_rpt_valid  (trig_rpt_valid),
      .o_trig_rpt_ready  (trig_rpt_ready),
      .i_trig_rpt        (trig_rpt),
      .i_sent_rpt_valid  (sent_rpt_valid),
      .i_sent_rpt        (sent_rpt),
      .i_abort_rpt_valid (abort_rpt_valid),
      .i_abort_rpt       (abort_rpt),
      .i_sess_evt_valid  (sess_evt_valid),
      .o_sess_evt_ready  (sess_evt_ready),
      .i_sess_evt        (sess_evt),
      .i_hoff_valid      (hoff_valid),
      .o_hoff_ready      (hoff_ready),
      .i_hoff            (hoff),
      .o_hoff_idle       (hoff_idle),
      .o_hseg_valid      (hseg_valid),
      .i_hseg_ready      (hseg_ready),
      .o_hseg            (hseg),
      .i_hseg_free_valid (hseg_free_valid),
      .i_hseg_free       (hseg_free),
      .i_hseg_rd_valid   (hseg_rd_valid),
      .i_hseg_rd_slot    (hseg_rd_slot),
      .i_hseg_rd_addr    (hseg_rd_addr),
      .o_hseg_rd_data    (hseg_rd_data),
      .o_raw_tx_valid    (raw_tx_valid),
      .o_raw_tx_len      (raw_tx_len),
      .i_grant_valid     (grant_valid),
      .i_grant           (grant),
      .o_raw_pay_valid   (raw_pay_valid),
      .i_raw_pay_ready   (raw_pay_ready),
      .o_raw_pay         (raw_pay),
      .i_tx_done_valid   (tx_done_valid),
      .i_tx_done         (tx_done),
      .i_feed_stat       (feed_stat),
      .i_dedup_stat      (dedup_stat),
      .i_exact_stat      (exact_stat),
      .i_sched_stat      (sched_stat),
      .i_build_stat      (build_stat),
      .i_tcp_tx_stat     (tcp_tx_stat),
      .i_retx_stat       (retx_stat),
      .i_tcp_rx_stat     (tcp_rx_stat),
      .i_mac_stat        (mac_stat),
      .i_mac_bytes       (mac_stat_bytes),
      .i_risk_stat       (risk_stat),
      .i_risk_stat_reject(risk_stat_reject)
  );

endmodule

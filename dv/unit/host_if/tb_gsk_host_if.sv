module tb_gsk_host_if;
  import gsk_pkg::*;
  import gsk_risk_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int INIT_CYCLES = 60;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // sessions of the cases, inside the session count of the build
  localparam int LAST_SESSION = NUM_SESSIONS - 1;
  localparam int HIGH_SESSION = NUM_SESSIONS > 32 ? 20 : NUM_SESSIONS - 6;
  localparam int FREE_SESSION = NUM_SESSIONS > 41 ? 40 : NUM_SESSIONS - 2;
  localparam int LIMIT_SESSION = 1;

  // entry cap of the staged sessions, at most the entry count of the build
  localparam int STAGE_ENTRY_CAP = NUM_ENTRIES < 32 ? NUM_ENTRIES : 32;

  // access types of the register map
  typedef enum int {
    ACC_RO,
    ACC_RW
  } access_e;

  typedef struct {
    int              addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_row_t;

  typedef logic [31:0] words_q[$];

  // a record as the host sees it
  typedef struct {
    logic [31:0] header;
    words_q      body;
    logic [3:0]  last_keep;
  } record_t;

  logic                                               clk;
  logic                                               rst_n;
  int                                                 cycle;
  int                                                 checks;
  int                                                 errors;
  int                                                 seed;

  // register slave
  logic                                               awvalid;
  logic                                               awready;
  logic        [        AXIL_AW-1:0]                  awaddr;
  logic                                               wvalid;
  logic                                               wready;
  logic        [               31:0]                  wdata;
  logic        [                3:0]                  wstrb;
  logic                                               bvalid;
  logic                                               bready;
  logic        [                1:0]                  bresp;
  logic                                               arvalid;
  logic                                               arready;
  logic        [        AXIL_AW-1:0]                  araddr;
  logic                                               rvalid;
  logic                                               rready;
  logic        [               31:0]                  rdata;
  logic        [                1:0]                  rresp;

  // streams
  logic                                               hrx_tvalid;
  logic                                               hrx_tready;
  logic        [               31:0]                  hrx_tdata;
  logic        [                3:0]                  hrx_tkeep;
  logic                                               hrx_tlast;
  logic                                               htx_tvalid;
  logic                                               htx_tready;
  logic        [               31:0]                  htx_tdata;
  logic        [                3:0]                  htx_tkeep;
  logic                                               htx_tlast;
  logic                                               irq;

  cfg_t                                               cfg;
  group_t      [     NUM_GROUPS-1:0]                  groups;
  cyc_t                                               cycle_out;
  ts_t                                                ns_time;
  logic                                               sess_cmd_valid;
  sess_cmd_t                                          sess_cmd;
  logic                                               init_done;

  logic                                               tpl_cfg_valid;
  cfg_req_t                                           tpl_cfg_req;
  logic                                               tpl_cfg_done;
  cfg_rsp_t                                           tpl_cfg_rsp;

  logic                                               risk_cfg_valid;
  cfg_req_t                                           risk_cfg_req;
  logic                                               risk_cfg_done;
  cfg_rsp_t                                           risk_cfg_rsp;

  logic                                               sess_rd_valid;
  sess_t                                              sess_rd_session;
  sess_state_t                                        sess_rd_state;
  seq_t        [   NUM_SESSIONS-1:0]                  rcv_nxt;
  gen_tag_t                                           gen_tag;

  logic        [      NUM_FEEDS-1:0]                  feed_raw_valid;
  raw_beat_t   [      NUM_FEEDS-1:0]                  feed_raw;
  logic        [      NUM_PORTS-1:0]                  port_raw_valid;
  raw_beat_t   [      NUM_PORTS-1:0]                  port_raw;
  logic        [               15:0]                  pay_space;
  logic                                               pay_valid;
  logic                                               pay_ready;
  beat_t                                              pay;
  logic                                               pay_first;
  pay_desc_t                                          pay_desc;
  logic                                               trig_rpt_valid;
  logic                                               trig_rpt_ready;
  trig_rpt_t                                          trig_rpt;
  logic                                               sent_rpt_valid;
  trig_rpt_t                                          sent_rpt;
  logic                                               abort_rpt_valid;
  abort_rpt_t                                         abort_rpt;
  logic        [NUM_SEV_SOURCES-1:0]                  sess_evt_valid;
  logic        [NUM_SEV_SOURCES-1:0]                  sess_evt_ready;
  sess_evt_t   [NUM_SEV_SOURCES-1:0]                  sess_evt;
  logic                                               hoff_valid;
  logic                                               hoff_ready;
  hoff_beat_t                                         hoff;

  logic                                               hseg_valid;
  logic                                               hseg_ready;
  hseg_t                                              hseg;
  logic                                               hseg_free_valid;
  hseg_free_t                                         hseg_free;
  logic        [      NUM_PORTS-1:0]                  hseg_rd_valid;
  logic        [      NUM_PORTS-1:0][HSEG_SLOT_W-1:0] hseg_rd_slot;
  logic        [      NUM_PORTS-1:0][HSEG_WORD_W-1:0] hseg_rd_addr;
  logic        [      NUM_PORTS-1:0][           31:0] hseg_rd_data;

  logic        [      NUM_PORTS-1:0]                  raw_tx_valid;
  seg_len_t    [      NUM_PORTS-1:0]                  raw_tx_len;
  logic        [      NUM_PORTS-1:0]                  grant_valid;
  grant_t      [      NUM_PORTS-1:0]                  grant;
  logic        [      NUM_PORTS-1:0]                  raw_pay_valid;
  logic        [      NUM_PORTS-1:0]                  raw_pay_ready;
  beat_t       [      NUM_PORTS-1:0]                  raw_pay;
  logic        [      NUM_PORTS-1:0]                  tx_done_valid;
  tx_done_t    [      NUM_PORTS-1:0]                  tx_done;

  logic        [      NUM_FEEDS-1:0][  FST_COUNT-1:0] feed_stat;
  logic        [      DST_COUNT-1:0]                  dedup_stat;
  logic        [      XST_COUNT-1:0]                  exact_stat;
  logic        [      SST_COUNT-1:0]                  sched_stat;
  logic        [      OST_COUNT-1:0]                  build_stat;
  logic        [      CST_COUNT-1:0]                  tcp_tx_stat;
  logic        [      BST_COUNT-1:0]                  retx_stat;
  logic        [      NUM_PORTS-1:0][  RST_COUNT-1:0] tcp_rx_stat;
  logic        [      NUM_PORTS-1:0][  TST_COUNT-1:0] mac_stat;
  logic        [      NUM_PORTS-1:0][            2:0] mac_bytes;
  logic        [      NUM_PORTS-1:0][  PST_COUNT-1:0] risk_stat;
  logic        [   NUM_SESSIONS-1:0]                  risk_stat_reject;

  gsk_host_if dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_axil_awvalid    (awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (awaddr),
      .i_axil_wvalid     (wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (wdata),
      .i_axil_wstrb      (wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (araddr),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_hrx_tvalid      (hrx_tvalid),
      .i_hrx_tready      (hrx_tready),
      .o_hrx_tdata       (hrx_tdata),
      .o_hrx_tkeep       (hrx_tkeep),
      .o_hrx_tlast       (hrx_tlast),
      .i_htx_tvalid      (htx_tvalid),
      .o_htx_tready      (htx_tready),
      .i_htx_tdata       (htx_tdata),
      .i_htx_tkeep       (htx_tkeep),
      .i_htx_tlast       (htx_tlast),
      .o_irq             (irq),
      .o_cfg             (cfg),
      .o_groups          (groups),
      .o_cycle           (cycle_out),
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
      .i_mac_bytes       (mac_bytes),
      .i_risk_stat       (risk_stat),
      .i_risk_stat_reject(risk_stat_reject)
  );

  // clock, cycle count and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $fatal(1, "FAIL %s at cycle %0d", what, cycle);
    end
  endtask

  function automatic int urand(input int low, input int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // reference tables, written from the register map of the interface spec

  reg_row_t reg_table[$];

  function automatic void build_reg_table();
    int base;
    reg_table.push_back('{'h000, ACC_RO, 32'h4753_4B54, 32'h0});
    reg_table.push_back('{'h004, ACC_RO, 32'h0001_0000, 32'h0});
    reg_table.push_back('{'h008, ACC_RO, {16'h0080, 8'h40, 8'(NUM_SESSIONS)}, 32'h0});
    reg_table.push_back('{'h010, ACC_RW, 32'h0000_0030, 32'h0000_00FF});
    reg_table.push_back('{'h01C, ACC_RW, 32'h0000_00FF, 32'h0000_00FF});
    reg_table.push_back('{'h020, ACC_RW, 32'h0000_0040, 32'h0000_00FF});
    reg_table.push_back('{'h024, ACC_RW, 32'h12A0_5F20, 32'hFFFF_FFFF});
    reg_table.push_back('{'h028, ACC_RW, 32'h0000_0004, 32'h0000_003F});
    reg_table.push_back('{'h100, ACC_RW, 32'h0000_1000, 32'h0000_3FFF});
    reg_table.push_back('{'h110, ACC_RW, 32'h0000_1000, 32'h0000_3FFF});
    for (int p = 0; p < 2; p++) begin
      base = 'h180 + 'h40 * p;
      reg_table.push_back('{base + 'h00, ACC_RW, 32'h0, 32'hFFFF_FFFF});
      reg_table.push_back('{base + 'h04, ACC_RW, 32'h0, 32'h0000_FFFF});
      reg_table.push_back('{base + 'h08, ACC_RW, 32'h0, 32'hFFFF_FFFF});
      reg_table.push_back('{base + 'h0C, ACC_RW, 32'h0, 32'hFFFF_FFFF});
      reg_table.push_back('{base + 'h10, ACC_RW, 32'h0, 32'h0000_FFFF});
      reg_table.push_back('{base + 'h14, ACC_RW, 32'h0, 32'h0000_FFFF});
      reg_table.push_back('{base + 'h18, ACC_RW, 32'h0000_0040, 32'h0000_007F});
      reg_table.push_back('{base + 'h1C, ACC_RW, 32'h0600_0600, 32'h0FFF_0FFF});
      reg_table.push_back('{base + 'h20, ACC_RW, 32'h0600_0600, 32'h0FFF_0FFF});
    end
    reg_table.push_back('{'h2010, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h2014, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h2018, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h201C, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h2020, ACC_RW, 32'h0, 32'h000F_FFFF});
    reg_table.push_back('{'h2024, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h2028, ACC_RW, 32'h0, 32'h000F_FFFF});
    reg_table.push_back('{'h202C, ACC_RW, 32'h0, 32'h0001_FFFF});
    reg_table.push_back('{'h2030, ACC_RW, 32'h0, 32'h0000_FFFF});
    reg_table.push_back('{'h2034, ACC_RW, 32'h0, 32'h00FF_FFFF});
    reg_table.push_back('{'h2038, ACC_RW, 32'h0, 32'hFFFF_FFFF});
    reg_table.push_back('{'h203C, ACC_RW, 32'h0, 32'h0FFF_7F0F});
    for (int g = 0; g < NUM_GROUPS; g += 7) begin
      reg_table.push_back('{'h1000 + 8 * g, ACC_RW, 32'h0, 32'hFFFF_FFFF});
      reg_table.push_back('{'h1004 + 8 * g, ACC_RW, 32'h0, 32'h0003_FFFF});
    end
  endfunction

  // counter blocks: base and number of counters
  localparam int NUM_BLOCKS = 16;
  localparam int HOST_BLOCK = 12;
  localparam int RISK_BLOCK = 13;
  localparam int REJECT_BLOCK = 14;

  // session reject counters, 32 sessions to a block
  localparam int REJECT_LOW_SIZE = NUM_SESSIONS < 32 ? NUM_SESSIONS : 32;
  localparam int REJECT_HIGH_SIZE = NUM_SESSIONS - REJECT_LOW_SIZE;

  int counter_base[NUM_BLOCKS] = '{
      'h400,
      'h480,
      'h500,
      'h580,
      'h600,
      'h680,
      'h700,
      'h780,
      'h800,
      'h880,
      'h900,
      'h980,
      'hA00,
      'hA80,
      'hB00,
      'hB80
  };
  int counter_size[NUM_BLOCKS] = '{
      20,
      20,
      DST_COUNT,
      5,
      SST_COUNT,
      3,
      7,
      4,
      17,
      17,
      8,
      8,
      9,
      8,
      REJECT_LOW_SIZE,
      REJECT_HIGH_SIZE
  };

  // host stream counters
  localparam int HST_RX_RECORDS = 0;
  localparam int HST_RX_DROP_SENT = 1;
  localparam int HST_RX_DROP_ABORT = 2;
  localparam int HST_RX_DROP_RAW = 3;
  localparam int HST_TX_RECORDS = 4;
  localparam int HST_TX_BAD_TYPE = 5;
  localparam int HST_TX_BAD_LENGTH = 6;
  localparam int HST_TX_BAD_KEEP = 7;
  localparam int HST_TX_BAD_SESSION = 8;

  int unmapped[] = '{
      'h00C,
      'h02C,
      'h03C,
      'h040,
      'h104,
      'h11C,
      'h1A4,
      'h1E4,
      'h200,
      'h3FC,
      'h450,
      'h4D0,
      'h540,
      'h594,
      'h630,
      'h68C,
      'h71C,
      'h790,
      'h844,
      'h8C4,
      'h920,
      'h9A0,
      'hA24,
      'hAA0,
      'hAFC,
      'hC00,
      'h0FFC,
      'h1200,
      'h2004,
      'h200C,
      'h2040,
      'h2FFC,
      'h3800,
      'h400C,
      'h402C,
      'h403C,
      'h4058,
      'h43FC,
      'h4800,
      'h8000,
      'h18800,
      'h1FFFC,
      'h20000,
      'h3FFFC
  };

  // ---------------------------------------------------------------------------
  // AXI4-Lite master with random delays

  task automatic axi_write(input int addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    axi_write_delayed(addr, data, strb, urand(0, 3), urand(0, 3), urand(0, 3), resp);
  endtask

  task automatic axi_write_delayed(input int addr, input logic [31:0] data, input logic [3:0] strb,
                                   input int address_delay, input int data_delay,
                                   input int response_delay, output logic [1:0] resp);
    fork
      begin
        repeat (address_delay) @(posedge clk);
        #1 awvalid = 1'b1;
        awaddr = AXIL_AW'(addr);
        do @(posedge clk); while (!awready);
        #1 awvalid = 1'b0;
        awaddr = 'x;
      end
      begin
        repeat (data_delay) @(posedge clk);
        #1 wvalid = 1'b1;
        wdata = data;
        wstrb = strb;
        do @(posedge clk); while (!wready);
        #1 wvalid = 1'b0;
        wdata = 'x;
      end
    join
    repeat (response_delay) @(posedge clk);
    #1 bready = 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    #1 bready = 1'b0;
  endtask

  task automatic axi_read(input int addr, output logic [31:0] data, output logic [1:0] resp);
    int address_delay = urand(0, 3);
    int response_delay = urand(0, 3);
    repeat (address_delay) @(posedge clk);
    #1 arvalid = 1'b1;
    araddr = AXIL_AW'(addr);
    do @(posedge clk); while (!arready);
    #1 arvalid = 1'b0;
    araddr = 'x;
    repeat (response_delay) @(posedge clk);
    #1 rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    #1 rready = 1'b0;
  endtask

  task automatic write_ok(input int addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hf, resp);
    check(resp == OKAY, $sformatf("write 0x%05h answers OKAY", addr));
  endtask

  task automatic read_expect(input int addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp == OKAY && data == expected, $sformatf(
          "%s: read 0x%05h gave %08h/%0d, expected %08h", what, addr, data, resp, expected));
  endtask

  // ---------------------------------------------------------------------------
  // order builder template window model

  logic [31:0] tpl_mem[int];
  bit tpl_enabled[NUM_TEMPLATES];
  int tpl_requests;

  always @(posedge clk) begin
    if (!rst_n) begin
      tpl_cfg_done <= 1'b0;
      foreach (tpl_enabled[t]) tpl_enabled[t] = 0;
    end else begin
      tpl_cfg_done <= 1'b0;
      if (tpl_cfg_valid && !tpl_cfg_done && $urandom % 3 == 0) begin
        automatic
        int
        t = tpl_cfg_req.addr[15] ? int'(tpl_cfg_req.addr[10:4]) : int'(tpl_cfg_req.addr[14:8]);
        automatic bit is_ctrl = tpl_cfg_req.addr[15] && tpl_cfg_req.addr[3:2] == 2'd3;
        tpl_requests++;
        tpl_cfg_done <= 1'b1;
        tpl_cfg_rsp.err <= 1'b0;
        tpl_cfg_rsp.rdata <= '0;
        if (tpl_cfg_req.write) begin
          if (is_ctrl) begin
            tpl_enabled[t] = tpl_cfg_req.wdata[0];
          end else if (tpl_enabled[t]) begin
            tpl_cfg_rsp.err <= 1'b1;
          end else begin
            tpl_mem[int'(tpl_cfg_req.addr)] = tpl_cfg_req.wdata;
          end
        end else if (is_ctrl) begin
          tpl_cfg_rsp.rdata <= {16'h1234, 15'd0, tpl_enabled[t]};
        end else begin
          tpl_cfg_rsp.rdata <= tpl_mem.exists(int'(tpl_cfg_req.addr)) ?
              tpl_mem[int'(tpl_cfg_req.addr)] : 32'h0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // risk unit config responder, done in the cycle after the first cycle of a
  // request, with the unit's own refusals and the exposure readback

  logic [31:0] risk_words[int];
  risk_exposure_t risk_exposure[NUM_SESSIONS];
  logic [31:0] risk_last_cmd;
  logic [31:0] risk_notional_hold;
  cfg_req_t risk_seen[$];
  int risk_done_cycle;

  function automatic bit risk_cmd_refused(input logic [31:0] command);
    risk_cmd_t fields = risk_cmd_t'(command);
    if (fields.op > RCMD_ADJUST) return 1;
    if (fields.op != RCMD_COMMIT_DESC && int'(fields.index) >= NUM_SESSIONS) return 1;
    if (fields.op == RCMD_ADJUST && fields.counter == 2'd3) return 1;
    if (fields.op == RCMD_COMMIT_DESC) begin
      return risk_words.exists(int'(RREG_DESC)) && risk_words[int'(RREG_DESC)][1:0] == 2'd3;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      risk_cfg_done <= 1'b0;
      risk_words.delete();
      risk_last_cmd = '0;
      risk_notional_hold = '0;
    end else begin
      risk_cfg_done <= 1'b0;
      if (risk_cfg_done) risk_done_cycle = cycle;
      if (risk_cfg_valid && !risk_cfg_done) begin
        automatic int offset = int'(risk_cfg_req.addr);
        automatic int session = (offset - int'(RREG_EXPOSURE_BASE)) / RREG_EXPOSURE_STRIDE;
        risk_seen.push_back(risk_cfg_req);
        risk_cfg_done <= 1'b1;
        risk_cfg_rsp.err <= 1'b0;
        risk_cfg_rsp.rdata <= '0;
        if (risk_cfg_req.write) begin
          if (offset == int'(RREG_CMD)) begin
            if (risk_cmd_refused(risk_cfg_req.wdata)) risk_cfg_rsp.err <= 1'b1;
            else risk_last_cmd = risk_cfg_req.wdata;
          end else if (offset >= int'(RREG_EXPOSURE_BASE)) begin
            risk_cfg_rsp.err <= 1'b1;
          end else begin
            risk_words[offset] = risk_cfg_req.wdata;
          end
        end else if (offset == int'(RREG_CMD)) begin
          risk_cfg_rsp.rdata <= risk_last_cmd;
        end else if (offset >= int'(RREG_EXPOSURE_BASE)) begin
          case (offset % RREG_EXPOSURE_STRIDE)
            0: risk_cfg_rsp.rdata <= risk_exposure[session].buy;
            4: risk_cfg_rsp.rdata <= risk_exposure[session].sell;
            8: begin
              risk_cfg_rsp.rdata <= risk_exposure[session].notional[31:0];
              risk_notional_hold = risk_exposure[session].notional[63:32];
            end
            default: risk_cfg_rsp.rdata <= risk_notional_hold;
          endcase
        end else begin
          risk_cfg_rsp.rdata <= risk_words.exists(offset) ? risk_words[offset] : 32'h0;
        end
      end
    end
  end

  // the answer of a forwarded access comes after the cycle of the unit's done
  bit risk_in_service;
  bit response_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      risk_in_service = 0;
      response_seen   = 0;
    end else begin
      if ((bvalid || rvalid) && !response_seen && risk_in_service) begin
        check(cycle > risk_done_cycle, "risk access answered after the unit's done");
        risk_in_service = 0;
      end
      if (risk_cfg_valid) risk_in_service = 1;
      response_seen = bvalid || rvalid;
    end
  end

  // ---------------------------------------------------------------------------
  // tcp transmit readback model, answer in the cycle after the request

  sess_state_t sess_model[NUM_SESSIONS];
  logic [NUM_SESSIONS-1:0] sess_port_model;

  always @(posedge clk) begin
    if (sess_rd_valid) begin
      sess_rd_state <= sess_model[sess_rd_session];
    end
  end

  // session commands seen on the broadcast
  sess_cmd_t cmd_seen[$];

  always @(posedge clk) begin
    if (rst_n && sess_cmd_valid) begin
      cmd_seen.push_back(sess_cmd);
    end
  end

  // ---------------------------------------------------------------------------
  // nanosecond counter reference, checked every cycle

  logic [91:0] ns_model;
  logic [31:0] ns_inc_model;
  bit ns_check_on;

  always @(posedge clk) begin
    if (!rst_n) begin
      ns_model <= '0;
      ns_inc_model <= 32'h3333_3333;
    end else begin
      if (ns_check_on) begin
        check(ns_time == ns_model[91:28], $sformatf(
              "ns counter %0d, expected %0d", ns_time, ns_model[91:28]));
      end
      ns_model <= ns_model + 92'(ns_inc_model);
    end
  end

  // ---------------------------------------------------------------------------
  // host receive monitor: records by source, in order

  record_t rx_seen[$];
  record_t rx_current;
  bit rx_in_record;
  int rx_stall_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_in_record = 0;
    end else begin
      check(!(hrx_tvalid && !init_done), "no host receive record before init");
      if (hrx_tvalid && hrx_tready) begin
        if (!rx_in_record) begin
          rx_current.header = hrx_tdata;
          rx_current.body = {};
          rx_in_record = 1;
        end else begin
          rx_current.body.push_back(hrx_tdata);
        end
        if (hrx_tlast) begin
          rx_current.last_keep = hrx_tkeep;
          rx_seen.push_back(rx_current);
          rx_in_record = 0;
        end else begin
          check(hrx_tkeep == 4'hf, "full keep before the last word");
        end
      end
    end
  end

  always @(posedge clk) begin
    #1 hrx_tready = urand(1, 100) > rx_stall_percent;
  end

  // ---------------------------------------------------------------------------
  // counter pulse driver and its own count

  int stat_expected[NUM_BLOCKS][32];
  bit stat_random_on;
  bit risk_stat_all_on;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stat_expected[b, i]) stat_expected[b][i] = 0;
    end
    #1;
    feed_stat = '0;
    dedup_stat = '0;
    exact_stat = '0;
    sched_stat = '0;
    build_stat = '0;
    tcp_tx_stat = '0;
    retx_stat = '0;
    tcp_rx_stat = '0;
    mac_stat = '0;
    mac_bytes = '0;
    risk_stat = '0;
    risk_stat_reject = '0;
    if (risk_stat_all_on && rst_n) begin
      risk_stat = '1;
      risk_stat_reject = '1;
    end
    if (stat_random_on && rst_n) begin
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < FST_COUNT; i++) feed_stat[f][i] = $urandom % 4 == 0;
      end
      for (int i = 0; i < DST_COUNT; i++) dedup_stat[i] = $urandom % 4 == 0;
      for (int i = 0; i < XST_COUNT; i++) exact_stat[i] = $urandom % 4 == 0;
      for (int i = 0; i < SST_COUNT; i++) sched_stat[i] = $urandom % 4 == 0;
      for (int i = 0; i < OST_COUNT; i++) build_stat[i] = $urandom % 4 == 0;
      for (int i = 0; i < CST_COUNT; i++) tcp_tx_stat[i] = $urandom % 4 == 0;
      for (int i = 0; i < BST_COUNT; i++) retx_stat[i] = $urandom % 4 == 0;
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < RST_COUNT; i++) tcp_rx_stat[p][i] = $urandom % 4 == 0;
        for (int i = 0; i < TST_COUNT; i++) mac_stat[p][i] = $urandom % 4 == 0;
        mac_bytes[p] = 3'($urandom % 5);
        for (int i = 0; i < PST_COUNT; i++) risk_stat[p][i] = $urandom % 3 == 0;
      end
      for (int s = 0; s < NUM_SESSIONS; s++) risk_stat_reject[s] = $urandom % 4 == 0;
      for (int f = 0; f < 2; f++) begin
        for (int i = 0; i < FST_COUNT; i++) stat_expected[f][i] += feed_stat[f][i];
      end
      for (int i = 0; i < DST_COUNT; i++) stat_expected[2][i] += dedup_stat[i];
      for (int i = 0; i < XST_COUNT; i++) stat_expected[3][i] += exact_stat[i];
      for (int i = 0; i < SST_COUNT; i++) stat_expected[4][i] += sched_stat[i];
      for (int i = 0; i < OST_COUNT; i++) stat_expected[5][i] += build_stat[i];
      for (int i = 0; i < CST_COUNT; i++) stat_expected[6][i] += tcp_tx_stat[i];
      for (int i = 0; i < BST_COUNT; i++) stat_expected[7][i] += retx_stat[i];
      for (int p = 0; p < 2; p++) begin
        for (int i = 0; i < RST_COUNT; i++) stat_expected[8+p][i] += tcp_rx_stat[p][i];
        // the byte counter takes the byte count and ignores its pulse
        for (int i = 0; i < TST_COUNT; i++) begin
          stat_expected[10+p][i] += i == TST_BYTES ? int'(mac_bytes[p]) : int'(mac_stat[p][i]);
        end
      end
    end
    // both ports' pulses of a risk counter in one cycle count twice
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int i = 0; i < PST_COUNT; i++) stat_expected[RISK_BLOCK][i] += risk_stat[p][i];
      end
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        stat_expected[REJECT_BLOCK+s/32][s%32] += risk_stat_reject[s];
      end
    end
  end

  // any block with counters but the host streams', whose counters the unit drives itself
  function automatic int random_counter_block();
    int block;
    do begin
      block = urand(0, NUM_BLOCKS - 2);
      block = block >= HOST_BLOCK ? block + 1 : block;
    end while (counter_size[block] == 0);
    return block;
  endfunction

  task automatic read_counter(input int block, input int index, output logic [31:0] value);
    logic [1:0] resp;
    axi_read(counter_base[block] + 4 * index, value, resp);
    check(resp == OKAY, $sformatf("counter %0d.%0d answers OKAY", block, index));
  endtask

  // ---------------------------------------------------------------------------
  // idle values of every driven input

  task automatic drive_idle();
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    htx_tvalid = 0;
    htx_tdata = '0;
    htx_tkeep = '0;
    htx_tlast = 0;
    init_done = 0;
    gen_tag = 2'd1;
    rcv_nxt = '0;
    feed_raw_valid = '0;
    feed_raw = '0;
    port_raw_valid = '0;
    port_raw = '0;
    pay_valid = 0;
    pay = '0;
    pay_first = 0;
    pay_desc = '0;
    trig_rpt_valid = 0;
    trig_rpt = '0;
    sent_rpt_valid = 0;
    sent_rpt = '0;
    abort_rpt_valid = 0;
    abort_rpt = '0;
    sess_evt_valid = '0;
    sess_evt = '0;
    hoff_valid = 0;
    hoff = '0;
    hseg_ready = 0;
    hseg_free_valid = 0;
    hseg_free = '0;
    hseg_rd_valid = '0;
    hseg_rd_slot = '0;
    hseg_rd_addr = '0;
    grant_valid = '0;
    grant = '0;
    raw_pay_ready = '0;
    tx_done_valid = '0;
    tx_done = '0;
  endtask

  // reset, with a read and a write in the first cycle after it
  trig_rpt_t sweep_report;

  task automatic reset_and_first_access();
    #1 rst_n = 1'b0;
    ns_check_on = 0;
    init_done   = 0;
    @(posedge clk);
    repeat (2) begin
      @(posedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid, "slave quiet in reset");
      check(!hrx_tvalid && !htx_tready && !irq, "streams quiet in reset");
      check(!trig_rpt_ready && sess_evt_ready == '0 && !pay_ready && !hoff_ready,
            "record inputs not ready in reset");
    end
    #1 rst_n = 1'b1;
    arvalid = 1'b1;
    araddr  = 'h014;
    awvalid = 1'b1;
    awaddr  = 'h020;
    wvalid  = 1'b1;
    wdata   = 32'h0000_0021;
    wstrb   = 4'hf;
    @(posedge clk);
    check(arready && awready && wready, "addresses taken in cycle 0");
    check(ns_time == '0 && cycle_out == '0, "counters zero in cycle 0");
    check(!hrx_tvalid && !htx_tready, "host streams not ready in cycle 0");
    #1 arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    ns_check_on = 1;
    rready = 1'b1;
    bready = 1'b1;
    begin
      bit read_done = 0;
      bit write_done = 0;
      while (!read_done || !write_done) begin
        @(posedge clk);
        if (rvalid && rready) begin
          check(rresp == OKAY && rdata == 32'h0000_0004, $sformatf(
                "STATUS in cycle 0 reads INIT_DONE zero and GEN_TAG, got %08h", rdata));
          read_done = 1;
          #1 rready = 1'b0;
        end
        if (bvalid && bready) begin
          check(bresp == OKAY, "plain write in cycle 0");
          write_done = 1;
          #1 bready = 1'b0;
        end
      end
    end
    check(cfg.ip_ttl == 8'h21, "plain write in cycle 0 takes effect");
    write_ok('h020, 32'h40);
    read_expect(counter_base[HOST_BLOCK] + 4 * HST_RX_RECORDS, 32'h0, "counter read in the sweep");

    // a record offered during the sweep waits for INIT_DONE
    sweep_report = random_report(0);
    send_report(sweep_report);
    repeat (10) @(posedge clk);
    check(!hrx_tvalid, "no record on the host stream before INIT_DONE");
  endtask

  task automatic finish_init();
    logic [1:0] resp;
    axi_write('h2000, 32'h0, 4'hf, resp);
    check(resp == SLVERR, "command before INIT_DONE answers SLVERR");
    axi_write('h1800C, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "template command before INIT_DONE answers SLVERR");
    check(!htx_tready, "host transmit not ready before INIT_DONE");
    while (int'(cycle_out) < INIT_CYCLES) @(posedge clk);
    check(!hrx_tvalid, "no record on the host stream before INIT_DONE");
    #1 init_done = 1'b1;
    wait_rx_records(1);
    check(same_record(rx_seen[0], full_report(sweep_report)),
          "record of the sweep after INIT_DONE");
    rx_seen.delete();
    repeat (5) @(posedge clk);
    read_expect('h014, 32'h0000_0005, "STATUS after init");
    read_expect('h018, 32'h0000_0001, "IRQ_STATUS.INIT_DONE after init");
    write_ok('h018, 32'h1);
    read_expect('h018, 32'h0, "IRQ_STATUS cleared");
  endtask

  // ---------------------------------------------------------------------------
  // register map

  // a write that leaves a DWRR quantum at zero is refused
  function automatic bit quantum_refused(input int addr, input logic [31:0] value);
    bit quantum;
    quantum = 1'b0;
    for (int p = 0; p < 2; p++) begin
      quantum |= addr == 'h19C + 'h40 * p || addr == 'h1A0 + 'h40 * p;
    end
    return quantum && (value[11:0] == '0 || value[27:16] == '0);
  endfunction

  task automatic test_register_map();
    logic [31:0] data;
    logic [31:0] value;
    logic [ 1:0] resp;
    foreach (reg_table[i]) begin
      read_expect(reg_table[i].addr, reg_table[i].reset, "reset value");
    end
    foreach (reg_table[i]) begin
      value = $urandom;
      axi_write(reg_table[i].addr, value, 4'hf, resp);
      if (reg_table[i].access == ACC_RO) begin
        check(resp == SLVERR, $sformatf("RO 0x%03h write answers SLVERR", reg_table[i].addr));
        read_expect(reg_table[i].addr, reg_table[i].reset, "RO unchanged");
      end else if (quantum_refused(reg_table[i].addr, value & reg_table[i].mask)) begin
        check(resp == SLVERR, $sformatf("quantum 0x%05h of zero answers SLVERR", reg_table[i].addr
              ));
        read_expect(reg_table[i].addr, reg_table[i].reset, "refused quantum unchanged");
      end else begin
        check(resp == OKAY, $sformatf("RW 0x%05h write", reg_table[i].addr));
        read_expect(reg_table[i].addr, value & reg_table[i].mask, "RW readback");
        // byte strobes
        axi_write(reg_table[i].addr, ~value, 4'b0101, resp);
        data = ((value & 32'hFF00_FF00) | (~value & 32'h00FF_00FF)) & reg_table[i].mask;
        if (quantum_refused(reg_table[i].addr, data)) begin
          check(resp == SLVERR, "quantum of zero by strobes answers SLVERR");
          data = value & reg_table[i].mask;
        end
        read_expect(reg_table[i].addr, data, "RW with strobes");
        write_ok(reg_table[i].addr, reg_table[i].reset);
      end
    end
    // address bits 1:0 are ignored
    write_ok('h022, 32'h55);
    read_expect('h023, 32'h55, "low address bits ignored");
    write_ok('h020, 32'h40);
    foreach (unmapped[i]) begin
      axi_read(unmapped[i], data, resp);
      check(resp == DECERR && data == '0, $sformatf(
            "read 0x%05h answers DECERR, got %0d %08h", unmapped[i], resp, data));
      axi_write(unmapped[i], 32'hffff_ffff, 4'hf, resp);
      check(resp == DECERR, $sformatf("write 0x%05h answers DECERR", unmapped[i]));
    end
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int i = 0; i < counter_size[b]; i++) begin
        if (b != HOST_BLOCK) begin
          read_expect(counter_base[b] + 4 * i, 32'h0, "counter zero after reset");
        end
      end
      axi_write(counter_base[b], 32'h1, 4'hf, resp);
      check(resp == (counter_size[b] > 0 ? SLVERR : DECERR),
            "counter write answers SLVERR, or DECERR in a block without counters");
    end

    // every word past the last counter of a block
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      for (int i = counter_size[b]; i < 32; i++) begin
        int address;
        address = counter_base[b] + 4 * i;
        axi_read(address, data, resp);
        check(resp == DECERR && data == '0, $sformatf("read 0x%05h answers DECERR", address));
        axi_write(address, 32'hffff_ffff, 4'hf, resp);
        check(resp == DECERR, $sformatf("write 0x%05h answers DECERR", address));
      end
    end

    axi_write('h3004, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "readback write answers SLVERR");
    read_expect('h2000, 32'h0, "SESS_CMD reset");
  endtask

  // a DWRR quantum of zero answers SLVERR and changes nothing
  task automatic test_quantum_zero();
    logic [1:0] resp;
    int address;
    for (int p = 0; p < 2; p++) begin
      for (int word = 0; word < 2; word++) begin
        address = 'h19C + 'h40 * p + 4 * word;
        write_ok(address, 32'h0321_0654);
        axi_write(address, 32'h0000_0000, 4'hf, resp);
        check(resp == SLVERR, "quantum word of zero answers SLVERR");
        axi_write(address, 32'h0000_0654, 4'hf, resp);
        check(resp == SLVERR, "high quantum of zero answers SLVERR");
        axi_write(address, 32'h0321_0000, 4'hf, resp);
        check(resp == SLVERR, "low quantum of zero answers SLVERR");
        axi_write(address, 32'h0000_0000, 4'b0011, resp);
        check(resp == SLVERR, "low quantum cleared by strobes answers SLVERR");
        axi_write(address, 32'hf000_0000, 4'b1100, resp);
        check(resp == SLVERR, "high quantum cleared past its mask answers SLVERR");
        read_expect(address, 32'h0321_0654, "refused quantum left unchanged");
        check(cfg.quantum[p][2*word] == 12'h654 && cfg.quantum[p][2*word+1] == 12'h321,
              "refused quantum not exported");
        axi_write(address, 32'h0000_0001, 4'b0011, resp);
        check(resp == OKAY, "quantum of one accepted");
        read_expect(address, 32'h0321_0001, "quantum of one written");
        write_ok(address, 32'h0600_0600);
      end
    end
  endtask

  // exported settings follow the registers
  task automatic test_cfg_export();
    write_ok('h010, 32'h0000_003F);
    write_ok('h110, 32'h0000_2ABC);
    write_ok('h1C0, 32'h1122_3344);
    write_ok('h1C4, 32'h0000_5566);
    write_ok('h1CC, 32'hA1B2_C3D4);
    write_ok('h1D0, 32'h0000_E5F6);
    write_ok('h1C8, 32'h0A00_0001);
    write_ok('h1D4, 32'h0000_B123);
    write_ok('h1D8, 32'h0000_0020);
    write_ok('h1DC, 32'h0123_0456);
    write_ok('h1E0, 32'h0789_0ABC);
    write_ok('h1000 + 8 * 5, 32'hE000_0105);
    write_ok('h1004 + 8 * 5, 32'h0002_1234);
    check(cfg.enable && cfg.spec_en && cfg.raw_fwd_feed == 2'b11, "CTRL bits exported");
    check(cfg.sent_rpt_en && cfg.compact_rpt, "report bits exported");
    check(
        cfg.feed_vlan[1].vlan_id == 12'hABC && cfg.feed_vlan[1].tag_required &&
          !cfg.feed_vlan[1].untagged_ok,
        "feed B VLAN exported");
    check(cfg.local_mac[1] == 48'h5566_1122_3344, "local MAC exported");
    check(cfg.next_hop_mac[1] == 48'hE5F6_A1B2_C3D4, "next hop MAC exported");
    check(cfg.local_ip[1] == 32'h0A00_0001, "local IP exported");
    check(
        cfg.port_vlan[1].tag_en && cfg.port_vlan[1].pcp == 3'd3 &&
          cfg.port_vlan[1].vlan_id == 12'h123,
        "port VLAN exported");
    check(int'(cfg.port_entry_cap[1]) == (NUM_ENTRIES < 'h20 ? NUM_ENTRIES : 'h20),
          "port entry cap exported");
    check(
        cfg.quantum[1][CLS_NEW] == 12'h456 && cfg.quantum[1][CLS_RETX] == 12'h123 &&
          cfg.quantum[1][CLS_ACK] == 12'hABC && cfg.quantum[1][CLS_RAW] == 12'h789,
        "quanta exported");
    check(
        groups[5].ip == 32'hE000_0105 && groups[5].udp_port == 16'h1234 &&
          groups[5].feed_en == 2'b10,
        "group exported");
    check(cfg.ip_ttl == 8'h40 && cfg.gen_period == 32'h12A0_5F20 && cfg.entry_reserve == 6'd4,
          "global settings exported");
    write_ok('h010, 32'h0000_0030);
  endtask

  // A PORT_ENTRY_CAP above the entry count acts as the entry count and an
  // ENTRY_RESERVE at or above it as one less.
  task automatic test_entry_limits();
    int caps[$] = '{0, 1, NUM_ENTRIES - 1, NUM_ENTRIES, NUM_ENTRIES + 1, 33, 64, 65, 127};
    int reserves[$] = '{0, 4, NUM_ENTRIES - 1, NUM_ENTRIES, NUM_ENTRIES + 1, 33, 63};
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(int'(cfg.port_entry_cap[p]) == (NUM_ENTRIES < 64 ? NUM_ENTRIES : 64),
            "port entry cap of the reset value");
    end
    check(int'(cfg.entry_reserve) == 4, "entry reserve of the reset value");
    repeat (2) caps.push_back(urand(0, 127));
    repeat (2) reserves.push_back(urand(0, 63));
    foreach (caps[i]) begin
      int port = urand(0, NUM_PORTS - 1);
      int cap = caps[i] % 128;
      write_ok('h198 + 'h40 * port, cap);
      check(int'(cfg.port_entry_cap[port]) == (cap < NUM_ENTRIES ? cap : NUM_ENTRIES), $sformatf(
            "PORT_ENTRY_CAP %0d of port %0d exported", cap, port));
      write_ok('h198 + 'h40 * port, 32'h40);
    end
    foreach (reserves[i]) begin
      int reserve = reserves[i] % 64;
      write_ok('h028, reserve);
      check(int'(cfg.entry_reserve) == (reserve < NUM_ENTRIES ? reserve : NUM_ENTRIES - 1),
            $sformatf("ENTRY_RESERVE %0d exported", reserve));
    end
    write_ok('h028, 32'h4);
  endtask

  // ---------------------------------------------------------------------------
  // session commands

  task automatic stage_session(input int port, input int mss);
    write_ok('h2010, 32'h1F90_4E20);
    write_ok('h2014, 32'hC0A8_0102);
    write_ok('h2018, 32'h1000_0000);
    write_ok('h201C, 32'h1000_0010);
    write_ok('h2020, 32'h0007_FFFF);
    write_ok('h2024, 32'h2000_0000);
    write_ok('h2028, 32'h0003_8000);
    write_ok('h202C, (port << 16) | mss);
    write_ok('h2030, 32'h0000_0440);
    write_ok('h2034, 32'h0000_1000);
    write_ok('h2038, 32'h0100_0010);
    write_ok('h203C, 32'h0100_0003 | (STAGE_ENTRY_CAP << 8));
  endtask

  task automatic install(input int session, input int port, input int mss);
    logic [1:0] resp;
    int seen = cmd_seen.size();
    stage_session(port, mss);
    axi_write('h2000, session, 4'hf, resp);
    check(resp == OKAY, $sformatf("install of session %0d", session));
    repeat (2) @(posedge clk);
    check(cmd_seen.size() == seen + 1, "install broadcast once");
    check(cmd_seen[$].op == SCMD_INSTALL && cmd_seen[$].session == sess_t'(session),
          "install broadcast fields");
    check(
        cmd_seen[$].cfg.port == 1'(port) && cmd_seen[$].cfg.mss == 16'(mss) &&
          cmd_seen[$].cfg.local_port == 16'h4E20 && cmd_seen[$].cfg.remote_port == 16'h1F90 &&
          cmd_seen[$].cfg.remote_ip == 32'hC0A8_0102 && cmd_seen[$].cfg.snd_una == 32'h1000_0000 &&
          cmd_seen[$].cfg.snd_nxt == 32'h1000_0010 && cmd_seen[$].cfg.snd_wnd_raw == 16'hFFFF &&
          cmd_seen[$].cfg.snd_wscale == 4'd7 && cmd_seen[$].cfg.rcv_nxt == 32'h2000_0000 &&
          cmd_seen[$].cfg.rcv_wnd_raw == 16'h8000 && cmd_seen[$].cfg.rcv_wscale == 4'd3 &&
          cmd_seen[$].cfg.token_rate == 8'h40 && cmd_seen[$].cfg.token_burst == 8'h04 &&
          cmd_seen[$].cfg.deadline == 24'h1000 && cmd_seen[$].cfg.rto_init == 16'h10 &&
          cmd_seen[$].cfg.rto_max == 16'h100 && cmd_seen[$].cfg.retry_limit == 4'd3 &&
          int'(cmd_seen[$].cfg.entry_cap) == STAGE_ENTRY_CAP &&
          cmd_seen[$].cfg.block_cap == 12'h100,
        "install carries the staged fields");
    sess_model[session].installed = 1'b1;
    sess_port_model[session] = 1'(port);
  endtask

  task automatic send_event(input int index, input int session, input sess_evt_kind_e kind);
    #1 sess_evt_valid[index] = 1'b1;
    sess_evt[index].session = sess_t'(session);
    sess_evt[index].kind = kind;
    sess_evt[index].seq = 32'h5EC0_0000 + session;
    sess_evt[index].ack = 32'hACC0_0000 + session;
    do @(posedge clk); while (!sess_evt_ready[index]);
    #1 sess_evt_valid[index] = 1'b0;
  endtask

  task automatic expect_refused_install(input string what);
    logic [1:0] resp;
    int seen = cmd_seen.size();
    axi_write('h2000, 32'd9, 4'hf, resp);
    repeat (2) @(posedge clk);
    check(resp == SLVERR && cmd_seen.size() == seen, what);
  endtask

  task automatic test_commands();
    logic [1:0] resp;
    int seen;
    install(3, 0, 1000);
    read_expect('h2000, 32'h3, "SESS_CMD reads the last command");
    read_expect('h018, 32'h2, "CMD_DONE after install");
    write_ok('h018, 32'h2);

    seen = cmd_seen.size();
    axi_write('h2000, 32'h3, 4'hf, resp);
    check(resp == SLVERR && cmd_seen.size() == seen, "install of an installed session");
    axi_write('h2000, 32'h104, 4'hf, resp);
    check(resp == SLVERR, "remove of a session not installed");
    axi_write('h2000, 32'h204, 4'hf, resp);
    check(resp == SLVERR, "operation code 2");
    axi_write('h2000, 32'h304, 4'hf, resp);
    check(resp == SLVERR, "operation code 3");
    axi_write('h2000, 32'h9, 4'h7, resp);
    check(resp == SLVERR, "command with a strobe clear");
    read_expect('h2000, 32'h3, "refused commands leave SESS_CMD");

    // each install rule alone
    stage_session(0, 1000);
    write_ok('h2020, 32'h000F_0000);
    expect_refused_install("SND_WSCALE above 14");
    stage_session(0, 1000);
    write_ok('h2028, 32'h000F_0000);
    expect_refused_install("RCV_WSCALE above 14");
    stage_session(0, 255);
    expect_refused_install("MSS below 256");
    stage_session(0, 1461);
    expect_refused_install("MSS above 1460");
    stage_session(0, 1000);
    write_ok('h2030, 32'h0000_0040);
    expect_refused_install("TOKEN_BURST zero");
    stage_session(0, 1000);
    write_ok('h2038, 32'h0100_0000);
    expect_refused_install("RTO_INIT zero");
    stage_session(0, 1000);
    write_ok('h2038, 32'h0010_0100);
    expect_refused_install("RTO_INIT above RTO_MAX");
    stage_session(0, 1000);
    write_ok('h203C, 32'h0100_2000);
    expect_refused_install("RETRY_LIMIT zero");
    stage_session(0, 1000);
    write_ok('h203C, 32'h0100_0003);
    expect_refused_install("ENTRY_CAP zero");
    stage_session(0, 1000);
    write_ok('h203C, 32'h0100_4103);
    expect_refused_install("ENTRY_CAP above 64");
    stage_session(0, 1000);
    write_ok('h203C, 32'h0000_2003);
    expect_refused_install("BLOCK_CAP zero");
    stage_session(0, 1000);
    write_ok('h203C, 32'h0801_2003);
    expect_refused_install("BLOCK_CAP above 2048");

    // remove, busy until the removal event
    seen = cmd_seen.size();
    axi_write('h2000, 32'h103, 4'hf, resp);
    check(resp == OKAY, "remove of an installed session");
    repeat (2) @(posedge clk);
    check(
        cmd_seen.size() == seen + 1 && cmd_seen[$].op == SCMD_REMOVE && cmd_seen[$].session == 6'd3,
        "remove broadcast");
    read_expect('h2000, 32'h103, "SESS_CMD reads the remove");
    read_expect('h014, 32'h0000_0007, "STATUS.CMD_BUSY during a remove");
    seen = cmd_seen.size();
    stage_session(0, 1000);
    axi_write('h2000, 32'h6, 4'hf, resp);
    check(resp == SLVERR && cmd_seen.size() == seen, "command while busy");
    axi_write('h2000, 32'h103, 4'hf, resp);
    check(resp == SLVERR, "remove of a session being removed");
    axi_write('h1800C, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "template command while busy");
    send_event(1, 3, SEV_REMOVED);
    repeat (3) @(posedge clk);
    read_expect('h014, 32'h0000_0005, "CMD_BUSY clears at the removal event");
    read_expect('h018, 32'h0000_0006, "CMD_DONE and SESSION_EVENT set");
    write_ok('h018, 32'hff);
    sess_model[3].installed = 1'b0;
    install(3, 0, 1200);
    install(5, 1, 600);
    write_ok('h018, 32'hff);
    // a session event record was made by the removal event
    wait_rx_records(1);
    check(rx_seen[0].header == {4'd7, 4'd0, 8'd3, 16'd12}, "session event header");
    check(
        rx_seen[0].body.size() == 3 && rx_seen[0].body[0] == 32'(SEV_REMOVED) &&
          rx_seen[0].body[1] == 32'h5EC0_0003 && rx_seen[0].body[2] == 32'hACC0_0003,
        "session event body");
    rx_seen.delete();
  endtask

  // remove of a session with nothing in flight, completed by its event
  task automatic remove_idle(input int session);
    write_ok('h2000, 32'h100 | session);
    read_expect('h2000, 32'h100 | session, "SESS_CMD reads the remove");
    send_event(0, session, SEV_REMOVED);
    repeat (3) @(posedge clk);
    read_expect('h014, 32'h0000_0005, "removal complete");
    sess_model[session].installed = 1'b0;
    write_ok('h018, 32'hff);
    wait_rx_records(1);
    check(rx_seen[0].header == {4'd7, 4'd0, 8'(session), 16'd12}, "event record of the removal");
    rx_seen.delete();
  endtask

  // an install of LIMIT_SESSION over the staged session with other limits
  task automatic try_install(input int mss, input int entry_cap, input int block_cap,
                             input bit accepted, input string what);
    logic [1:0] resp;
    int seen = cmd_seen.size();
    write_ok('h202C, 32'(mss));
    write_ok('h203C, 32'h3 | (32'(entry_cap) << 8) | (32'(block_cap) << 16));
    axi_write('h2000, LIMIT_SESSION, 4'hf, resp);
    repeat (2) @(posedge clk);
    check(resp == (accepted ? OKAY : SLVERR) && cmd_seen.size() == seen + int'(accepted), $sformatf(
          "%s: MSS %0d, ENTRY_CAP %0d, BLOCK_CAP %0d %s",
          what,
          mss,
          entry_cap,
          block_cap,
          accepted ? "accepted" : "refused"
          ));
    if (accepted) begin
      check(
          int'(cmd_seen[$].cfg.mss) == mss && int'(cmd_seen[$].cfg.entry_cap) == entry_cap &&
            int'(cmd_seen[$].cfg.block_cap) == block_cap,
          "install carries the limits");
      sess_model[LIMIT_SESSION].installed = 1'b1;
      remove_idle(LIMIT_SESSION);
    end
  endtask

  // Limits on the whole register fields at the sizes of the build, and a
  // BLOCK_CAP that holds the largest segment, ceil((MSS + 16) / 64) blocks.
  task automatic test_install_limits();
    int mss_cases[$] = '{256, 300, 303, 304, 305, 1000, 1460};
    logic [1:0] resp;
    int seen;
    stage_session(0, 1000);
    for (int cap = NUM_ENTRIES + 1; cap < 128; cap++) begin
      try_install(1000, cap, 256, 0, "ENTRY_CAP above the entry count");
    end
    try_install(1000, NUM_ENTRIES, 256, 1, "ENTRY_CAP of the entry count");
    try_install(1460, 1, gsk_pkg::NUM_BLOCKS + 1, 0, "BLOCK_CAP above the blocks of a port");
    try_install(1460, 1, 4095, 0, "BLOCK_CAP of all ones");
    try_install(1460, 1, gsk_pkg::NUM_BLOCKS, 1, "BLOCK_CAP of the blocks of a port");
    try_install(1460, 1, 2, 0, "BLOCK_CAP below the largest segment");
    repeat (3) mss_cases.push_back(urand(256, 1460));
    foreach (mss_cases[i]) begin
      int blocks = (mss_cases[i] + 16 + 63) / 64;
      try_install(mss_cases[i], 1, blocks - 1, 0, "BLOCK_CAP one below the largest segment");
      try_install(mss_cases[i], 1, blocks, 1, "BLOCK_CAP of the largest segment");
    end

    // a build with fewer sessions has none past its count
    for (int session = NUM_SESSIONS; session < 64; session += 13) begin
      seen = cmd_seen.size();
      axi_write('h2000, session, 4'hf, resp);
      check(resp == SLVERR, $sformatf("install of session %0d past the last", session));
      axi_write('h2000, 32'h100 | (session - session % NUM_SESSIONS + 3), 4'hf, resp);
      check(resp == SLVERR, "remove past the last session");
      repeat (2) @(posedge clk);
      check(cmd_seen.size() == seen, "no command past the last session broadcast");
    end
    read_expect('h2000, 32'h100 | LIMIT_SESSION, "refused commands leave SESS_CMD");
    stage_session(0, 1000);
  endtask

  // A write with no delay of its own.
  task automatic axi_write_now(input int addr, input logic [31:0] data, output logic [1:0] resp);
    axi_write_delayed(addr, data, 4'hf, 0, 0, 0, resp);
  endtask

  // A removal that completes while TPL_CTRL is written 0 to 2 cycles after the
  // remove's response. The event is moved one cycle at a time from before the
  // write to after it, so one of the delays puts it in the cycle in which the
  // write is refused.
  task automatic test_remove_race();
    localparam int TEMPLATE = 9;
    int control = 'h1800C + 16 * TEMPLATE;
    for (int gap = 0; gap < 3; gap++) begin
      logic [1:0] first_resp;
      logic [1:0] resp;
      bit refused = 0;
      for (int delay = 0; delay < 10; delay++) begin
        install(LIMIT_SESSION, 0, 1000);
        write_ok('h018, 32'hff);
        if (!tpl_enabled[TEMPLATE]) write_ok(control, 32'h1);
        write_ok('h2000, 32'h100 | LIMIT_SESSION);
        fork
          begin
            repeat (delay) @(posedge clk);
            send_event(0, LIMIT_SESSION, SEV_REMOVED);
          end
          begin
            repeat (gap) @(posedge clk);
            axi_write_now(control, 32'h0, resp);
          end
        join
        check(resp == OKAY || resp == SLVERR, "TPL_CTRL answers OKAY or SLVERR");
        check(tpl_enabled[TEMPLATE] == (resp == SLVERR), "a refused TPL_CTRL leaves the template");
        check(!refused || resp == SLVERR, "the write is refused for every later event");
        if (delay == 0) first_resp = resp;
        refused = resp == SLVERR;
        repeat (3) @(posedge clk);
        read_expect('h014, 32'h0000_0005, "removal complete");
        sess_model[LIMIT_SESSION].installed = 1'b0;
        axi_write('h2000, 32'h100 | LIMIT_SESSION, 4'hf, resp);
        check(resp == SLVERR, "session uninstalled by its event");
        write_ok('h018, 32'hff);
        wait_rx_records(1);
        rx_seen.delete();
      end
      check(first_resp == OKAY && refused, $sformatf(
            "gap %0d: an early event lets the write through and a late one refuses it", gap));
    end
    if (tpl_enabled[TEMPLATE]) write_ok(control, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // template window and session readback

  task automatic test_templates();
    logic [1:0] resp;
    int baseline;
    write_ok('h10000 + 256 * 7 + 8, 32'hDEAD_BEEF);
    check(tpl_mem.exists(7 * 256 + 8) && tpl_mem[7*256+8] == 32'hDEAD_BEEF,
          "template byte write lands at the builder address");
    read_expect('h10000 + 256 * 7 + 8, 32'hDEAD_BEEF, "template bytes read back");
    axi_write('h10000 + 256 * 7 + 8, 32'h1122_3344, 4'b1001, resp);
    check(resp == OKAY, "partial template write");
    read_expect('h10000 + 256 * 7 + 8, 32'h11AD_BE44, "partial template write merges");
    write_ok('h18000 + 16 * 7, 32'd64);
    check(tpl_mem[32'h8000+16*7] == 32'd64, "descriptor lands at the builder address");
    write_ok('h18004 + 16 * 7, 32'h0000_8400);
    read_expect('h18004 + 16 * 7, 32'h0000_8400, "descriptor read back");
    write_ok('h1800C + 16 * 7, 32'h1);
    read_expect('h1800C + 16 * 7, 32'h1234_0001, "TPL_CTRL reads the builder state");
    baseline = tpl_requests;
    axi_write('h1800C + 16 * 7, 32'h1, 4'h3, resp);
    check(resp == SLVERR && tpl_requests == baseline, "TPL_CTRL with a strobe clear");
    axi_write('h10000 + 256 * 7, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "template write while enabled");
    axi_write('h10000 + 256 * 7 + 8, 32'h0, 4'h1, resp);
    check(resp == SLVERR && tpl_mem[7*256+8] == 32'h11AD_BE44,
          "partial template write while enabled changes nothing");
    axi_write('h18000 + 16 * 7, 32'd9, 4'hf, resp);
    check(resp == SLVERR, "descriptor write while enabled");
    write_ok('h1800C + 16 * 7, 32'h0);
    write_ok('h10000 + 256 * 127 + 252, 32'h0BAD_F00D);
    check(tpl_mem[127*256+252] == 32'h0BAD_F00D, "last template word");
    write_ok('h18000 + 16 * 127 + 8, 32'h0000_0102);
    check(tpl_mem[32'h8000+16*127+8] == 32'h0000_0102, "last descriptor word");
  endtask

  task automatic test_readback();
    sess_model[9].installed = 1'b1;
    sess_model[9].snd_una   = 32'h1111_0001;
    sess_model[9].snd_nxt   = 32'h1111_0002;
    sess_model[9].snd_wnd   = 32'h1111_0003;
    sess_model[9].snd_wl1   = 32'h1111_0004;
    sess_model[9].snd_wl2   = 32'h1111_0005;
    sess_model[9].ack_sent  = 32'h1111_0006;
    #1 rcv_nxt[9] = 32'h1111_0007;
    read_expect('h3000 + 32 * 9, 32'h1, "R_STATE");
    read_expect('h3004 + 32 * 9, 32'h1111_0001, "R_SND_UNA");
    read_expect('h3008 + 32 * 9, 32'h1111_0002, "R_SND_NXT");
    read_expect('h300C + 32 * 9, 32'h1111_0003, "R_SND_WND");
    read_expect('h3010 + 32 * 9, 32'h1111_0004, "R_SND_WL1");
    read_expect('h3014 + 32 * 9, 32'h1111_0005, "R_SND_WL2");
    read_expect('h3018 + 32 * 9, 32'h1111_0006, "R_ACK_SENT");
    read_expect('h301C + 32 * 9, 32'h1111_0007, "R_RCV_NXT");
    read_expect('h3000 + 32 * 10, 32'h0, "R_STATE of a session never installed");
  endtask

  // ---------------------------------------------------------------------------
  // nanosecond counter

  task automatic test_ns_counter();
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] baseline;
    logic [63:0] loaded;
    logic [ 1:0] resp;
    logic [ 1:0] high_resp;
    repeat (50) @(posedge clk);
    baseline = ns_time;
    read_expect('h038, 32'h3333_3333, "NS_INC default");
    axi_read('h030, low, resp);
    axi_read('h034, high, high_resp);
    check(resp == OKAY && high_resp == OKAY, "NS_LO and NS_HI answer OKAY");
    check({high, low} >= baseline && {high, low} <= ns_time, "NS_LO then NS_HI reads the counter");

    // an increment of exactly 1 ns keeps the fraction, so the model can resync
    ns_check_on = 0;
    write_ok('h038, 32'h1000_0000);
    @(posedge clk);
    #1 ns_model = {ns_time, 28'd0};
    ns_inc_model = 32'h1000_0000;
    ns_check_on  = 1;
    repeat (20) @(posedge clk);
    loaded = 64'hFFFF_FFF0_1234_5678;
    write_ok('h030, loaded[31:0]);
    fork
      begin
        axi_write('h034, loaded[63:32], 4'hf, resp);
      end
      begin
        @(posedge clk iff bvalid);
        ns_check_on = 0;
        @(posedge clk);
        check(ns_time == loaded, $sformatf(
              "counter reads the loaded value after the response, %h", ns_time));
        #1 ns_model = {loaded, 28'd0} + 92'(ns_inc_model);
        ns_check_on = 1;
      end
    join
    repeat (40) @(posedge clk);

    // NS_LO then NS_HI across the rollover of the low word: the pair is one
    // value of the counter, the high word of the moment NS_LO was read
    loaded = 64'h0000_0007_FFFF_FFE0;
    write_ok('h030, loaded[31:0]);
    fork
      axi_write('h034, loaded[63:32], 4'hf, resp);
      begin
        @(posedge clk iff bvalid);
        ns_check_on = 0;
        @(posedge clk);
        check(ns_time == loaded, "counter loaded below the rollover of the low word");
        #1 ns_model = {loaded, 28'd0} + 92'(ns_inc_model);
        ns_check_on = 1;
      end
    join
    for (int pair = 0; pair < 12; pair++) begin
      axi_read('h030, low, resp);
      axi_read('h034, high, high_resp);
      check(resp == OKAY && high_resp == OKAY, "NS_LO and NS_HI answer OKAY");
      check(
          high == (low >= 32'hFFFF_FFE0 ? 32'h7 : 32'h8) && (low >= 32'hFFFF_FFE0 || low < 32'h100),
          $sformatf("NS_HI %08h with NS_LO %08h across the rollover", high, low));
    end
    check(ns_time[63:32] == 32'h8, "low word rolled over into the high word");
    repeat (10) @(posedge clk);

    // the fraction is unknown once the default increment is back, so the
    // cycle check rests until the next reset
    ns_check_on = 0;
    write_ok('h038, 32'h3333_3333);
    baseline = ns_time;
    repeat (100) @(posedge clk);
    check(ns_time - baseline >= 64'd315 && ns_time - baseline <= 64'd324, $sformatf(
          "default increment again, %0d ns", ns_time - baseline));
  endtask

  // ---------------------------------------------------------------------------
  // statistics

  task automatic test_counters();
    logic [31:0] value;
    stat_random_on = 1;
    repeat (urand(100, 300)) @(posedge clk);

    // a read under pulses counts every pulse before it and none after it
    repeat (40) begin
      int block = random_counter_block();
      int index = urand(0, counter_size[block] - 1);
      int floor_count = stat_expected[block][index];
      read_counter(block, index, value);
      check(int'(value) >= floor_count && int'(value) <= stat_expected[block][index], $sformatf(
            "counter 0x%03h reads %0d under pulses, between %0d and %0d",
            counter_base[block] + 4 * index,
            value,
            floor_count,
            stat_expected[block][index]
            ));
    end
    #1 stat_random_on = 0;
    repeat (4) @(posedge clk);
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      if (b == HOST_BLOCK) continue;
      for (int i = 0; i < counter_size[b]; i++) begin
        read_counter(b, i, value);
        check(value == 32'(stat_expected[b][i]), $sformatf(
              "counter 0x%03h reads %0d, expected %0d",
              counter_base[b] + 4 * i,
              value,
              stat_expected[b][i]
              ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // interrupts

  task automatic pulse_event(input int which);
    #2;
    case (which)
      5: dedup_stat[DST_OVERLOAD] = 1'b1;
      6: exact_stat[XST_INSERT_FULL] = 1'b1;
      default: begin
        tx_done_valid[1]   = 1'b1;
        tx_done[1].aborted = 1'b1;
      end
    endcase
    @(posedge clk);
    #1 tx_done_valid = '0;
    tx_done = '0;
  endtask

  task automatic test_interrupts();
    write_ok('h018, 32'hff);
    write_ok('h01C, 32'hff);
    pulse_event(5);
    repeat (3) @(posedge clk);
    check(!irq, "masked interrupt keeps o_irq low");
    read_expect('h018, 32'h20, "OVERLOAD set");
    read_expect('h014, 32'h0000_0105, "STATUS.ERROR follows IRQ_STATUS");
    write_ok('h01C, 32'hdf);
    repeat (2) @(posedge clk);
    check(irq, "unmasked interrupt raises o_irq");
    write_ok('h018, 32'h20);
    repeat (2) @(posedge clk);
    check(!irq, "cleared interrupt drops o_irq");
    pulse_event(6);
    pulse_event(7);
    repeat (3) @(posedge clk);
    read_expect('h018, 32'hC0, "EXACT_OVERFLOW and ABORT set");
    write_ok('h01C, 32'h3f);
    repeat (2) @(posedge clk);
    check(irq, "o_irq on ABORT");
    write_ok('h018, 32'h40);
    read_expect('h018, 32'h80, "W1C clears only the written bit");
    write_ok('h018, 32'h80);
    write_ok('h01C, 32'hff);
  endtask

  // ---------------------------------------------------------------------------
  // host receive stream

  record_t rx_expected[$];

  task automatic wait_rx_records(input int count);
    int waited = 0;
    while (rx_seen.size() < count) begin
      @(posedge clk);
      waited++;
      if (waited == 19999) begin
        foreach (rx_seen[i]) $display("seen %08h", rx_seen[i].header);
        foreach (rx_expected[i]) $display("expected %08h", rx_expected[i].header);
      end
      check(waited < 20000, $sformatf("host receive records: %0d of %0d", rx_seen.size(), count));
    end
  endtask

  function automatic logic [31:0] pack_word(input byte frame[$], input int offset);
    logic [31:0] word = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (offset + lane < frame.size()) word[8*lane+:8] = frame[offset+lane];
    end
    return word;
  endfunction

  function automatic logic [3:0] keep_of(input int bytes);
    return bytes % 4 == 1 ? 4'h1 : bytes % 4 == 2 ? 4'h3 : bytes % 4 == 3 ? 4'h7 : 4'hf;
  endfunction

  function automatic record_t raw_record(input int kind, input int source, input byte frame[$]);
    record_t record;
    int length = frame.size();
    record.header = {4'(kind), 4'd0, 8'(source), 16'(length)};
    record.body   = {};
    for (int offset = 0; offset < length; offset += 4) begin
      record.body.push_back(pack_word(frame, offset));
    end
    record.last_keep = length == 0 ? 4'hf : keep_of(length);
    return record;
  endfunction

  // one frame on a raw source, without its fcs
  task automatic send_raw(input bit is_port, input int index, input byte frame[$], input bit bad);
    for (int offset = 0; offset < frame.size(); offset += 4) begin
      raw_beat_t beat;
      beat.data = pack_word(frame, offset);
      beat.last = offset + 4 >= frame.size();
      beat.keep = beat.last ? keep_of(frame.size()) : 4'hf;
      beat.bad  = beat.last && bad;
      #1;
      if (is_port) begin
        port_raw_valid[index] = 1'b1;
        port_raw[index] = beat;
      end else begin
        feed_raw_valid[index] = 1'b1;
        feed_raw[index] = beat;
      end
      @(posedge clk);
      #1;
      if (is_port) port_raw_valid[index] = 1'b0;
      else feed_raw_valid[index] = 1'b0;
      if ($urandom % 4 == 0) @(posedge clk);
    end
  endtask

  function automatic void random_frame(output byte frame[$], input int bytes);
    frame = {};
    for (int i = 0; i < bytes; i++) frame.push_back(byte'($urandom));
  endfunction

  task automatic send_payload(input int session, input logic [31:0] seq, input int bytes,
                              output record_t record);
    byte data[$];
    random_frame(data, bytes);
    record.header = {4'd3, 4'd0, 8'(session), 16'(bytes + 4)};
    record.body   = {seq};
    for (int offset = 0; offset < bytes; offset += 4)
      record.body.push_back(pack_word(data, offset));
    record.last_keep = keep_of(bytes);
    while (int'(pay_space) < (bytes + 3) / 4) @(posedge clk);
    for (int offset = 0; offset < bytes; offset += 4) begin
      #1 pay_valid = 1'b1;
      pay_first = offset == 0;
      pay_desc  = '{sess_t'(session), seq, seg_len_t'(bytes)};
      pay.data  = pack_word(data, offset);
      pay.last  = offset + 4 >= bytes;
      pay.keep  = pay.last ? keep_of(bytes) : 4'hf;
      do @(posedge clk); while (!pay_ready);
      #1 pay_valid = 1'b0;
    end
  endtask

  // the dedup front leaves the port of these reports to the host interface
  function automatic logic report_port(input trig_rpt_t report);
    if (report.outcome inside {OUT_OVERLOAD, OUT_EXACT_FULL, OUT_POSSIBLE_DUP}) begin
      return sess_model[report.session].installed && sess_port_model[report.session];
    end
    return report.port;
  endfunction

  function automatic record_t full_report(input trig_rpt_t report);
    record_t record;
    record.header = {4'd4, 4'd0, 8'(report.session), 16'd32};
    record.body = {
      report.id[63:32],
      report.id[31:0],
      32'(report.outcome) | (32'(report.feed) << 8) | (32'(report_port(
          report
      )) << 9) | (report.outcome == OUT_RISK ? 32'(report.risk_reason) << 12 : 32'h0),
      report.seq,
      report.ts_arrival[63:32],
      report.ts_arrival[31:0],
      report.ts_order[63:32],
      report.ts_order[31:0]
    };
    record.last_keep = 4'hf;
    return record;
  endfunction

  function automatic trig_rpt_t random_report(input bit sent);
    trig_rpt_t report;
    report.id = {$urandom, $urandom};
    report.session = sess_t'($urandom);
    report.outcome = sent ? OUT_SENT : outcome_e'(urand(1, 11));
    report.risk_reason = risk_reason_e'($urandom);
    report.feed = 1'($urandom);
    report.port = 1'($urandom);
    report.seq = $urandom;
    report.ts_arrival = {32'h0000_0012, $urandom};
    report.ts_order = report.ts_arrival + 64'(urand(1, 5000));
    return report;
  endfunction

  // Sent and abort reports have no ready and last one cycle each. Unsent
  // reports wait for their ready.
  task automatic send_report(input trig_rpt_t report);
    if (report.outcome == OUT_SENT) begin
      #1 sent_rpt_valid = 1'b1;
      sent_rpt = report;
      @(posedge clk);
      #1 sent_rpt_valid = 1'b0;
    end else begin
      #1 trig_rpt_valid = 1'b1;
      trig_rpt = report;
      do @(posedge clk); while (!trig_rpt_ready);
      #1 trig_rpt_valid = 1'b0;
    end
  endtask

  task automatic send_abort(input abort_rpt_t report);
    #1 abort_rpt_valid = 1'b1;
    abort_rpt = report;
    @(posedge clk);
    #1 abort_rpt_valid = 1'b0;
  endtask

  function automatic bit same_record(input record_t a, input record_t b);
    if (a.header != b.header || a.body.size() != b.body.size() || a.last_keep != b.last_keep) begin
      return 0;
    end
    foreach (a.body[i]) if (a.body[i] != b.body[i]) return 0;
    return 1;
  endfunction

  // raw frames, sent reports and abort reports may be dropped, nothing else
  function automatic bit droppable(input record_t record);
    case (record.header[31:28])
      4'd1, 4'd2, 4'd5, 4'd6: return 1;
      4'd4: return record.body[2][3:0] == 4'd0;
      default: return 0;
    endcase
  endfunction

  // Full reports of sent and unsent triggers of one session share a header
  // but not a fifo, so the outcome is part of the source.
  function automatic bit same_source(input record_t a, input record_t b);
    bit a_sent;
    bit b_sent;
    a_sent = a.header[31:28] == 4'd4 && a.body[2][3:0] == 4'd0;
    b_sent = b.header[31:28] == 4'd4 && b.body[2][3:0] == 4'd0;
    return a.header[31:16] == b.header[31:16] && a_sent == b_sent;
  endfunction

  // every record seen is the head of its own source's expected list
  task automatic match_records(ref record_t expected[$], output int dropped);
    dropped = 0;
    foreach (rx_seen[i]) begin
      int found = -1;
      for (int e = 0; e < expected.size(); e++) begin
        if (same_record(expected[e], rx_seen[i])) begin
          found = e;
          break;
        end
      end
      check(found >= 0, $sformatf("record %08h was expected", rx_seen[i].header));
      // records of one source leave in order, so earlier ones of that source were dropped
      for (int e = found - 1; e >= 0; e--) begin
        if (same_source(expected[e], rx_seen[i])) begin
          check(droppable(expected[e]), $sformatf("record %08h dropped", expected[e].header));
          expected.delete(e);
          dropped++;
          found--;
        end
      end
      expected.delete(found);
    end
    foreach (expected[e]) begin
      check(droppable(expected[e]), $sformatf("record %08h never sent", expected[e].header));
    end
    dropped += expected.size();
  endtask

  task automatic read_drops(output int drops);
    logic [31:0] raw;
    logic [31:0] sent;
    logic [31:0] aborts;
    read_counter(HOST_BLOCK, HST_RX_DROP_RAW, raw);
    read_counter(HOST_BLOCK, HST_RX_DROP_SENT, sent);
    read_counter(HOST_BLOCK, HST_RX_DROP_ABORT, aborts);
    drops = int'(raw + sent + aborts);
  endtask

  // unacknowledged payload of one segment, with gaps between beats
  task automatic send_unacked(input int session, input logic [31:0] seq, input int bytes,
                              output record_t record);
    byte data[$];
    random_frame(data, bytes);
    record.header = {4'd8, 4'd0, 8'(session), 16'(bytes + 4)};
    record.body   = {seq};
    for (int offset = 0; offset < bytes; offset += 4)
      record.body.push_back(pack_word(data, offset));
    record.last_keep = keep_of(bytes);
    for (int offset = 0; offset < bytes; offset += 4) begin
      #1 hoff_valid = 1'b1;
      hoff.session = sess_t'(session);
      hoff.seq = seq;
      hoff.len = seg_len_t'(bytes);
      hoff.beat.data = pack_word(data, offset);
      hoff.beat.last = offset + 4 >= bytes;
      hoff.beat.keep = hoff.beat.last ? keep_of(bytes) : 4'hf;
      do @(posedge clk); while (!hoff_ready);
      #1 hoff_valid = 1'b0;
      if ($urandom % 4 == 0) @(posedge clk);
    end
  endtask

  function automatic record_t event_record(input int session, input sess_evt_kind_e kind);
    record_t record;
    record.header = {4'd7, 4'd0, 8'(session), 16'd12};
    record.body = {32'(kind), 32'h5EC0_0000 + session, 32'hACC0_0000 + session};
    record.last_keep = 4'hf;
    return record;
  endfunction

  task automatic test_host_receive();
    byte frame[$];
    record_t record;
    trig_rpt_t report;
    int dropped;
    int drops_baseline;
    int drops_now;
    logic [31:0] value;
    logic [31:0] records_before;

    read_counter(HOST_BLOCK, HST_RX_RECORDS, records_before);
    read_drops(drops_baseline);
    rx_seen.delete();
    rx_expected.delete();
    write_ok('h010, 32'h0000_0010);
    rx_stall_percent = 40;

    // overload and bucket reports carry the port of the installed session
    check(
        sess_model[5].installed && sess_port_model[5] && sess_model[3].installed &&
              !sess_port_model[3] && !sess_model[FREE_SESSION].installed,
        "sessions 3 and 5 installed on ports 0 and 1, a free session not installed");
    report = random_report(0);
    report.session = 5;
    report.outcome = OUT_OVERLOAD;
    report.port = 1'b0;
    record = full_report(report);
    check(record.body[2][9], "overload report of a port 1 session");
    rx_expected.push_back(record);
    send_report(report);
    report.outcome = OUT_POSSIBLE_DUP;
    rx_expected.push_back(full_report(report));
    send_report(report);
    report.session = 3;
    report.outcome = OUT_EXACT_FULL;
    report.port = 1'b1;
    record = full_report(report);
    check(!record.body[2][9], "bucket report of a port 0 session");
    rx_expected.push_back(record);
    send_report(report);
    report.session = FREE_SESSION;
    report.outcome = OUT_OVERLOAD;
    record = full_report(report);
    check(!record.body[2][9], "overload report of a session not installed");
    rx_expected.push_back(record);
    send_report(report);

    // every record type, random backpressure
    for (int round = 0; round < 6; round++) begin
      fork
        begin
          byte feed_frame[$];
          random_frame(feed_frame, urand(64, 300));
          rx_expected.push_back(raw_record(1, 0, feed_frame));
          send_raw(0, 0, feed_frame, 0);
          random_frame(feed_frame, urand(64, 100));
          send_raw(0, 0, feed_frame, 1);
        end
        begin
          byte feed_frame[$];
          random_frame(feed_frame, urand(64, 300));
          rx_expected.push_back(raw_record(1, 1, feed_frame));
          send_raw(0, 1, feed_frame, 0);
        end
        begin
          byte port_frame[$];
          random_frame(port_frame, urand(64, 200));
          rx_expected.push_back(raw_record(2, 0, port_frame));
          send_raw(1, 0, port_frame, 0);
          random_frame(port_frame, urand(64, 200));
          rx_expected.push_back(raw_record(2, 1, port_frame));
          send_raw(1, 1, port_frame, 0);
        end
        begin
          record_t payload_record;
          send_payload(urand(0, LAST_SESSION), $urandom, urand(1, 1460), payload_record);
          rx_expected.push_back(payload_record);
          send_payload(urand(0, LAST_SESSION), $urandom, urand(1, 8), payload_record);
          rx_expected.push_back(payload_record);
        end
        begin
          trig_rpt_t trigger;
          abort_rpt_t abort_report;
          record_t report_record;
          trigger = random_report(0);
          rx_expected.push_back(full_report(trigger));
          send_report(trigger);
          trigger = random_report(1);
          rx_expected.push_back(full_report(trigger));
          send_report(trigger);
          abort_report.id = {$urandom, $urandom};
          abort_report.session = sess_t'(urand(0, 63));
          abort_report.port = 1'($urandom);
          abort_report.feed = 1'($urandom);
          abort_report.reason = ABORT_VERDICT;
          abort_report.vrd_reason = VRD_FCS;
          abort_report.seq = $urandom;
          abort_report.ts_order = {$urandom, $urandom};
          report_record.header = {4'd6, 4'd0, 8'(abort_report.session), 16'd24};
          report_record.body = {
            abort_report.id[63:32],
            abort_report.id[31:0],
            32'(abort_report.reason) | (32'(abort_report.vrd_reason) << 4) |
                (32'(abort_report.feed) << 8) | (32'(abort_report.port) << 9),
            abort_report.seq,
            abort_report.ts_order[63:32],
            abort_report.ts_order[31:0]
          };
          report_record.last_keep = 4'hf;
          rx_expected.push_back(report_record);
          send_abort(abort_report);
        end
        begin
          send_event(0, 12, SEV_FIN);
          rx_expected.push_back(event_record(12, SEV_FIN));
          send_event(2, FREE_SESSION + 1, SEV_WND_BACK);
          rx_expected.push_back(event_record(FREE_SESSION + 1, SEV_WND_BACK));
        end
        begin
          send_event(1, HIGH_SESSION + round, SEV_RTO_HALT);
          rx_expected.push_back(event_record(HIGH_SESSION + round, SEV_RTO_HALT));
        end
        begin
          record_t unacked_record;
          send_unacked(urand(0, LAST_SESSION), $urandom, urand(1, 1460), unacked_record);
          rx_expected.push_back(unacked_record);
          send_unacked(urand(0, LAST_SESSION), $urandom, urand(1, 7), unacked_record);
          rx_expected.push_back(unacked_record);
        end
      join
    end
    repeat (3000) @(posedge clk);
    match_records(rx_expected, dropped);
    read_drops(drops_now);
    check(drops_now - drops_baseline == dropped, $sformatf(
          "drops counted, %0d seen and %0d counted", dropped, drops_now - drops_baseline));
    rx_seen.delete();
    rx_expected.delete();

    // compact sent reports and sent reports switched off
    write_ok('h010, 32'h0000_0030);
    report = random_report(1);
    record.header = {4'd5, 4'(report.feed), 8'(report.session), 16'd16};
    record.body = {
      report.id[63:32], report.id[31:0], report.seq, report.ts_order[31:0] - report.ts_arrival[31:0]
    };
    record.last_keep = 4'hf;
    send_report(report);
    write_ok('h010, 32'h0000_0000);
    send_report(random_report(1));
    report = random_report(0);
    send_report(report);
    wait_rx_records(2);
    repeat (30) @(posedge clk);
    check(rx_seen.size() == 2, "sent report off makes no record");
    check(same_record(rx_seen[0], record), "compact report");
    check(same_record(rx_seen[1], full_report(report)), "unsent report with sent reports off");
    rx_seen.delete();
    write_ok('h010, 32'h0000_0010);

    // unsent reports overtake queued raw frames
    #1 rx_stall_percent = 100;
    repeat (3) begin
      random_frame(frame, 120);
      rx_expected.push_back(raw_record(1, 0, frame));
      send_raw(0, 0, frame, 0);
    end
    repeat (5) @(posedge clk);
    report = random_report(0);
    send_report(report);
    record = full_report(report);
    report = random_report(0);
    send_report(report);
    repeat (5) @(posedge clk);
    #1 rx_stall_percent = 0;
    wait_rx_records(5);
    check(same_record(rx_seen[0], rx_expected[0]), "record already on the stream goes first");
    check(same_record(rx_seen[1], record), "unsent report ahead of raw frames");
    check(same_record(rx_seen[2], full_report(report)), "second unsent report next");
    check(same_record(rx_seen[3], rx_expected[1]) && same_record(rx_seen[4], rx_expected[2]),
          "raw frames after the reports");
    rx_seen.delete();
    rx_expected.delete();
    write_ok('h018, 32'hff);

    // host stalled: raw frames and sent reports drop and are counted, unsent ones never
    write_ok('h018, 32'hff);
    read_drops(drops_baseline);
    #1 rx_stall_percent = 100;
    for (int i = 0; i < 20; i++) begin
      random_frame(frame, urand(200, 400));
      rx_expected.push_back(raw_record(2, 1, frame));
      send_raw(1, 1, frame, 0);
    end
    for (int i = 0; i < 20; i++) begin
      report = random_report(1);
      report.session = sess_t'(LAST_SESSION);
      rx_expected.push_back(full_report(report));
      send_report(report);
    end
    fork
      begin
        for (int i = 0; i < 20; i++) begin
          report = random_report(0);
          report.session = sess_t'(urand(0, LAST_SESSION - 1));
          rx_expected.push_back(full_report(report));
          send_report(report);
        end
      end
      begin
        repeat (200) @(posedge clk);
        #1 rx_stall_percent = 30;
      end
    join
    repeat (3000) @(posedge clk);
    begin
      int unsent_seen = 0;
      foreach (rx_seen[i]) begin
        if (rx_seen[i].header[31:28] == 4'd4 && rx_seen[i].body[2][3:0] != 4'd0) unsent_seen++;
      end
      check(unsent_seen == 20, $sformatf("every unsent report delivered, %0d", unsent_seen));
    end
    match_records(rx_expected, dropped);
    check(dropped > 0, "the stalled host made the fifos drop");
    read_drops(drops_now);
    check(drops_now - drops_baseline == dropped, $sformatf(
          "drops counted per reason, %0d seen and %0d counted", dropped, drops_now - drops_baseline
          ));
    read_expect('h018, 32'h0000_0008, "HRX_DROP set");
    write_ok('h018, 32'hff);
    rx_seen.delete();
    rx_expected.delete();

    // host stopped with the priority fifo full: sent reports keep flowing and
    // drop whole, events and unacknowledged data wait and are never lost
    begin
      int events_sent;
      int unacked_sent;
      logic [31:0] sent_drops_before;
      logic [31:0] sent_drops_after;
      bit events_waited;
      read_counter(HOST_BLOCK, HST_RX_DROP_SENT, sent_drops_before);
      #1 rx_stall_percent = 100;
      events_sent   = 0;
      unacked_sent  = 0;
      events_waited = 0;
      fork
        begin
          for (int i = 0; i < 24; i++) begin
            send_event(i % NUM_SEV_SOURCES, i % NUM_SESSIONS, SEV_WND_BACK);
            rx_expected.push_back(event_record(i % NUM_SESSIONS, SEV_WND_BACK));
            events_sent++;
          end
        end
        begin
          for (int i = 0; i < 6; i++) begin
            record_t unacked_record;
            send_unacked(i, 32'h1000 * i, 1460, unacked_record);
            rx_expected.push_back(unacked_record);
            unacked_sent++;
          end
        end
        begin
          repeat (100) @(posedge clk);
          check(events_sent < 24, "events wait while the host is stopped");
          for (int i = 0; i < 20; i++) begin
            report = random_report(1);
            rx_expected.push_back(full_report(report));
            events_waited |= |sess_evt_valid;
            send_report(report);
          end
          check(events_waited, "events were waiting while sent reports were taken");
          repeat (200) @(posedge clk);
          #1 rx_stall_percent = 30;
        end
      join
      repeat (3000) @(posedge clk);
      check(events_sent == 24 && unacked_sent == 6, "every event and segment accepted");
      match_records(rx_expected, dropped);
      read_counter(HOST_BLOCK, HST_RX_DROP_SENT, sent_drops_after);
      check(dropped > 0 && int'(sent_drops_after - sent_drops_before) == dropped, $sformatf(
            "sent reports dropped whole and counted, %0d seen and %0d counted",
            dropped,
            sent_drops_after - sent_drops_before
            ));
      read_expect('h018, 32'h0000_0008 | 32'h0000_0004, "HRX_DROP and SESSION_EVENT set");
      write_ok('h018, 32'hff);
    end

    read_counter(HOST_BLOCK, HST_RX_RECORDS, value);
    check(value > records_before, "records counted");
    rx_seen.delete();
    rx_expected.delete();
    #1 rx_stall_percent = 20;
  endtask

  // ---------------------------------------------------------------------------
  // host transmit staging

  typedef struct {
    int  port;
    byte frame[$];
  } raw_expect_t;

  typedef struct {
    int  session;
    int  port;
    byte data[$];
  } seg_expect_t;

  raw_expect_t raw_expected[$];
  seg_expect_t seg_expected[$];
  int raw_received;
  int seg_received;
  hseg_free_t free_queue[$];
  bit mac_busy_hold;

  task automatic send_htx(input logic [31:0] header, input byte data[$], input int words_override,
                          input bit bad_keep);
    int words = (data.size() + 3) / 4;
    if (words_override >= 0) words = words_override;
    #1 htx_tvalid = 1'b1;
    htx_tdata = header;
    htx_tkeep = 4'hf;
    htx_tlast = words == 0;
    do @(posedge clk); while (!htx_tready);
    for (int w = 0; w < words; w++) begin
      #1 htx_tvalid = 1'b0;
      if ($urandom % 4 == 0) @(posedge clk);
      #1 htx_tvalid = 1'b1;
      htx_tdata = pack_word(data, 4 * w);
      htx_tlast = w == words - 1;
      htx_tkeep = htx_tlast ? keep_of(data.size()) : 4'hf;
      if (bad_keep && w == 0) htx_tkeep = words == 1 ? 4'h5 : 4'h7;
      do @(posedge clk); while (!htx_tready);
    end
    #1 htx_tvalid = 1'b0;
    htx_tlast = 1'b0;
  endtask

  function automatic logic [15:0] reference_sum(input byte data[$]);
    logic [31:0] sum = 0;
    for (int i = 0; i < data.size(); i += 2) begin
      sum += 32'({data[i], i + 1 < data.size() ? data[i+1] : 8'h00});
    end
    while (sum > 32'hffff) sum = (sum & 32'hffff) + (sum >> 16);
    return 16'(sum);
  endfunction

  // the order builder reads a staged slot, the scheduler frees it later
  hseg_t staged_taken[NUM_PORTS][$];
  seg_expect_t staged_expect[NUM_PORTS][$];

  always @(posedge clk) begin
    if (rst_n && hseg_valid && hseg_ready) begin
      seg_expect_t expected;
      check(seg_expected.size() > 0, "staged segment was expected");
      expected = seg_expected.pop_front();
      check(
          hseg.session == sess_t'(expected.session) && hseg.port == 1'(expected.port) &&
            hseg.len == seg_len_t'(expected.data.size()),
          "staged segment descriptor");
      check(hseg.psum == reference_sum(expected.data), $sformatf(
            "payload sum %04h, reference %04h", hseg.psum, reference_sum(expected.data)));
      staged_taken[hseg.port].push_back(hseg);
      staged_expect[hseg.port].push_back(expected);
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_builder
    initial begin
      forever begin
        @(posedge clk);
        if (staged_taken[p].size() > 0) begin
          hseg_t taken;
          seg_expect_t expected;
          logic [31:0] word;
          taken = staged_taken[p].pop_front();
          expected = staged_expect[p].pop_front();
          repeat (urand(0, 10)) @(posedge clk);
          for (int w = 0; w < (expected.data.size() + 3) / 4; w++) begin
            #1 hseg_rd_valid[p] = 1'b1;
            hseg_rd_slot[p] = taken.slot;
            hseg_rd_addr[p] = HSEG_WORD_W'(w);
            @(posedge clk);
            #1 hseg_rd_valid[p] = 1'b0;
            @(posedge clk);
            word = hseg_rd_data[p];
            for (int lane = 0; lane < 4; lane++) begin
              if (4 * w + lane < expected.data.size()) begin
                check(word[8*lane+:8] == expected.data[4*w+lane], "staged payload byte");
              end
            end
          end
          repeat (urand(0, 30)) @(posedge clk);
          free_queue.push_back('{taken.port, taken.slot});
          seg_received++;
        end
      end
    end
  end

  always @(posedge clk) begin
    #1 hseg_ready = $urandom % 3 != 0;
    hseg_free_valid = free_queue.size() > 0 && rst_n;
    if (hseg_free_valid) hseg_free = free_queue.pop_front();
  end

  // each port's mac takes a raw frame after a random wait, then a beat a cycle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mac
    initial begin
      forever begin
        @(posedge clk);
        if (rst_n && raw_tx_valid[p] && $urandom % 8 == 0 && !mac_busy_hold) begin
          raw_expect_t expected;
          int index;
          int beats;
          index = -1;
          beats = 0;
          foreach (raw_expected[i]) begin
            if (raw_expected[i].port == p) begin
              index = i;
              break;
            end
          end
          check(index >= 0, "raw frame was expected on this port");
          expected = raw_expected[index];
          raw_expected.delete(index);
          check(int'(raw_tx_len[p]) == expected.frame.size(), "raw frame length");
          #1 grant_valid[p] = 1'b1;
          grant[p].class_id = CLS_RAW;
          @(posedge clk);
          #1 grant_valid[p] = 1'b0;
          raw_pay_ready[p] = 1'b1;
          do begin
            @(posedge clk);
            if (raw_pay_valid[p]) begin
              for (int lane = 0; lane < 4; lane++) begin
                if (4 * beats + lane < expected.frame.size()) begin
                  check(raw_pay[p].data[8*lane+:8] == expected.frame[4*beats+lane],
                        "raw frame byte");
                end
              end
              check(raw_pay[p].last == (4 * beats + 4 >= expected.frame.size()), $sformatf(
                    "raw last, beat %0d of a %0d byte frame", beats, expected.frame.size()));
              if (raw_pay[p].last) begin
                check(raw_pay[p].keep == keep_of(expected.frame.size()), "raw keep");
              end
              beats++;
            end else begin
              check(beats == 0, "raw frame delivers a beat a cycle once started");
            end
          end while (!(raw_pay_valid[p] && raw_pay[p].last));
          #1 raw_pay_ready[p] = 1'b0;
          raw_received++;
        end
      end
    end
  end

  task automatic test_host_transmit();
    byte data[$];
    logic [31:0] baseline[9];
    logic [31:0] value;
    int raw_sent = 0;
    int seg_sent = 0;
    int bad_expected[9];

    write_ok('h018, 32'hff);
    foreach (baseline[i]) read_counter(HOST_BLOCK, i, baseline[i]);
    foreach (bad_expected[i]) bad_expected[i] = 0;
    raw_received = 0;
    seg_received = 0;

    for (int i = 0; i < 40; i++) begin
      int choice = urand(0, 9);
      case (choice)
        0, 1, 2: begin
          random_frame(data, urand(14, 1518));
          raw_expected.push_back('{i % 2, data});
          send_htx({4'd2, 4'd0, 8'(i % 2), 16'(data.size())}, data, -1, 0);
          raw_sent++;
        end
        3, 4, 5: begin
          int session = i % 2 == 0 ? 3 : 5;
          int mss = session == 3 ? 1200 : 600;
          random_frame(data, urand(1, mss));
          seg_expected.push_back('{session, session == 3 ? 0 : 1, data});
          send_htx({4'd3, 4'($urandom), 8'(session), 16'(data.size())}, data, -1, 0);
          seg_sent++;
        end
        6: begin
          random_frame(data, urand(14, 100));
          case (urand(
              0, 2
          ))
            0: send_htx({4'd1, 4'd0, 8'd0, 16'(data.size())}, data, -1, 0);
            1: send_htx({4'd2, 4'd0, 8'd2, 16'(data.size())}, data, -1, 0);
            default: send_htx({4'd9, 4'd0, 8'd0, 16'(data.size())}, data, -1, 0);
          endcase
          bad_expected[HST_TX_BAD_TYPE]++;
        end
        7: begin
          random_frame(data, urand(20, 100));
          case (urand(
              0, 4
          ))
            0: send_htx({4'd2, 4'd0, 8'd0, 16'(data.size() + 4)}, data, -1, 0);
            1: send_htx({4'd2, 4'd0, 8'd1, 16'd10}, data[0:9], -1, 0);
            2: send_htx({4'd3, 4'd0, 8'd5, 16'd601}, data, 151, 0);
            3: send_htx({4'd3, 4'd0, 8'd3, 16'd0}, data, 0, 0);
            default: send_htx({4'd3, 4'd0, 8'd3, 16'(data.size() - 1)}, data, -1, 0);
          endcase
          bad_expected[HST_TX_BAD_LENGTH]++;
        end
        8: begin
          random_frame(data, urand(20, 100));
          send_htx({4'd2, 4'd0, 8'(i % 2), 16'(data.size())}, data, -1, 1);
          bad_expected[HST_TX_BAD_KEEP]++;
        end
        default: begin
          random_frame(data, urand(1, 100));
          send_htx({4'd3, 4'd0, 8'(urand(0, 1) == 0 ? 20 : 64), 16'(data.size())}, data, -1, 0);
          bad_expected[HST_TX_BAD_SESSION]++;
        end
      endcase
    end

    begin
      int waited = 0;
      while (raw_received < raw_sent || seg_received < seg_sent) begin
        @(posedge clk);
        waited++;
        check(waited < 50000, $sformatf(
              "host transmit outputs, raw %0d/%0d seg %0d/%0d",
              raw_received,
              raw_sent,
              seg_received,
              seg_sent
              ));
      end
    end
    repeat (10) @(posedge clk);
    read_counter(HOST_BLOCK, HST_TX_RECORDS, value);
    check(value - baseline[HST_TX_RECORDS] == 32'(raw_sent + seg_sent), "records accepted counted");
    for (int r = HST_TX_BAD_TYPE; r <= HST_TX_BAD_SESSION; r++) begin
      read_counter(HOST_BLOCK, r, value);
      check(value - baseline[r] == 32'(bad_expected[r]), $sformatf(
            "refusals of reason %0d: %0d, expected %0d", r, value - baseline[r], bad_expected[r]));
    end
    if (bad_expected[HST_TX_BAD_TYPE] + bad_expected[HST_TX_BAD_LENGTH] +
        bad_expected[HST_TX_BAD_KEEP] + bad_expected[HST_TX_BAD_SESSION] > 0) begin
      read_expect('h018, 32'h10, "HTX_BAD set");
      read_expect('h014, 32'h0000_0105, "STATUS.ERROR on a refused record");
      write_ok('h018, 32'h10);
    end

    // staging full: every slot of port 0 busy and the raw buffer held
    #1 mac_busy_hold = 1'b1;
    random_frame(data, 100);
    raw_expected.push_back('{0, data});
    send_htx({4'd2, 4'd0, 8'd0, 16'(data.size())}, data, -1, 0);
    fork
      begin
        random_frame(data, 60);
        raw_expected.push_back('{0, data});
        send_htx({4'd2, 4'd0, 8'd0, 16'(data.size())}, data, -1, 0);
      end
      begin
        repeat (40) @(posedge clk);
        check(!htx_tready, "no raw staging room holds the stream");
        #1 mac_busy_hold = 1'b0;
      end
    join
    begin
      int waited = 0;
      while (raw_expected.size() > 0) begin
        @(posedge clk);
        check(++waited < 20000, "held raw frames sent");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // risk check: CTRL bits, the risk window, counters and report reasons

  localparam int RISK_BASE = 'h4000;

  // CTRL.RISK_KILL is out by the write response of the CTRL write
  task automatic test_risk_ctrl();
    logic [1:0] resp;
    check(!cfg.risk_en && !cfg.risk_kill, "risk bits clear after reset");
    write_ok('h010, 32'h0000_0070);
    check(cfg.risk_en && !cfg.risk_kill && cfg.sent_rpt_en && cfg.compact_rpt, "RISK_EN exported");
    for (int round = 0; round < 2; round++) begin
      logic [31:0] value;
      value = round == 0 ? 32'h0000_00F0 : 32'h0000_0070;
      fork
        axi_write('h010, value, 4'hf, resp);
        begin
          @(posedge clk iff bvalid);
          check(cfg.risk_kill == value[7], "RISK_KILL out by the write response");
        end
      join
      check(resp == OKAY, "CTRL write answers OKAY");
    end
    axi_write('h010, 32'h0000_00F0, 4'b0001, resp);
    check(resp == OKAY && cfg.risk_kill && cfg.risk_en, "RISK_KILL set by a byte write");
    axi_write('h010, 32'hFFFF_FF0F, 4'b1110, resp);
    check(resp == OKAY && cfg.risk_kill && cfg.risk_en, "upper bytes leave the risk bits");
    read_expect('h010, 32'h0000_00F0, "CTRL reads the risk bits");
    write_ok('h010, 32'h0000_0030);
    check(!cfg.risk_en && !cfg.risk_kill, "risk bits cleared");
  endtask

  // every access that reaches the unit, in order
  task automatic expect_forwarded(input int first, input bit write, input int offset,
                                  input logic [31:0] data, input string what);
    check(risk_seen.size() > first, {what, ": forwarded"});
    check(
        risk_seen[first].write == write && int'(risk_seen[first].addr) == offset &&
              (!write || risk_seen[first].wdata == data),
        $sformatf(
        "%s: request %0d/%03h/%08h",
        what,
        risk_seen[first].write,
        risk_seen[first].addr,
        risk_seen[first].wdata
        ));
  endtask

  task automatic risk_refused(input int offset, input logic [31:0] data, input logic [3:0] strb,
                              input logic [1:0] expected, input string what);
    logic [1:0] resp;
    int seen = risk_seen.size();
    axi_write(RISK_BASE + offset, data, strb, resp);
    check(resp == expected && risk_seen.size() == seen, {what, ": refused, nothing forwarded"});
  endtask

  task automatic test_risk_window();
    logic [31:0] value;
    logic [31:0] data;
    logic [1:0] resp;
    int seen;
    int stage[] = '{
        'h004,
        'h008,
        'h010,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h030,
        'h034,
        'h038,
        'h040,
        'h044,
        'h048,
        'h04C,
        'h050,
        'h054
    };
    // operation 4 and 7, a session index of 64, an adjust of counter 3
    logic [31:0] unit_refused[] = '{32'h0000_0403, 32'h0000_0703, 32'h0000_0043, 32'h0000_3303};
    int unused_words[] = '{'h00C, 'h02C, 'h03C, 'h058, 'h05C, 'h200, 'h3FC};

    // staging and kill words pass through whole
    foreach (stage[i]) begin
      value = $urandom;
      seen  = risk_seen.size();
      write_ok(RISK_BASE + stage[i], value);
      check(risk_seen.size() == seen + 1, "one request for a whole-word write");
      expect_forwarded(seen, 1, stage[i], value, "staging write");
      seen = risk_seen.size();
      read_expect(RISK_BASE + stage[i] + 1, value, "staging word read back");
      expect_forwarded(seen, 0, stage[i], 'x, "staging read");
    end

    // a partial write reads the word and writes it merged
    write_ok(RISK_BASE + 'h004, 32'h1122_3344);
    seen = risk_seen.size();
    axi_write(RISK_BASE + 'h004, 32'hAABB_CCDD, 4'b0110, resp);
    check(resp == OKAY && risk_seen.size() == seen + 2, "partial write is a read and a write");
    expect_forwarded(seen, 0, 'h004, 'x, "partial write reads first");
    expect_forwarded(seen + 1, 1, 'h004, 32'h11BB_CC44, "partial write merges");
    read_expect(RISK_BASE + 'h004, 32'h11BB_CC44, "merged kill word");

    // commands, refused here or by the unit, with a descriptor of a valid class
    write_ok(RISK_BASE + 'h030, 32'h0000_0001);
    seen = risk_seen.size();
    write_ok(RISK_BASE, 32'h0000_0107);
    expect_forwarded(seen, 1, 'h000, 32'h0000_0107, "descriptor commit");
    read_expect(RISK_BASE, 32'h0000_0107, "RISK_CMD reads the last command");
    risk_refused('h000, 32'h0000_0007, 4'b0111, SLVERR, "command with a strobe clear");
    risk_refused('h000, 32'h0000_0107, 4'b0001, SLVERR, "command with three strobes clear");
    check(sess_model[3].installed && sess_model[5].installed && !sess_model[7].installed,
          "sessions 3 and 5 installed, 7 not");
    risk_refused('h000, 32'h0000_0203, 4'hf, SLVERR, "exposure write of an installed session");
    risk_refused('h000, 32'h0000_0205, 4'hf, SLVERR, "exposure write of installed session 5");
    seen = risk_seen.size();
    write_ok(RISK_BASE, 32'h0000_0207);
    expect_forwarded(seen, 1, 'h000, 32'h0000_0207, "exposure write of a free session");
    seen = risk_seen.size();
    axi_write(RISK_BASE, 32'h0000_0200 | (NUM_SESSIONS + 3), 4'hf, resp);
    check(resp == SLVERR && risk_seen.size() == seen + 1,
          "exposure write past the last session refused by the unit");
    seen = risk_seen.size();
    write_ok(RISK_BASE, 32'h0000_1303);
    expect_forwarded(seen, 1, 'h000, 32'h0000_1303, "adjust of an installed session");
    write_ok(RISK_BASE, 32'h0000_0003);
    foreach (unit_refused[i]) begin
      logic [31:0] command = unit_refused[i];
      seen = risk_seen.size();
      axi_write(RISK_BASE, command, 4'hf, resp);
      check(resp == SLVERR && risk_seen.size() == seen + 1, $sformatf(
            "command %08h refused by the unit answers SLVERR", command));
    end
    read_expect(RISK_BASE, 32'h0000_0003, "refused commands leave RISK_CMD");

    // an exposure write waits for the end of a removal
    install(HIGH_SESSION, 1, 1000);
    risk_refused('h000, 32'h0000_0200 | HIGH_SESSION, 4'hf, SLVERR,
                 "exposure write of an installed session");
    write_ok('h2000, 32'h0000_0100 | HIGH_SESSION);
    risk_refused('h000, 32'h0000_0200 | HIGH_SESSION, 4'hf, SLVERR,
                 "exposure write of a session being removed");
    send_event(0, HIGH_SESSION, SEV_REMOVED);
    repeat (3) @(posedge clk);
    sess_model[HIGH_SESSION].installed = 1'b0;
    seen = risk_seen.size();
    write_ok(RISK_BASE, 32'h0000_0200 | HIGH_SESSION);
    expect_forwarded(seen, 1, 'h000, 32'h0000_0200 | HIGH_SESSION,
                     "exposure write after the removal");
    wait_rx_records(1);
    rx_seen.delete();
    write_ok('h018, 32'hff);

    // exposure readback, E_NOTIONAL_HI held by the last E_NOTIONAL_LO read
    foreach (risk_exposure[s]) risk_exposure[s] = {$urandom, $urandom, $urandom, $urandom};
    for (int i = 0; i < 8; i++) begin
      int session = i == 0 ? 0 : i == 1 ? LAST_SESSION : urand(1, LAST_SESSION - 1);
      int base = RISK_BASE + int'(RREG_EXPOSURE_BASE) + RREG_EXPOSURE_STRIDE * session;
      read_expect(base, risk_exposure[session].buy, "E_BUY");
      read_expect(base + 4, risk_exposure[session].sell, "E_SELL");
      read_expect(base + 8, risk_exposure[session].notional[31:0], "E_NOTIONAL_LO");
      read_expect(base + 12, risk_exposure[session].notional[63:32], "E_NOTIONAL_HI");
      risk_refused(base - RISK_BASE, 32'h1, 4'hf, SLVERR, "exposure word write");
      risk_refused(base - RISK_BASE + 8, 32'h1, 4'b0001, SLVERR, "partial exposure word write");
    end

    // unused words of the window answer here and are never forwarded
    foreach (unused_words[i]) begin
      int offset = unused_words[i];
      risk_refused(offset, 32'hFFFF_FFFF, 4'hf, DECERR, $sformatf("write 0x%03h", offset));
      seen = risk_seen.size();
      axi_read(RISK_BASE + offset, data, resp);
      check(resp == DECERR && data == '0 && risk_seen.size() == seen, $sformatf(
            "read 0x%03h answers DECERR, nothing forwarded", offset));
    end

    // back to back accesses with random master delays
    repeat (20) begin
      int offset = stage[urand(0, stage.size()-1)];
      value = $urandom;
      write_ok(RISK_BASE + offset, value);
      read_expect(RISK_BASE + offset, value, "back to back staging word");
    end
  endtask

  // both ports' pulses of one counter in a cycle and every session's at once
  task automatic test_risk_counters();
    logic [31:0] start_count[NUM_BLOCKS][32];
    logic [31:0] value;
    int cycles;
    for (int b = RISK_BLOCK; b < NUM_BLOCKS; b++) begin
      for (int i = 0; i < counter_size[b]; i++) read_counter(b, i, start_count[b][i]);
    end
    cycles = urand(300, 500);
    #1 risk_stat_all_on = 1;
    repeat (cycles / 2) @(posedge clk);
    read_counter(RISK_BLOCK, PST_CHECKS, value);
    check(value > start_count[RISK_BLOCK][PST_CHECKS], "risk counter moves under pulses");
    repeat (cycles - cycles / 2) @(posedge clk);
    #1 risk_stat_all_on = 0;
    repeat (4) @(posedge clk);
    for (int b = RISK_BLOCK; b < NUM_BLOCKS; b++) begin
      for (int i = 0; i < counter_size[b]; i++) begin
        read_counter(b, i, value);
        check(value == 32'(stat_expected[b][i]), $sformatf(
              "counter 0x%03h reads %0d, expected %0d",
              counter_base[b] + 4 * i,
              value,
              stat_expected[b][i]
              ));
        check(value - start_count[b][i] >= 32'(b == RISK_BLOCK ? 2 * cycles : cycles), $sformatf(
              "counter 0x%03h took every pulse", counter_base[b] + 4 * i));
      end
    end
  endtask

  function automatic record_t abort_record(input abort_rpt_t report);
    record_t record;
    record.header = {4'd6, 4'd0, 8'(report.session), 16'd24};
    record.body = {
      report.id[63:32],
      report.id[31:0],
      32'(report.reason) | (32'(report.vrd_reason) << 4) | (32'(report.feed) << 8) |
          (32'(report.port) << 9) |
          (report.reason == ABORT_RISK ? 32'(report.risk_reason) << 12 : 32'h0),
      report.seq,
      report.ts_order[63:32],
      report.ts_order[31:0]
    };
    record.last_keep = 4'hf;
    return record;
  endfunction

  // the reason is in INFO bits 14:12 of OUT_RISK and ABORT_RISK reports only
  task automatic test_risk_reports();
    trig_rpt_t  report;
    abort_rpt_t abort_report;
    rx_seen.delete();
    rx_expected.delete();
    write_ok('h010, 32'h0000_0010);
    for (int reason = 0; reason < 8; reason++) begin
      report = random_report(0);
      report.outcome = OUT_RISK;
      report.risk_reason = risk_reason_e'(reason);
      rx_expected.push_back(full_report(report));
      check(rx_expected[$].body[2][14:12] == 3'(reason), "reason bits of an OUT_RISK report");
      send_report(report);
      report = random_report(0);
      report.outcome = outcome_e'(urand(1, 10));
      report.risk_reason = risk_reason_e'(reason);
      rx_expected.push_back(full_report(report));
      check(rx_expected[$].body[2][14:12] == 3'd0, "no reason bits in another report");
      send_report(report);
      report = random_report(1);
      report.risk_reason = risk_reason_e'(reason);
      rx_expected.push_back(full_report(report));
      send_report(report);
      repeat (20) @(posedge clk);
      abort_report.id = {$urandom, $urandom};
      abort_report.session = sess_t'(urand(0, 63));
      abort_report.port = 1'($urandom);
      abort_report.feed = 1'($urandom);
      abort_report.reason = reason % 2 == 0 ? ABORT_RISK : abort_reason_e'(urand(0, 3));
      abort_report.vrd_reason = abort_report.reason == ABORT_RISK ? VRD_GOOD : VRD_FCS;
      abort_report.risk_reason = risk_reason_e'(reason);
      abort_report.seq = $urandom;
      abort_report.ts_order = {$urandom, $urandom};
      rx_expected.push_back(abort_record(abort_report));
      send_abort(abort_report);
      repeat (20) @(posedge clk);
    end
    wait_rx_records(rx_expected.size());
    repeat (20) @(posedge clk);
    check(rx_seen.size() == rx_expected.size(), "one record per report");
    foreach (rx_expected[i]) begin
      bit found = 0;
      foreach (rx_seen[k]) found |= same_record(rx_seen[k], rx_expected[i]);
      check(found, $sformatf("report %0d with its reason bits", i));
    end
    rx_seen.delete();
    rx_expected.delete();
    write_ok('h010, 32'h0000_0030);
  endtask

  // ---------------------------------------------------------------------------
  // a reset in the middle of traffic

  task automatic test_reset_in_traffic();
    byte frame[$];
    logic [1:0] resp;
    #1 rx_stall_percent = 80;
    mac_busy_hold = 1'b1;
    fork
      begin
        random_frame(frame, 400);
        send_raw(0, 0, frame, 0);
      end
      begin
        random_frame(frame, 600);
        send_htx({4'd2, 4'd0, 8'd1, 16'(frame.size())}, frame, -1, 0);
      end
      begin
        stat_random_on = 1;
        repeat (urand(30, 90)) @(posedge clk);
      end
    join_any
    disable fork;
    stat_random_on = 0;
    drive_idle();
    raw_expected.delete();
    seg_expected.delete();
    free_queue.delete();
    foreach (staged_taken[p]) staged_taken[p].delete();
    foreach (staged_expect[p]) staged_expect[p].delete();
    foreach (sess_model[s]) sess_model[s].installed = 1'b0;
    reset_and_first_access();
    rx_seen.delete();
    mac_busy_hold = 1'b0;
    repeat (2) @(posedge clk);
    check(!hrx_tvalid && !htx_tready && raw_tx_valid == '0 && !hseg_valid,
          "streams quiet after reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(int'(cfg.port_entry_cap[p]) == (NUM_ENTRIES < 64 ? NUM_ENTRIES : 64),
            "port entry cap of the reset value after reset");
    end
    foreach (reg_table[i]) begin
      if (i % 5 == 0) read_expect(reg_table[i].addr, reg_table[i].reset, "reset value again");
    end
    for (int i = 0; i < 9; i++) read_expect(counter_base[HOST_BLOCK] + 4 * i, 0, "host counter");
    finish_init();
    axi_write('h2000, 32'h103, 4'hf, resp);
    check(resp == SLVERR, "sessions uninstalled by reset");
    #1 rx_stall_percent = 20;
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checks = 0;
    errors = 0;
    rx_stall_percent = 20;
    stat_random_on = 0;
    risk_stat_all_on = 0;
    risk_seen.delete();
    risk_done_cycle = 0;
    foreach (risk_exposure[s]) risk_exposure[s] = '0;
    mac_busy_hold = 0;
    raw_received  = 0;
    seg_received  = 0;
    tpl_requests  = 0;
    foreach (sess_model[s]) sess_model[s] = '0;
    sess_port_model = '0;
    build_reg_table();
    drive_idle();
    rst_n = 1'b0;

    $display("[%0d] reset_and_first_access()", cycle);
    reset_and_first_access();
    $display("[%0d] test_register_map()", cycle);
    test_register_map();
    $display("[%0d] finish_init()", cycle);
    finish_init();
    $display("[%0d] test_entry_limits()", cycle);
    test_entry_limits();
    $display("[%0d] test_cfg_export()", cycle);
    test_cfg_export();
    $display("[%0d] test_quantum_zero()", cycle);
    test_quantum_zero();
    $display("[%0d] test_commands()", cycle);
    test_commands();
    $display("[%0d] test_install_limits()", cycle);
    test_install_limits();
    $display("[%0d] test_templates()", cycle);
    test_templates();
    $display("[%0d] test_remove_race()", cycle);
    test_remove_race();
    $display("[%0d] test_readback()", cycle);
    test_readback();
    $display("[%0d] test_risk_ctrl()", cycle);
    test_risk_ctrl();
    $display("[%0d] test_risk_window()", cycle);
    test_risk_window();
    $display("[%0d] test_ns_counter()", cycle);
    test_ns_counter();
    $display("[%0d] test_counters()", cycle);
    test_counters();
    $display("[%0d] test_risk_counters()", cycle);
    test_risk_counters();
    $display("[%0d] test_interrupts()", cycle);
    test_interrupts();
    $display("[%0d] test_host_receive()", cycle);
    test_host_receive();
    $display("[%0d] test_risk_reports()", cycle);
    test_risk_reports();
    $display("[%0d] test_host_transmit()", cycle);
    test_host_transmit();
    $display("[%0d] test_reset_in_traffic()", cycle);
    test_reset_in_traffic();
    $display("[%0d] install(3, 0, 1200)", cycle);
    install(3, 0, 1200);
    $display("[%0d] install(5, 1, 600)", cycle);
    install(5, 1, 600);
    $display("[%0d] test_host_transmit()", cycle);
    test_host_transmit();
    $display("[%0d] test_counters()", cycle);
    test_counters();

    if (errors == 0 && checks > 1000) begin
      $display("PASS tb_gsk_host_if: %0d checks in %0d cycles", checks, cycle);
    end else begin
      $fatal(1, "FAIL tb_gsk_host_if: %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule

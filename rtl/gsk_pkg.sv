package gsk_pkg;

  // sizes
  localparam int NUM_FEEDS = 2;
  localparam int NUM_PORTS = 2;
  localparam int XGMII_DW = 32;
  localparam int XGMII_CW = 4;
  localparam int AXIL_AW = 18;

`ifdef GSK_FORMAL_SIZES
  localparam int NUM_SESSIONS = 2;
  localparam int SESS_W = 1;
`elsif GSK_LAYOUT_SIZES
  localparam int NUM_SESSIONS = 16;
  localparam int SESS_W = 4;
`else
  localparam int NUM_SESSIONS = 64;
  localparam int SESS_W = 6;
`endif
`ifdef GSK_FORMAL_SIZES
  localparam int NUM_ENTRIES = 4;
  localparam int ENTRY_W = 2;
`elsif GSK_LAYOUT_SIZES
  localparam int NUM_ENTRIES = 16;
  localparam int ENTRY_W = 4;
`else
  localparam int NUM_ENTRIES = 64;
  localparam int ENTRY_W = 6;
`endif
  localparam int NUM_GROUPS = 64;
  localparam int GROUP_W = 6;
  localparam int NUM_TEMPLATES = 128;
  localparam int TPL_W = 7;
  localparam int TPL_BYTES = 256;
  localparam int TPL_LEN_W = 9;
  localparam int NUM_SLOTS = 4;
  localparam int PATCH_W = 64;
  localparam int PATCH_CNT_W = 3;
  localparam int MAX_TRAIL_BYTES = 32;

  localparam int CYC_W = 24;
  localparam int TS_W = 64;
  localparam int SEQ_W = 32;
  localparam int SEG_LEN_W = 11;
  localparam int MAX_SEG_BYTES = 1460;

  // dedup arrays
  localparam int BLOOM_SETS = 3;
  localparam int BLOOM_PARTS = 4;
  localparam int BLOOM_ROWS = 256;
  localparam int BLOOM_ROW_BITS = 128;
  localparam int BLOOM_IDX_W = 15;
  localparam int GEN_INSERTS = 4096;
  localparam int GEN_TAG_W = 2;
  localparam int EXACT_BANKS = 2;
  localparam int EXACT_BUCKETS = 2048;
  localparam int EXACT_BUCKET_W = 11;
  localparam int EXACT_WAYS = 4;

  // retransmit buffer
`ifdef GSK_FORMAL_SIZES
  localparam int NUM_BLOCKS = 4;
  localparam int BLOCK_W = 2;
`elsif GSK_LAYOUT_SIZES
  localparam int NUM_BLOCKS = 512;
  localparam int BLOCK_W = 9;
`else
  localparam int NUM_BLOCKS = 2048;
  localparam int BLOCK_W = 11;
`endif
  localparam int BLOCK_BYTES = 64;
  localparam int BLOCK_CNT_W = 12;
  localparam int SEG_DESC_BYTES = 16;

  // host segments staged per port
  localparam int HSEG_SLOTS = 4;
  localparam int HSEG_SLOT_W = 2;
  localparam int HSEG_WORD_W = 9;

  // stream and header constants
  localparam int ETH_HDR_BYTES = 14;
  localparam int VLAN_TAG_BYTES = 4;
  localparam int IP_HDR_BYTES = 20;
  localparam int UDP_HDR_BYTES = 8;
  localparam int TCP_HDR_BYTES = 20;
  localparam int TRIG_FIXED_BYTES = 12;

  typedef logic [63:0] trig_id_t;
  typedef logic [SESS_W-1:0] sess_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [TPL_W-1:0] tpl_t;
  typedef logic [CYC_W-1:0] cyc_t;
  typedef logic [TS_W-1:0] ts_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SEG_LEN_W-1:0] seg_len_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [BLOCK_CNT_W-1:0] block_cnt_t;
  typedef logic [GEN_TAG_W-1:0] gen_tag_t;
  typedef logic [15:0] csum_t;
  typedef logic [47:0] mac_addr_t;
  typedef logic [31:0] ip_addr_t;
  typedef logic [NUM_SLOTS-1:0][PATCH_W-1:0] patches_t;

  // feed verdict reasons
  typedef enum logic [3:0] {
    VRD_GOOD     = 4'd0,
    VRD_FCS      = 4'd1,
    VRD_ERR_CHAR = 4'd2,
    VRD_PREAMBLE = 4'd3,
    VRD_TRUNC    = 4'd4,
    VRD_LONG     = 4'd5,
    VRD_LEN      = 4'd6,
    VRD_UDP_CSUM = 4'd7,
    VRD_RESET    = 4'd8
  } vrd_reason_e;

  // outcome of a first copy as reported to the host
  typedef enum logic [3:0] {
    OUT_SENT         = 4'd0,
    OUT_MALFORMED    = 4'd1,
    OUT_NO_SESSION   = 4'd2,
    OUT_TPL_DISABLED = 4'd3,
    OUT_STALE        = 4'd4,
    OUT_BACKLOG      = 4'd5,
    OUT_CLOSING      = 4'd6,
    OUT_REMOVED      = 4'd7,
    OUT_OVERLOAD     = 4'd8,
    OUT_EXACT_FULL   = 4'd9,
    OUT_POSSIBLE_DUP = 4'd10,
    OUT_RISK         = 4'd11
  } outcome_e;

  // reject reasons, a lower code takes precedence
  typedef enum logic [2:0] {
    RISK_NONE           = 3'd0,
    RISK_KILL           = 3'd1,
    RISK_FIELDS         = 3'd2,
    RISK_BAND           = 3'd3,
    RISK_ORDER_QTY      = 3'd4,
    RISK_ORDER_NOTIONAL = 3'd5,
    RISK_OPEN_QTY       = 3'd6,
    RISK_OPEN_NOTIONAL  = 3'd7
  } risk_reason_e;

  // what the scheduler tells the dedup front about an entry
  typedef enum logic [2:0] {
    DONE_SENT   = 3'd0,
    DONE_RETIRE = 3'd1,
    DONE_UNLINK = 3'd2,
    DONE_ABORT  = 3'd3
  } done_kind_e;

  typedef enum logic [2:0] {
    ABORT_VERDICT  = 3'd0,
    ABORT_LATE     = 3'd1,
    ABORT_UNDERRUN = 3'd2,
    ABORT_REMOVE   = 3'd3,
    ABORT_RISK     = 3'd4
  } abort_reason_e;

  // transmit classes, in DWRR order
  typedef enum logic [1:0] {
    CLS_NEW  = 2'd0,
    CLS_RETX = 2'd1,
    CLS_ACK  = 2'd2,
    CLS_RAW  = 2'd3
  } tx_class_e;
  localparam int NUM_CLASSES = 4;

  typedef enum logic [2:0] {
    SEV_SYN      = 3'd0,
    SEV_FIN      = 3'd1,
    SEV_RST      = 3'd2,
    SEV_RTO_HALT = 3'd3,
    SEV_REMOVED  = 3'd4,
    SEV_WND_BACK = 3'd5
  } sess_evt_kind_e;

  typedef enum logic [1:0] {
    SCMD_INSTALL = 2'd0,
    SCMD_REMOVE  = 2'd1
  } sess_op_e;

  // tcp flag bits as they sit in the header
  localparam int TCP_FIN = 0;
  localparam int TCP_SYN = 1;
  localparam int TCP_RST = 2;
  localparam int TCP_PSH = 3;
  localparam int TCP_ACK = 4;
  localparam int TCP_URG = 5;

  // ---------------------------------------------------------------------------
  // configuration exported by the host interface

  typedef struct packed {
    ip_addr_t             ip;
    logic [15:0]          udp_port;
    logic [NUM_FEEDS-1:0] feed_en;
  } group_t;

  typedef struct packed {
    logic        tag_required;
    logic        untagged_ok;
    logic [11:0] vlan_id;
  } feed_vlan_t;

  typedef struct packed {
    logic        tag_en;
    logic [2:0]  pcp;
    logic [11:0] vlan_id;
  } port_vlan_t;

  typedef struct packed {
    logic                                        enable;
    logic                                        spec_en;
    logic                                        risk_en;
    logic                                        risk_kill;
    logic [NUM_FEEDS-1:0]                        raw_fwd_feed;
    logic                                        sent_rpt_en;
    logic                                        compact_rpt;
    feed_vlan_t [NUM_FEEDS-1:0]                  feed_vlan;
    mac_addr_t [NUM_PORTS-1:0]                   local_mac;
    mac_addr_t [NUM_PORTS-1:0]                   next_hop_mac;
    ip_addr_t [NUM_PORTS-1:0]                    local_ip;
    port_vlan_t [NUM_PORTS-1:0]                  port_vlan;
    logic [7:0]                                  ip_ttl;
    logic [31:0]                                 gen_period;
    logic [NUM_PORTS-1:0][ENTRY_W:0]             port_entry_cap;
    logic [ENTRY_W-1:0]                          entry_reserve;
    logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][11:0] quantum;
  } cfg_t;

  // session install fields, one copy broadcast to every unit that keeps some
  typedef struct packed {
    logic             port;
    logic [15:0]      local_port;
    ip_addr_t         remote_ip;
    logic [15:0]      remote_port;
    seq_t             snd_una;
    seq_t             snd_nxt;
    logic [15:0]      snd_wnd_raw;
    logic [3:0]       snd_wscale;
    logic [3:0]       rcv_wscale;
    seq_t             rcv_nxt;
    logic [15:0]      rcv_wnd_raw;
    logic [15:0]      mss;
    logic [7:0]       token_rate;
    logic [7:0]       token_burst;
    cyc_t             deadline;
    logic [15:0]      rto_init;
    logic [15:0]      rto_max;
    logic [3:0]       retry_limit;
    logic [ENTRY_W:0] entry_cap;
    block_cnt_t       block_cap;
  } sess_cfg_t;

  typedef struct packed {
    sess_op_e  op;
    sess_t     session;
    sess_cfg_t cfg;
  } sess_cmd_t;

  // generic register bus from the host interface to a unit with RAM state
  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
  } cfg_req_t;

  typedef struct packed {
    logic        err;
    logic [31:0] rdata;
  } cfg_rsp_t;

  // ---------------------------------------------------------------------------
  // feed receive to dedup

  typedef struct packed {
    trig_id_t               id;
    sess_t                  session;
    tpl_t                   tpl;
    logic [PATCH_CNT_W-1:0] patch_cnt;
    logic                   malformed;
    ts_t                    ts_arrival;
    cyc_t                   start_cyc;
    cyc_t                   verdict_cyc;
  } trig_hdr_t;

  typedef struct packed {
    logic        good;
    vrd_reason_e reason;
  } verdict_t;

  // one word of a frame forwarded raw, bad is valid with last
  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
    logic        bad;
  } raw_beat_t;

  // ---------------------------------------------------------------------------
  // dedup to scheduler

  typedef struct packed {
    entry_t entry;
    sess_t  session;
  } enq_t;

  typedef struct packed {
    logic        present;
    logic        fields_in;
    logic        vrd_known;
    logic        vrd_good;
    vrd_reason_e vrd_reason;
  } copy_status_t;

  // live state of an in-flight entry, as the scheduler sees it; the session,
  // template and count are those of the active copy
  typedef struct packed {
    logic                         busy;
    logic                         dead;
    logic                         exact_pend;
    logic                         active_copy;
    copy_status_t [NUM_FEEDS-1:0] copy;
    logic                         malformed;
    sess_t                        session;
    tpl_t                         tpl;
    logic [PATCH_CNT_W-1:0]       patch_cnt;
    cyc_t                         verdict_cyc;
  } ent_status_t;

  typedef struct packed {
    done_kind_e    kind;
    entry_t        entry;
    logic          copy;
    outcome_e      outcome;
    abort_reason_e abort_reason;
    risk_reason_e  risk_reason;
    logic          port;
    seq_t          seq;
    ts_t           ts_order;
  } done_t;

  // ---------------------------------------------------------------------------
  // dedup to exact table

  typedef enum logic [1:0] {
    EXACT_NEW      = 2'd0,
    EXACT_FOUND    = 2'd1,
    EXACT_FULL     = 2'd2,
    EXACT_OVERFLOW = 2'd3
  } exact_result_e;

  typedef struct packed {
    trig_id_t id;
    entry_t   entry;
    gen_tag_t cur_tag;
  } exact_req_t;

  typedef struct packed {
    entry_t        entry;
    exact_result_e result;
  } exact_rsp_t;

  typedef struct packed {
    entry_t entry;
    logic   overflowed;
  } exact_ins_rsp_t;

  // ---------------------------------------------------------------------------
  // transmit path, per port

  // head frame of the new-segment class, offered by the scheduler
  typedef struct packed {
    logic                   is_hseg;
    sess_t                  session;
    entry_t                 entry;
    logic                   copy;
    tpl_t                   tpl;
    logic [PATCH_CNT_W-1:0] patch_cnt;
    seq_t                   seq;
    seg_len_t               len;
    logic [HSEG_SLOT_W-1:0] hslot;
    csum_t                  hsum;
  } tx_req_t;

  // head frame of the retransmit class
  typedef struct packed {
    sess_t    session;
    seq_t     seq;
    seg_len_t len;
    csum_t    psum;
    block_t   first_block;
  } rtx_req_t;

  // risk: the frame failed its risk check, aborted with ABORT_RISK
  typedef struct packed {
    logic        known;
    logic        good;
    vrd_reason_e reason;
    logic        risk;
  } wire_vrd_t;

  typedef struct packed {tx_class_e class_id;} grant_t;

  // cancelled: dropped before its first byte, nothing sent
  typedef struct packed {
    tx_class_e     class_id;
    logic          aborted;
    logic          cancelled;
    abort_reason_e reason;
  } tx_done_t;

  typedef struct packed {
    logic [31:0] data;
    logic [3:0]  keep;
    logic        last;
  } beat_t;

  // template facts the scheduler needs before issue
  typedef struct packed {
    logic                   enabled;
    logic [TPL_LEN_W-1:0]   len;
    logic [PATCH_CNT_W-1:0] slots;
  } tpl_info_t;

  // ---------------------------------------------------------------------------
  // tcp send state updates and receive events

  typedef struct packed {
    sess_t session;
    seq_t  snd_una;
    seq_t  snd_wnd;
    seq_t  snd_nxt;
    logic  una_moved;
  } wnd_upd_t;

  typedef struct packed {
    sess_t       session;
    seq_t        seq;
    seg_len_t    len;
    logic [7:0]  flags;
    seq_t        ack;
    logic [15:0] wnd_raw;
  } ack_evt_t;

  typedef struct packed {
    seq_t snd_una;
    seq_t snd_nxt;
    seq_t snd_wnd;
    seq_t snd_wl1;
    seq_t snd_wl2;
    seq_t ack_sent;
    logic installed;
  } sess_state_t;

  typedef struct packed {
    sess_t    session;
    seq_t     seq;
    seg_len_t len;
  } pay_desc_t;

  // host session segment staged whole by the host interface
  typedef struct packed {
    logic                   port;
    sess_t                  session;
    logic [HSEG_SLOT_W-1:0] slot;
    seg_len_t               len;
    csum_t                  psum;
  } hseg_t;

  typedef struct packed {
    logic                   port;
    logic [HSEG_SLOT_W-1:0] slot;
  } hseg_free_t;

  // session event sources at the host interface
  typedef enum logic [1:0] {
    SEV_SRC_TCP_RX = 2'd0,
    SEV_SRC_RETX   = 2'd1,
    SEV_SRC_TCP_TX = 2'd2
  } sev_src_e;
  localparam int NUM_SEV_SOURCES = 3;

  // unacknowledged payload handed back to the host by the retransmit manager;
  // session, seq and len are valid on every beat of one segment
  typedef struct packed {
    sess_t    session;
    seq_t     seq;
    seg_len_t len;
    beat_t    beat;
  } hoff_beat_t;

  // ---------------------------------------------------------------------------
  // host records before framing

  typedef struct packed {
    trig_id_t id;
    sess_t    session;
    outcome_e     outcome;
    risk_reason_e risk_reason;
    logic         feed;
    logic         port;
    seq_t         seq;
    ts_t          ts_arrival;
    ts_t          ts_order;
  } trig_rpt_t;

  typedef struct packed {
    trig_id_t      id;
    sess_t         session;
    logic          port;
    logic          feed;
    abort_reason_e reason;
    vrd_reason_e   vrd_reason;
    risk_reason_e  risk_reason;
    seq_t          seq;
    ts_t           ts_order;
  } abort_rpt_t;

  typedef struct packed {
    sess_t          session;
    sess_evt_kind_e kind;
    seq_t           seq;
    seq_t           ack;
  } sess_evt_t;

  // ---------------------------------------------------------------------------
  // statistics pulses, one counter each in the host interface

  typedef enum int {
    FST_FRAMES,
    FST_TRIGGERS,
    FST_NOT_TRIGGER,
    FST_FCS_ERR,
    FST_ERR_CHAR,
    FST_PREAMBLE_ERR,
    FST_LONG,
    FST_SHORT,
    FST_VLAN_DROP,
    FST_IP_HDR_ERR,
    FST_IP_CSUM_ERR,
    FST_UDP_LEN_ERR,
    FST_UDP_CSUM_ERR,
    FST_MAC_MISMATCH,
    FST_NO_GROUP,
    FST_MALFORMED,
    FST_RAW_FWD,
    FST_SEQ_OS,
    FST_INIT_DROP,
    FST_BAD_VERDICT,
    FST_COUNT
  } feed_stat_e;

  typedef enum int {
    DST_HEADERS,
    DST_NEW,
    DST_BLOOM_HIT,
    DST_ATTACH,
    DST_SAME_FEED,
    DST_DUP_COMPARE,
    DST_DUP_EXACT,
    DST_OVERLOAD,
    DST_TAKEOVER,
    DST_COMMIT,
    DST_RETIRE,
    DST_DROP,
    DST_SWAP,
    DST_EXACT_FULL,
    DST_POSSIBLE_DUP,
    DST_OVL_DROP,
    DST_COUNT
  } dedup_stat_e;

  typedef enum int {
    XST_LOOKUP,
    XST_FOUND,
    XST_INSERT,
    XST_INSERT_FULL,
    XST_SCRUB,
    XST_COUNT
  } exact_stat_e;

  typedef enum int {
    SST_ENQ,
    SST_ISSUE,
    SST_HSEG_ISSUE,
    SST_COMMIT,
    SST_ROLLBACK,
    SST_BACKLOG,
    SST_STALE,
    SST_MALFORMED,
    SST_NO_SESSION,
    SST_TPL_DISABLED,
    SST_WND_BLOCK,
    SST_CAP_WAIT,
    SST_COUNT
  } sched_stat_e;

  typedef enum int {
    TST_FRAMES,
    TST_BYTES,
    TST_ORDERS,
    TST_RETX,
    TST_ACKS,
    TST_RAW,
    TST_ABORTS,
    TST_UNDERRUN,
    TST_COUNT
  } mac_stat_e;

  typedef enum int {
    CST_ACK_EVT,
    CST_ACK_OLD,
    CST_ACK_AHEAD,
    CST_DUP_ACK,
    CST_WND_UPD,
    CST_WND_BACK,
    CST_PURE_ACK,
    CST_COUNT
  } tcp_tx_stat_e;

  typedef enum int {
    RST_FRAMES,
    RST_FCS_ERR,
    RST_IP_CSUM_ERR,
    RST_TCP_CSUM_ERR,
    RST_UNKNOWN,
    RST_NOT_TCP,
    RST_IN_ORDER,
    RST_OUT_OF_ORDER,
    RST_TRIMMED,
    RST_NO_ROOM,
    RST_SYN,
    RST_FIN,
    RST_RST,
    RST_INIT_DROP,
    RST_NOT_OURS,
    RST_BUF_FULL,
    RST_ACK_AHEAD,
    RST_COUNT
  } tcp_rx_stat_e;

  typedef enum int {
    BST_SEGMENTS,
    BST_FREED,
    BST_ROLLBACK,
    BST_CAP_HIT,
    BST_COUNT
  } retx_stat_e;

  typedef enum int {
    OST_ORDERS,
    OST_HSEGS,
    OST_TPL_REFUSED,
    OST_COUNT
  } build_stat_e;

  // ---------------------------------------------------------------------------
  // sequence arithmetic modulo 2^32

  function automatic logic seq_lt(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  function automatic logic seq_le(input seq_t a, input seq_t b);
    return (a == b) || seq_lt(a, b);
  endfunction

  function automatic logic cyc_before(input cyc_t a, input cyc_t b);
    cyc_t diff;
    diff = a - b;
    return diff[CYC_W-1];
  endfunction

endpackage

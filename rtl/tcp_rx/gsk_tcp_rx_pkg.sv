package gsk_tcp_rx_pkg;

  import gsk_pkg::*;

  // frame limits, one 802.1Q tag allowed
  localparam int MAX_FRAME_BYTES = 1522;
  localparam int MIN_FRAME_BYTES = 64;
  localparam int FCS_BYTES = 4;
  localparam int FRAME_BYTES_W = 11;
  localparam int FRAME_WORDS_W = 9;

  // xgmii_rx cuts a long frame on the word that passes the limit
  localparam int MAX_FRAME_WORDS = (MAX_FRAME_BYTES + 3 + 3) / 4;

  // receive buffer per port, at least two maximum frames
  localparam int BUF_WORDS = 1024;
  localparam int BUF_ADDR_W = $clog2(BUF_WORDS);
  localparam int DESC_DEPTH = 16;
  localparam int ACTION_DEPTH = 4;
  localparam int OUT_DEPTH = 4;

  localparam int PAY_OFF_W = 7;
  localparam int PAY_HDR_WORDS = 2;

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTO_TCP = 8'd6;
  localparam mac_addr_t MAC_BROADCAST = 48'hFFFF_FFFF_FFFF;

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [BUF_ADDR_W:0] buf_ptr_t;
  typedef logic [FRAME_WORDS_W-1:0] frame_words_t;
  typedef logic [FRAME_BYTES_W-1:0] frame_bytes_t;

  typedef enum logic [1:0] {
    FRAME_SEGMENT,
    FRAME_RAW_TCP,
    FRAME_RAW_OTHER
  } frame_kind_e;

  // a checked frame waiting in the buffer
  typedef struct packed {
    frame_kind_e          kind;
    buf_addr_t            start;
    frame_words_t         words;
    frame_bytes_t         bytes;
    ip_addr_t             remote_ip;
    logic [15:0]          remote_port;
    logic [15:0]          local_port;
    seq_t                 seq;
    seq_t                 ack;
    logic [7:0]           flags;
    logic [15:0]          wnd_raw;
    logic [PAY_OFF_W-1:0] pay_off;
    seg_len_t             pay_len;
  } frame_desc_t;

  typedef enum logic [1:0] {
    ACT_FREE,
    ACT_RAW,
    ACT_PAYLOAD
  } action_kind_e;

  // what the reader does with the oldest frame of its buffer
  typedef struct packed {
    action_kind_e kind;
    buf_addr_t    start;
    frame_words_t words;
    frame_bytes_t offset;
    frame_bytes_t length;
    pay_desc_t    desc;
  } action_t;

  typedef struct packed {
    logic      raw;
    logic      first;
    pay_desc_t desc;
    beat_t     beat;
  } out_beat_t;

endpackage

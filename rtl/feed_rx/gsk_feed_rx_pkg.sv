package gsk_feed_rx_pkg;

  // word positions below count frame words as if the frame had no vlan tag
  localparam int HDR_WORD = 12;
  localparam int PATCH_HALF_BASE = 27;
  localparam int VRD_LATENCY = 3;
  localparam int RAW_DELAY = 14;
  localparam int MIN_FRAME_BYTES = 64;
  localparam int MIN_IP_LEN = 46;
  localparam int MAX_FRAME_BYTES = 2000;

  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERM = 8'hFD;

  // gsk_xgmii_rx o_err_kind bits
  localparam int KIND_PREAMBLE = 0;
  localparam int KIND_CHAR = 1;
  localparam int KIND_CONTROL = 2;
  localparam int KIND_LONG = 3;

  typedef logic [5:0] pos_t;
  typedef logic [10:0] word_t;
  typedef logic [16:0] frame_len_t;

  // first failed header check, in priority order
  typedef enum logic [2:0] {
    CHK_PASS,
    CHK_VLAN,
    CHK_NOT_IP,
    CHK_IP_HDR,
    CHK_IP_CSUM,
    CHK_MAC,
    CHK_UDP_LEN,
    CHK_NO_GROUP
  } check_e;

endpackage

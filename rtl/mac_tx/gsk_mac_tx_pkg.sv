package gsk_mac_tx_pkg;
  import gsk_pkg::*;

  localparam int FRAME_LEN_W = 13;
  localparam int MIN_DATA_BYTES = 60;
  localparam int HDR_BYTES = ETH_HDR_BYTES + IP_HDR_BYTES + TCP_HDR_BYTES;
  localparam int HDR_VLAN_BYTES = HDR_BYTES + VLAN_TAG_BYTES;

  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hfb;
  localparam logic [7:0] XGMII_TERM = 8'hfd;
  localparam logic [7:0] XGMII_ERROR = 8'hfe;
  localparam logic [7:0] PREAMBLE = 8'h55;
  localparam logic [7:0] SFD = 8'hd5;

  typedef logic [FRAME_LEN_W-1:0] frame_len_t;

  // what the encoder drives in one transfer
  typedef enum logic [3:0] {
    K_IDLE,
    K_START,
    K_PRE,
    K_DATA,
    K_LAST,
    K_FCS,
    K_TAIL,
    K_TERM,
    K_ABORT,
    K_BADFCS
  } wire_kind_e;

  // frame bytes before the fcs, header and payload padded to 60
  function automatic frame_len_t data_bytes(input logic has_hdr, input logic vlan,
                                            input seg_len_t len);
    frame_len_t total;
    total = frame_len_t'(len);
    if (has_hdr) begin
      total = total + frame_len_t'(vlan ? HDR_VLAN_BYTES : HDR_BYTES);
    end
    return total < frame_len_t'(MIN_DATA_BYTES) ? frame_len_t'(MIN_DATA_BYTES) : total;
  endfunction

endpackage

package gsk_host_if_pkg;
  import gsk_pkg::*;

  // AXI4-Lite responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // byte offset in the risk window
  localparam int RISK_ADDR_W = $clog2(gsk_risk_pkg::RISK_CFG_BYTES);

  // host stream counters at 0xA00
  typedef enum int {
    HST_RX_RECORDS,
    HST_RX_DROP_SENT,
    HST_RX_DROP_ABORT,
    HST_RX_DROP_RAW,
    HST_TX_RECORDS,
    HST_TX_BAD_TYPE,
    HST_TX_BAD_LENGTH,
    HST_TX_BAD_KEEP,
    HST_TX_BAD_SESSION,
    HST_COUNT
  } host_stat_e;

  // record types of the header word
  typedef enum logic [3:0] {
    REC_NONE          = 4'd0,
    REC_RAW_FEED      = 4'd1,
    REC_RAW_PORT      = 4'd2,
    REC_PAYLOAD       = 4'd3,
    REC_TRIG_FULL     = 4'd4,
    REC_TRIG_COMPACT  = 4'd5,
    REC_ABORT         = 4'd6,
    REC_SESSION_EVENT = 4'd7,
    REC_UNACKED       = 4'd8
  } rec_type_e;

  typedef struct packed {
    rec_type_e   rec_type;
    logic [3:0]  flags;
    logic [7:0]  source;
    logic [15:0] length;
  } rec_hdr_t;

  localparam int REC_TRIG_FULL_BYTES = 32;
  localparam int REC_TRIG_COMPACT_BYTES = 16;
  localparam int REC_ABORT_BYTES = 24;
  localparam int REC_SESSION_EVENT_BYTES = 12;

  // fixed records carry up to eight body words
  localparam int FIXED_WORDS = 8;
  typedef logic [FIXED_WORDS-1:0][31:0] fixed_body_t;

  typedef struct packed {
    rec_hdr_t    hdr;
    fixed_body_t body;
  } fixed_rec_t;

  // raw frame store
  localparam int RAW_DEPTH = 512;
  localparam int RAW_WORD_W = $clog2(RAW_DEPTH + 1);
  localparam int RAW_DESC_DEPTH = 32;

  localparam int PAY_DEPTH = 1024;
  localparam int UNACKED_DEPTH = 512;
  localparam int PAY_DESC_DEPTH = 8;
  localparam int PRIO_DEPTH = 8;
  localparam int REPORT_DEPTH = 8;

  // body word count of a record, at most 16,383 words
  localparam int REC_WORD_W = 14;

  // host transmit limits
  localparam int HTX_RAW_MIN = 14;
  localparam int HTX_RAW_MAX = 1518;
  localparam int HTX_RAW_WORDS = 512;
  localparam int HTX_RAW_ADDR_W = $clog2(HTX_RAW_WORDS);
  localparam int HSEG_WORDS = 1 << HSEG_WORD_W;
  localparam int HSEG_STAGED_DEPTH = 8;

  // one's-complement halves are summed wide and folded once the record is in
  localparam int SUM_ACC_W = 26;

  // session install limits
  localparam int WSCALE_MAX = 14;
  localparam int MSS_MIN = 256;
  localparam int MSS_MAX = MAX_SEG_BYTES;
  localparam int ENTRY_CAP_MAX = NUM_ENTRIES;
  localparam int BLOCK_CAP_MAX = NUM_BLOCKS;

  // retransmit blocks of a segment of len bytes, ceil((len + 16) / 64)
  function automatic logic [10:0] segment_blocks(input logic [15:0] len);
    return 11'((17'(len) + 17'(SEG_DESC_BYTES + BLOCK_BYTES - 1)) >> $clog2(BLOCK_BYTES));
  endfunction

  // A build with fewer entries than the fields can hold takes a larger cap as
  // its entry count and a larger reserve as one less, so neither wraps.
  function automatic logic [ENTRY_W:0] entry_cap_limit(input logic [6:0] field);
    if (field > 7'(NUM_ENTRIES)) begin
      return (ENTRY_W + 1)'(NUM_ENTRIES);
    end
    return field[ENTRY_W:0];
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_reserve_limit(input logic [5:0] field);
    if (7'(field) >= 7'(NUM_ENTRIES)) begin
      return ENTRY_W'(NUM_ENTRIES - 1);
    end
    return field[ENTRY_W-1:0];
  endfunction

  // INFO words of the full trigger report and the abort report, with the
  // reject reason only beside the risk outcome or abort reason
  function automatic logic [31:0] trig_info(input outcome_e outcome, input risk_reason_e reason,
                                            input logic port, input logic feed);
    risk_reason_e risk;
    risk = outcome == OUT_RISK ? reason : RISK_NONE;
    return {17'd0, risk, 2'd0, port, feed, 4'd0, outcome};
  endfunction

  function automatic logic [31:0] abort_info(
      input abort_reason_e reason, input vrd_reason_e vrd_reason, input risk_reason_e risk_reason,
      input logic port, input logic feed);
    risk_reason_e risk;
    risk = reason == ABORT_RISK ? risk_reason : RISK_NONE;
    return {17'd0, risk, 2'd0, port, feed, vrd_reason, 1'b0, reason};
  endfunction

  function automatic logic [REC_WORD_W-1:0] body_words(input logic [15:0] length);
    return REC_WORD_W'((length + 16'd3) >> 2);
  endfunction

  // byte enables of the last word of a body of length bytes
  function automatic logic [3:0] last_keep(input logic [1:0] length_low);
    case (length_low)
      2'd1: return 4'h1;
      2'd2: return 4'h3;
      2'd3: return 4'h7;
      default: return 4'hf;
    endcase
  endfunction

endpackage

package gsk_tcp_tx_pkg;

  import gsk_pkg::*;

  localparam int MAX_WSCALE = 14;
  localparam int BEAT_W = 4;

  // header beats without and with the 802.1Q tag
  localparam logic [BEAT_W-1:0] HDR_LAST_BEAT = 4'd13;
  localparam logic [BEAT_W-1:0] HDR_LAST_BEAT_VLAN = 4'd14;
  localparam logic [BEAT_W-1:0] CSUM_BEAT = 4'd12;
  localparam logic [BEAT_W-1:0] CSUM_BEAT_VLAN = 4'd13;
  // the beat mux reads a power-of-two vector, zero past the header
  localparam int HDR_VECTOR_BYTES = 64;
  localparam logic [5:0] HDR_TOP_BYTE = 6'(HDR_VECTOR_BYTES - 1);

  // beats from here on need the prepared sums
  localparam logic [BEAT_W-1:0] FIRST_SUM_BEAT = 4'd3;

  // window events queued for the host, and the ACK events that can still
  // make one once an ACK event is accepted
  localparam int SEV_DEPTH = 8;
  localparam int SEV_IN_FLIGHT = 4;
  localparam int SEV_COUNT_W = $clog2(SEV_DEPTH + 1);

  localparam int FRAMES = 4;
  localparam int FRAME_W = 2;

  localparam logic [7:0] TCP_FLAGS_DATA = 8'h18;
  localparam logic [7:0] TCP_FLAGS_ACK = 8'h10;
  localparam logic [7:0] TCP_OFFSET_5 = 8'h50;

  typedef struct packed {
    logic [15:0] local_port;
    ip_addr_t    remote_ip;
    logic [15:0] remote_port;
  } tuple_t;

  // one's-complement sums fixed at install
  typedef struct packed {
    csum_t ip;
    csum_t tcp;
  } base_sums_t;

  // the window is kept as its right edge, snd_una + snd_wnd
  typedef struct packed {
    seq_t una;
    seq_t right;
    seq_t wl1;
    seq_t wl2;
  } snd_state_t;

  typedef struct packed {
    seq_t una;
    seq_t wnd;
    seq_t wl1;
    seq_t wl2;
  } snd_readback_t;

  typedef struct packed {
    sess_t session;
    seq_t  seq;
    seq_t  seq_end;
  } commit_t;

  // install command as it waits for the event pipeline
  typedef struct packed {
    sess_t       session;
    logic        port;
    tuple_t      tuple;
    seq_t        snd_una;
    seq_t        snd_nxt;
    logic [15:0] snd_wnd_raw;
    logic [3:0]  snd_wscale;
    seq_t        rcv_nxt;
  } install_cmd_t;

  typedef struct packed {
    sess_t session;
    seq_t  snd_nxt;
    seq_t  rcv_nxt;
  } install_t;

  // header written on a port, for the ack-due state
  typedef struct packed {
    sess_t session;
    logic  new_seg;
    logic  pure_ack;
    seq_t  ack;
    seq_t  seq_end;
  } grant_evt_t;

  // frame ended on a port
  typedef struct packed {
    sess_t session;
    logic  good;
    seq_t  ack;
    logic  revert_ack;
    logic  rollback;
    seq_t  seq;
  } done_evt_t;

  typedef struct packed {
    tx_class_e   class_id;
    sess_t       session;
    seq_t        seq;
    seq_t        seq_end;
    seg_len_t    len;
    seq_t        ack;
    logic [15:0] wnd;
    logic        vlan;
    csum_t       psum;
  } frame_t;

  function automatic seq_t scale_window(input logic [15:0] raw, input logic [3:0] shift);
    logic [3:0] limited;
    limited = (shift > 4'(MAX_WSCALE)) ? 4'(MAX_WSCALE) : shift;
    return seq_t'(raw) << limited;
  endfunction

  // Sequence compares on the event path are built as comparator trees,
  // because synthesis turns the subtract of seq_lt into a ripple chain.
  function automatic logic below_tree(input seq_t a, input seq_t b);
    seq_t lower;
    seq_t equal;
    lower = ~a & b;
    equal = ~(a ^ b);
    for (int width = 1; width < SEQ_W; width = width * 2) begin
      for (int i = 0; i + width < SEQ_W; i = i + 2 * width) begin
        lower[i] = lower[i+width] | (equal[i+width] & lower[i]);
        equal[i] = equal[i+width] & equal[i];
      end
    end
    return lower[0];
  endfunction

  // a before b modulo 2^32, as seq_lt
  function automatic logic seq_before(input seq_t a, input seq_t b);
    return a[SEQ_W-1] ^ b[SEQ_W-1] ^ below_tree({1'b0, a[SEQ_W-2:0]}, {1'b0, b[SEQ_W-2:0]});
  endfunction

  // a + b + carry as a parallel-prefix adder, for the same reason
  function automatic seq_t prefix_add(input seq_t a, input seq_t b, input logic carry);
    seq_t generate_bits;
    seq_t propagate;
    seq_t carries;
    generate_bits = a & b;
    propagate = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate[0] & carry);
    for (int width = 1; width < SEQ_W; width = width * 2) begin
      for (int i = SEQ_W - 1; i >= width; i--) begin
        generate_bits[i] = generate_bits[i] | (propagate[i] & generate_bits[i-width]);
        propagate[i] = propagate[i] & propagate[i-width];
      end
    end
    carries = {generate_bits[SEQ_W-2:0], carry};
    return a ^ b ^ carries;
  endfunction

  // end-around fold of a sum of up to eight 16-bit words
  function automatic csum_t csum_fold19(input logic [18:0] sum);
    logic [16:0] partial;
    partial = {1'b0, sum[15:0]} + {14'd0, sum[18:16]};
    return partial[15:0] + {15'd0, partial[16]};
  endfunction

endpackage

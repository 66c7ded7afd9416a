package gsk_sched_pkg;
  import gsk_pkg::*;
  import gsk_risk_pkg::*;

  // queue nodes: entries first, then the host-segment slots of each port
  localparam int NUM_HSEG_NODES = NUM_PORTS * HSEG_SLOTS;
  localparam int NUM_NODES = NUM_ENTRIES + NUM_HSEG_NODES;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int NODE_PAD = 1 << NODE_W;
  localparam int HSEG_NODE_W = $clog2(NUM_HSEG_NODES);

  // one queue per session, then the backlog of over-cap entries
  localparam int NUM_QUEUES = NUM_SESSIONS + 1;
  localparam int BACKLOG_QUEUE = NUM_SESSIONS;
  localparam int QUEUE_W = $clog2(NUM_QUEUES);
  localparam int QUEUE_PAD = 1 << QUEUE_W;
  localparam int QLEN_W = $clog2(NUM_NODES + 1);
  localparam int ENT_CNT_W = ENTRY_W + 1;

  localparam int SEG_BLOCKS_W = 5;

  // Template lengths are looked up for two changed entries a cycle, one
  // from each end of the entry table.
  localparam int LOOKUP_PORTS = 2;
  localparam int BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int ISSUE_SLOTS = 2;
  localparam int FLIGHT_W = 2;

  // queue pops: one pick per port, then the head action
  localparam int NUM_POPS = NUM_PORTS + 1;
  localparam int POP_ACTION = NUM_PORTS;

  // done events: one source per port, then the head actions
  localparam int NUM_DONE_SOURCES = NUM_PORTS + 1;

  // Frame dones (sent and aborted orders) and action dones (retire and
  // unlink) wait in separate FIFOs, so that an action done held back by the
  // host stream never delays a frame done or the pick. Every frame in flight
  // and the offer register of each port keep a place in the frame FIFO, and
  // the two actions on their way a place in the action FIFO.
  localparam int FRAME_DONE_DEPTH = 8;
  localparam int FRAME_DONE_SPARE = NUM_PORTS * (ISSUE_SLOTS + 1);
  localparam int ACTION_DONE_DEPTH = 4;
  localparam int ACTION_DONE_SPARE = 2;

  // Frames of a port whose end waits for their risk verdict. The port picks
  // nothing while one waits, so these are at most the offer and two granted
  // frames.
  localparam int HELD_ENDS = ISSUE_SLOTS + 1;
  localparam int SHRINK_DEPTH = 4;

  localparam int STAT_PEND_W = 3;
  localparam int TOKEN_W = 8;
  localparam int TOKEN_FRAC_W = 6;
  localparam int TOKEN_ONE = 1 << TOKEN_FRAC_W;
  localparam int CREDIT_W = TOKEN_W + TOKEN_FRAC_W;

  // The speculation test samples i_cycle three register stages ahead of the
  // earliest pick, and a frame starts no sooner than SPEC_START_CYCLES after
  // its pick.
  localparam int SPEC_ABORT_CYCLES = 4;
  localparam int SPEC_START_CYCLES = 3;
  localparam int SPEC_LAG_CYCLES = 3;

  // An entry's age is registered for the offer three cycles after the
  // cycle in which it is read.
  localparam int STALE_AGE_LEAD_CYCLES = 3;

  // An order offered in time may wait this long past its deadline for its
  // start before it is dropped. The stale bit is counted, which leads the
  // age by two cycles.
  localparam int LATE_WAIT_CYCLES = 16;
  localparam int LATE_COUNT = LATE_WAIT_CYCLES + 2;
  localparam int LATE_W = $clog2(LATE_COUNT + 1);

  localparam int PREAMBLE_BYTES = 8;
  localparam int FRAME_FIXED_BYTES = PREAMBLE_BYTES + ETH_HDR_BYTES + IP_HDR_BYTES + TCP_HDR_BYTES;
  localparam int MIN_PAYLOAD_BYTES = 6;
  localparam int FCS_CYC_W = 7;

  typedef logic [NODE_W-1:0] node_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [QLEN_W-1:0] qlen_t;
  typedef logic [ENT_CNT_W-1:0] ent_cnt_t;
  typedef logic [SEG_BLOCKS_W-1:0] seg_blocks_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [FLIGHT_W-1:0] flight_t;
  typedef logic [FCS_CYC_W-1:0] fcs_cyc_t;

  typedef enum logic [2:0] {
    HEAD_NONE   = 3'd0,
    HEAD_WAIT   = 3'd1,
    HEAD_SEND   = 3'd2,
    HEAD_RETIRE = 3'd3,
    HEAD_UNLINK = 3'd4,
    HEAD_DROP   = 3'd5
  } head_kind_e;

  // what a node would do at the head, before the session state is applied
  typedef enum logic [3:0] {
    NODE_WAIT      = 4'd0,
    NODE_UNLINK    = 4'd1,
    NODE_GOOD_OFF  = 4'd2,
    NODE_GOOD_SEND = 4'd3,
    NODE_GOOD_WAIT = 4'd4,
    NODE_SPEC_SEND = 4'd5,
    NODE_HSEG_0    = 4'd6,
    NODE_HSEG_1    = 4'd7
  } node_code_e;

  // why a good trigger is retired although its session can send
  typedef enum logic [2:0] {
    WHY_NONE      = 3'd0,
    WHY_MALFORMED = 3'd1,
    WHY_TPL_OFF   = 3'd2,
    WHY_STALE     = 3'd3,
    WHY_RISK      = 3'd4
  } node_why_e;

  // Only what the ready bits need is read through the session heads. The
  // copy, template and patch count of the picked entry are read by its node.
  typedef struct packed {
    node_code_e code;
    seg_len_t   len;
  } node_sum_t;

  typedef struct packed {
    head_kind_e  kind;
    logic        is_hseg;
    seg_len_t    len;
    seg_blocks_t blocks;
  } head_info_t;

  // facts of an entry for the pick, registered from its status
  typedef struct packed {
    logic                   copy;
    tpl_t                   tpl;
    logic [PATCH_CNT_W-1:0] patch_cnt;
  } pick_fact_t;

  // head chosen for an action
  typedef struct packed {
    logic   valid;
    logic   backlog;
    queue_t queue_id;
    node_t  node;
  } choice_t;

  // head action, carried out in the cycle after its kind and outcome
  typedef struct packed {
    logic         valid;
    queue_t       queue_id;
    node_t        node;
    head_kind_e   kind;
    outcome_e     outcome;
    risk_reason_e risk_reason;
    logic         copy;
    logic         port;
  } action_t;

  // Risk record of a frame from its pick to its end. The amounts are those
  // of the copy that was checked, whatever copy the entry holds later.
  typedef struct packed {
    logic         checked;
    logic         known;
    logic         pass;
    risk_reason_e reason;
    logic         added;
    logic         sell;
    qty_t         qty;
    notional_t    notional;
  } risk_rec_t;

  // every granted frame of a port, any class, in grant order
  typedef struct packed {
    tx_class_e         class_id;
    tx_req_t           req;
    logic              issued;
    logic              poison;
    logic              late;
    logic [LATE_W-1:0] late_wait;
    logic              started;
    ts_t               ts_order;
    risk_rec_t         risk;
  } issue_slot_t;

  // frame ended before its risk verdict, or an order dropped at its verdict
  // before it was offered
  typedef struct packed {
    issue_slot_t   slot;
    logic          cancelled;
    abort_reason_e reason;
    logic          dropped;
  } held_end_t;

  function automatic node_t hseg_node(input logic port, input logic [HSEG_SLOT_W-1:0] slot);
    return node_t'(NUM_ENTRIES + int'(port) * HSEG_SLOTS + int'(slot));
  endfunction

  function automatic seg_blocks_t seg_blocks(input seg_len_t len);
    logic [SEG_LEN_W:0] bytes;
    bytes = (SEG_LEN_W + 1)'(len) + (SEG_LEN_W + 1)'(SEG_DESC_BYTES + BLOCK_BYTES - 1);
    return seg_blocks_t'(bytes >> BLOCK_SHIFT);
  endfunction

  // Unsigned a > b over cycle counts in groups of four bits, so the compare
  // is a few gates deep and not a carry chain.
  localparam int CMP_GROUPS = (CYC_W + 3) / 4;

  function automatic logic cyc_gt(input cyc_t a, input cyc_t b);
    logic [CMP_GROUPS*4-1:0] wide_a;
    logic [CMP_GROUPS*4-1:0] wide_b;
    logic                    greater;
    logic                    equal;
    wide_a  = (CMP_GROUPS * 4)'(a);
    wide_b  = (CMP_GROUPS * 4)'(b);
    greater = 1'b0;
    equal   = 1'b1;
    for (int g = CMP_GROUPS - 1; g >= 0; g--) begin
      greater = greater || (equal && wide_a[g*4+:4] > wide_b[g*4+:4]);
      equal   = equal && wide_a[g*4+:4] == wide_b[g*4+:4];
    end
    return greater;
  endfunction

  // usable window, negative when the right edge moved back
  function automatic logic fits_window(input seq_t usable, input seg_len_t len);
    return !usable[SEQ_W-1] && (usable[SEQ_W-2:SEG_LEN_W] != '0 || usable[SEG_LEN_W-1:0] >= len);
  endfunction

  function automatic logic fits_blocks(input seg_blocks_t blocks, input block_cnt_t port_free,
                                       input block_cnt_t held, input block_cnt_t cap);
    logic [BLOCK_CNT_W:0] total;
    total = (BLOCK_CNT_W + 1)'(held) + (BLOCK_CNT_W + 1)'(blocks);
    return block_cnt_t'(blocks) <= port_free && total <= (BLOCK_CNT_W + 1)'(cap);
  endfunction

  // cycles from the start character to the first fcs byte
  function automatic fcs_cyc_t fcs_cycles(input seg_len_t len);
    seg_len_t payload;
    payload = (len < seg_len_t'(MIN_PAYLOAD_BYTES)) ? seg_len_t'(MIN_PAYLOAD_BYTES) : len;
    return fcs_cyc_t'((32'(payload) + FRAME_FIXED_BYTES + 32'd3) >> 2);
  endfunction

  // The risk verdict, one cycle after the request that follows the pick, and
  // the abort latency come before the first fcs byte of a frame started at
  // the earliest. It holds for every length, so it costs no logic.
  function automatic logic risk_in_time(input seg_len_t len);
    return RISK_VRD_CYCLES + 1 + SPEC_ABORT_CYCLES < SPEC_START_CYCLES + int'(fcs_cycles(len));
  endfunction

endpackage

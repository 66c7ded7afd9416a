`timescale 1ns / 1ps

module tb_gsk_risk;
  import gsk_pkg::*;
  import gsk_risk_pkg::*;

  localparam int LOG_LIMIT = 40;
  localparam int CFG_LIMIT = 16;
  localparam int SHRINK_LIMIT = 48;
  localparam int MAX_OCCUPANCY = 3;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int STAGE_WORDS = int'(RREG_ADJ_AMOUNT_HI) / 4 + 1;

  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic         [    NUM_PORTS-1:0]                chk_valid = '0;
  risk_req_t    [    NUM_PORTS-1:0]                chk = '0;
  logic         [    NUM_PORTS-1:0]                vrd_valid;
  risk_vrd_t    [    NUM_PORTS-1:0]                vrd;
  logic         [    NUM_PORTS-1:0]                shrink_valid = '0;
  logic         [    NUM_PORTS-1:0]                shrink_ready;
  risk_shrink_t [    NUM_PORTS-1:0]                shrink = '0;
  slot_widths_t [NUM_TEMPLATES-1:0]                tpl_width = '0;
  logic         [    NUM_PORTS-1:0]                fld_rd_valid;
  entry_t       [    NUM_PORTS-1:0]                fld_rd_entry;
  logic         [    NUM_PORTS-1:0]                fld_rd_copy;
  patches_t     [    NUM_PORTS-1:0]                fld_rd_data = '0;
  logic                                            cfg_valid = 1'b0;
  cfg_req_t                                        cfg_req = '0;
  logic                                            cfg_done;
  cfg_rsp_t                                        cfg_rsp;
  logic                                            kill_all = 1'b0;
  logic         [    NUM_PORTS-1:0][PST_COUNT-1:0] stat;
  logic         [ NUM_SESSIONS-1:0]                stat_reject;

  always #1.6 clk = !clk;

  gsk_risk dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_chk_valid   (chk_valid),
      .i_chk         (chk),
      .o_vrd_valid   (vrd_valid),
      .o_vrd         (vrd),
      .i_shrink_valid(shrink_valid),
      .o_shrink_ready(shrink_ready),
      .i_shrink      (shrink),
      .i_tpl_width   (tpl_width),
      .o_fld_rd_valid(fld_rd_valid),
      .o_fld_rd_entry(fld_rd_entry),
      .o_fld_rd_copy (fld_rd_copy),
      .i_fld_rd_data (fld_rd_data),
      .i_cfg_valid   (cfg_valid),
      .i_cfg_req     (cfg_req),
      .o_cfg_done    (cfg_done),
      .o_cfg_rsp     (cfg_rsp),
      .i_kill_all    (kill_all),
      .o_stat        (stat),
      .o_stat_reject (stat_reject)
  );

  // the exposure proof's reference, checked against the unit's counters
  bind gsk_risk gsk_risk_exposure_ref u_exposure_ref (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_chk_valid   (i_chk_valid),
      .i_chk         (i_chk),
      .i_vrd_valid   (o_vrd_valid),
      .i_vrd         (o_vrd),
      .i_shrink_valid(i_shrink_valid),
      .i_shrink_ready(o_shrink_ready),
      .i_shrink      (i_shrink),
      .i_cfg_valid   (i_cfg_valid),
      .i_cfg_req     (i_cfg_req),
      .i_cfg_done    (o_cfg_done),
      .i_cfg_err     (o_cfg_rsp.err),
      .i_exposure    (exposure)
  );

  // inputs of the next cycle, driven at the falling edge
  logic           [    NUM_PORTS-1:0] chk_valid_d = '0;
  risk_req_t      [    NUM_PORTS-1:0] chk_d = '0;
  logic           [    NUM_PORTS-1:0] shrink_valid_d = '0;
  risk_shrink_t   [    NUM_PORTS-1:0] shrink_d = '0;
  slot_widths_t   [NUM_TEMPLATES-1:0] width_d = '0;
  patches_t       [    NUM_PORTS-1:0] fld_data_d = '0;
  logic                               cfg_valid_d = 1'b0;
  cfg_req_t                           cfg_req_d = '0;
  logic                               kill_all_d = 1'b0;
  logic                               rst_n_d = 1'b0;

  // reference state
  risk_desc_t                         desc_m              [NUM_TEMPLATES];
  risk_limits_t                       limits_m            [ NUM_SESSIONS];
  risk_exposure_t                     expo_m              [ NUM_SESSIONS];
  logic           [ NUM_SESSIONS-1:0] kill_m;
  logic           [             31:0] stage_m             [  STAGE_WORDS];
  logic           [             31:0] cmd_m;
  logic           [             31:0] held_hi_m;
  logic           [             63:0] fields_m            [  NUM_ENTRIES] [2][NUM_SLOTS];

  typedef struct {
    int        due;
    risk_vrd_t vrd;
    bit        checked;
    tpl_t      tpl;
    string     note;
  } expect_t;

  typedef struct {
    int     due;
    entry_t entry;
    logic   copy;
  } read_t;

  typedef struct {
    risk_shrink_t amounts;
    int           resolve;
    bit           rollback;
  } frame_t;

  typedef struct {
    risk_shrink_t amounts;
    int           earliest;
  } pending_t;

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
  } cfg_op_t;

  expect_t      vrd_q              [    NUM_PORTS] [$];
  read_t        read_q             [    NUM_PORTS] [$];
  frame_t       frame_q            [    NUM_PORTS] [$];
  pending_t     shrink_q           [    NUM_PORTS] [$];
  expect_t      last_expect        [    NUM_PORTS];
  string        pick_note          [    NUM_PORTS];
  int           shrink_wait        [    NUM_PORTS];
  bit           shrink_held        [    NUM_PORTS];
  risk_shrink_t shrink_held_amount [    NUM_PORTS];

  // scheduler state
  int           last_pick          [ NUM_SESSIONS];
  int           shrinks_waiting    [ NUM_SESSIONS];
  int           frames_open        [ NUM_SESSIONS];
  bit           installed          [ NUM_SESSIONS];
  bit           reinstall          [ NUM_SESSIONS];
  int           sess_port          [ NUM_SESSIONS];
  bit           entry_busy         [  NUM_ENTRIES];
  int           tpl_inflight       [NUM_TEMPLATES];
  int           inflight           [    NUM_PORTS];
  bit           hold_frames = 1'b0;
  int           frame_life = 0;
  int           rollback_pct = 0;
  int           shrink_delay = 0;
  bit           spec_clear = 1'b0;
  bit           burst = 1'b0;

  // config bus
  cfg_op_t      cfg_q              [            $];
  cfg_op_t      cfg_cur;
  bit           cfg_busy = 1'b0;
  int           cfg_start = 0;
  int           cfg_next_ok = 0;
  int           cfg_gap_max = 0;

  int           cycle = 0;
  int           errors = 0;
  int           verdicts = 0;
  int           cfg_count = 0;
  int           shrink_count = 0;
  int           reset_cycles = 0;
  int           since_reset = 0;
  int           reason_seen        [            8];
  int           added_seen = 0;
  int           exempt_seen = 0;
  string        test_name;

  function automatic void error(string message);
    errors++;
    if (errors <= LOG_LIMIT) $display("mismatch at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [31:0] cmd_word(risk_op_e op, int index, int counter);
    logic [31:0] word;
    word        = '0;
    word[6:0]   = 7'(index);
    word[10:8]  = op;
    word[13:12] = 2'(counter);
    return word;
  endfunction

  function automatic logic [31:0] stage_word(logic [15:0] addr);
    return stage_m[addr[15:2]];
  endfunction

  function automatic risk_limits_t staged_limits();
    risk_limits_t limits;
    limits.order_qty = stage_word(RREG_ORDER_QTY);
    limits.order_notional = {
      stage_word(RREG_ORDER_NOTIONAL_HI), stage_word(RREG_ORDER_NOTIONAL_LO)
    };
    limits.open_buy = stage_word(RREG_OPEN_BUY);
    limits.open_sell = stage_word(RREG_OPEN_SELL);
    limits.open_notional = {stage_word(RREG_OPEN_NOTIONAL_HI), stage_word(RREG_OPEN_NOTIONAL_LO)};
    return limits;
  endfunction

  function automatic risk_desc_t staged_desc();
    risk_desc_t desc;
    logic [31:0] word;
    word                = stage_word(RREG_DESC);
    desc.sel.risk_class = risk_class_e'(word[1:0]);
    desc.sel.qty_slot   = word[5:4];
    desc.sel.price_slot = word[9:8];
    desc.band.price_min = stage_word(RREG_PRICE_MIN);
    desc.band.price_max = stage_word(RREG_PRICE_MAX);
    return desc;
  endfunction

  function automatic bit is_stage(logic [15:0] addr);
    return addr[1:0] == 2'b00 && ((addr >= RREG_ORDER_QTY && addr <= RREG_OPEN_NOTIONAL_HI)
        || (addr >= RREG_DESC && addr <= RREG_PRICE_MAX)
        || (addr >= RREG_EXP_BUY && addr <= RREG_ADJ_AMOUNT_HI));
  endfunction

  function automatic bit is_exposure(logic [15:0] addr);
    return addr >= RREG_EXPOSURE_BASE && addr < 16'(RISK_CFG_BYTES);
  endfunction

  // counter update of one cycle, all terms together
  function automatic logic [63:0] next_count(logic [63:0] count, logic [63:0] taken_shrink,
                                             logic [63:0] taken_adjust, logic [63:0] grow,
                                             int width);
    logic [65:0] taken;
    logic [65:0] value;
    logic [65:0] top;
    taken = 66'(taken_shrink) + 66'(taken_adjust);
    value = taken > 66'(count) ? 66'(0) : 66'(count) - taken;
    value = value + 66'(grow);
    top   = (66'(1) << width) - 66'(1);
    if (value > top) value = top;
    return value[63:0];
  endfunction

  function automatic void extract(logic [63:0] raw, logic [SLOT_WIDTH_W-1:0] width,
                                  output logic [31:0] value, output bit wide);
    logic [63:0] kept;
    kept  = width >= 8 ? raw : raw & ((64'd1 << (8 * width)) - 64'd1);
    wide  = kept[63:32] != '0;
    value = kept[31:0];
  endfunction

  // the check as of the pick, on the state after every change of the pick cycle
  function automatic expect_t model_check(risk_req_t req, slot_widths_t widths, logic kill_input);
    expect_t               e;
    risk_desc_t            desc;
    risk_limits_t          limits;
    risk_exposure_t        expo;
    logic           [31:0] qty;
    logic           [31:0] price;
    logic           [63:0] notional;
    logic           [31:0] side_count;
    logic           [31:0] side_limit;
    bit                    qty_wide;
    bit                    price_wide;
    bit                    missing;
    bit                    sell;
    risk_reason_e          reason;

    desc          = desc_m[req.tpl];
    limits        = limits_m[req.session];
    expo          = expo_m[req.session];
    e.vrd         = '0;
    e.vrd.session = req.session;
    e.vrd.entry   = req.entry;
    e.tpl         = req.tpl;
    e.checked     = desc.sel.risk_class != RCLASS_EXEMPT;
    if (!e.checked) begin
      e.vrd.pass = 1'b1;
      e.vrd.reason = RISK_NONE;
      e.note = $sformatf("session %0d entry %0d tpl %0d exempt", req.session, req.entry, req.tpl);
      return e;
    end

    sell = desc.sel.risk_class == RCLASS_SELL;
    extract(fields_m[req.entry][req.copy][desc.sel.qty_slot], widths[desc.sel.qty_slot], qty,
            qty_wide);
    extract(fields_m[req.entry][req.copy][desc.sel.price_slot], widths[desc.sel.price_slot], price,
            price_wide);
    missing    = 3'(desc.sel.qty_slot) >= req.patch_cnt || 3'(desc.sel.price_slot) >= req.patch_cnt;
    notional   = 64'(qty) * 64'(price);
    side_count = sell ? expo.sell : expo.buy;
    side_limit = sell ? limits.open_sell : limits.open_buy;

    if (kill_m[req.session] || kill_input) reason = RISK_KILL;
    else if (missing || qty_wide || price_wide) reason = RISK_FIELDS;
    else if (price < desc.band.price_min || price > desc.band.price_max) reason = RISK_BAND;
    else if (qty > limits.order_qty) reason = RISK_ORDER_QTY;
    else if (notional > limits.order_notional) reason = RISK_ORDER_NOTIONAL;
    else if (33'(side_count) + 33'(qty) > 33'(side_limit)) reason = RISK_OPEN_QTY;
    else if (65'(expo.notional) + 65'(notional) > 65'(limits.open_notional))
      reason = RISK_OPEN_NOTIONAL;
    else reason = RISK_NONE;

    e.vrd.pass   = reason == RISK_NONE;
    e.vrd.reason = reason;
    e.vrd.sell   = sell;
    if (reason == RISK_NONE) begin
      e.vrd.added    = 1'b1;
      e.vrd.qty      = qty;
      e.vrd.notional = notional;
    end
    e.note = $sformatf(
        {
          "session %0d entry %0d copy %0d tpl %0d %s cnt %0d slots q%0d/p%0d ",
          "widths q%0d/p%0d qty %0h%s price %0h%s band %0h..%0h kill %0d/%0d ",
          "limits qty %0h notional %0h open %0h notional %0h counters %0h %0h"
        },
        req.session,
        req.entry,
        req.copy,
        req.tpl,
        sell ? "sell" : "buy",
        req.patch_cnt,
        desc.sel.qty_slot,
        desc.sel.price_slot,
        widths[desc.sel.qty_slot],
        widths[desc.sel.price_slot],
        qty,
        qty_wide ? "(wide)" : "",
        price,
        price_wide ? "(wide)" : "",
        desc.band.price_min,
        desc.band.price_max,
        kill_m[req.session],
        kill_input,
        limits.order_qty,
        limits.order_notional,
        side_limit,
        limits.open_notional,
        side_count,
        expo.notional
    );
    return e;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      desc_m[t]       = '0;
      tpl_inflight[t] = 0;
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      limits_m[s]        = '0;
      expo_m[s]          = '0;
      last_pick[s]       = -100;
      shrinks_waiting[s] = 0;
      frames_open[s]     = 0;
      reinstall[s]       = 1'b0;
      installed[s]       = 1'b1;
    end
    for (int w = 0; w < STAGE_WORDS; w++) stage_m[w] = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) entry_busy[e] = 1'b0;
    kill_m    = '0;
    cmd_m     = '0;
    held_hi_m = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      vrd_q[p].delete();
      read_q[p].delete();
      frame_q[p].delete();
      shrink_q[p].delete();
      inflight[p]    = 0;
      shrink_wait[p] = 0;
      shrink_held[p] = 1'b0;
    end
    cfg_q.delete();
    cfg_busy       = 1'b0;
    cfg_valid_d    = 1'b0;
    shrink_valid_d = '0;
    kill_all_d     = 1'b0;
  endfunction

  // config bus answers and effects

  function automatic bit cfg_refused(cfg_op_t op);
    logic [31:0] word;
    if (!op.write) return 1'b0;
    if (is_exposure(op.addr)) return 1'b1;
    if (op.addr != RREG_CMD) return 1'b0;
    word = op.data;
    if (word[10:8] >= 3'd4) return 1'b1;
    if (word[10:8] != RCMD_COMMIT_DESC && word[6]) return 1'b1;
    if (word[10:8] == RCMD_ADJUST && word[13:12] == 2'd3) return 1'b1;
    if (word[10:8] == RCMD_COMMIT_DESC && stage_word(RREG_DESC) [1:0] == 2'd3) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [31:0] cfg_read_value(logic [15:0] addr);
    int session;
    if (addr == RREG_CMD) return cmd_m;
    if (addr == RREG_KILL_LO) return kill_m[31:0];
    if (addr == RREG_KILL_HI) return 32'(kill_m >> 32);
    if (is_stage(addr)) return stage_word(addr);
    if (!is_exposure(addr)) return '0;
    session = int'(addr - RREG_EXPOSURE_BASE) / RREG_EXPOSURE_STRIDE;
    case (addr[3:2])
      2'd0: return expo_m[session].buy;
      2'd1: return expo_m[session].sell;
      2'd2: return expo_m[session].notional[31:0];
      default: return held_hi_m;
    endcase
  endfunction

  // pending host change of the done cycle
  bit                   host_adjust;
  int                   host_session;
  risk_counter_e        host_counter;
  logic          [63:0] host_amount;

  function automatic void cfg_apply(cfg_op_t op);
    logic [31:0] word;
    int          index;
    host_adjust = 1'b0;
    if (!op.write) begin
      if (is_exposure(op.addr) && op.addr[3:2] == 2'd2)
        held_hi_m = expo_m[int'(op.addr-RREG_EXPOSURE_BASE)/RREG_EXPOSURE_STRIDE].notional[63:32];
      return;
    end
    if (cfg_refused(op)) return;
    if (op.addr == RREG_KILL_LO) kill_m[31:0] = op.data;
    else if (op.addr == RREG_KILL_HI) kill_m[NUM_SESSIONS-1:32] = op.data[NUM_SESSIONS-33:0];
    else if (is_stage(op.addr)) stage_m[op.addr[15:2]] = op.data;
    else if (op.addr == RREG_CMD) begin
      word  = op.data;
      index = int'(word[6:0]);
      cmd_m = word;
      case (word[10:8])
        RCMD_COMMIT_LIMITS: limits_m[index] = staged_limits();
        RCMD_COMMIT_DESC:   desc_m[index] = staged_desc();
        RCMD_WRITE_EXP: begin
          expo_m[index].buy = stage_word(RREG_EXP_BUY);
          expo_m[index].sell = stage_word(RREG_EXP_SELL);
          expo_m[index].notional = {
            stage_word(RREG_EXP_NOTIONAL_HI), stage_word(RREG_EXP_NOTIONAL_LO)
          };
        end
        default: begin
          host_adjust  = 1'b1;
          host_session = index;
          host_counter = risk_counter_e'(word[13:12]);
          host_amount  = {stage_word(RREG_ADJ_AMOUNT_HI), stage_word(RREG_ADJ_AMOUNT_LO)};
        end
      endcase
    end
  endfunction

  // end of cycle: compare the outputs, then apply the cycle's changes, then take its picks

  logic         [   NUM_PORTS-1:0][PST_COUNT-1:0] stat_exp;
  logic         [NUM_SESSIONS-1:0]                reject_exp;
  bit                                             grow_valid   [NUM_PORTS];
  risk_vrd_t                                      grow_vrd     [NUM_PORTS];
  bit                                             shrink_taken [NUM_PORTS];
  risk_shrink_t                                   shrink_amount[NUM_PORTS];

  function automatic void evaluate();
    int first_reset;
    bit wrong;
    cfg_rsp_t expect_rsp;

    if (!rst_n) begin
      // registered outputs clear one edge after the reset falls
      first_reset = reset_cycles == 0;
      reset_cycles++;
      if (!first_reset) begin
        if (vrd_valid !== '0 || cfg_done !== 1'b0 || shrink_ready !== '0 || fld_rd_valid !== '0
            || stat !== '0 || stat_reject !== '0)
          error($sformatf(
                "outputs active in reset: vrd %b done %b shrink ready %b read %b stat %h reject %h",
                vrd_valid,
                cfg_done,
                shrink_ready,
                fld_rd_valid,
                stat,
                stat_reject
                ));
      end
      model_reset();
      since_reset = 0;
      return;
    end
    reset_cycles = 0;
    since_reset++;

    // verdicts and statistics
    stat_exp   = '0;
    reject_exp = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit      present;
      expect_t e;
      grow_valid[p] = 1'b0;
      present       = vrd_q[p].size() > 0 && vrd_q[p][0].due <= cycle;
      if (present) e = vrd_q[p].pop_front();
      if (vrd_valid[p] === 1'bx || vrd_valid[p] === 1'bz)
        error($sformatf("port %0d verdict valid unknown", p));
      if (vrd_valid[p] === 1'b1 && !present)
        error($sformatf(
              "port %0d verdict without a request 7 cycles earlier: session %0d entry %0d reason %0d",
              p,
              vrd[p].session,
              vrd[p].entry,
              vrd[p].reason
              ));
      if (present) begin
        verdicts++;
        if (vrd_valid[p] !== 1'b1) error($sformatf("port %0d no verdict for %s", p, e.note));
        else begin
          wrong = vrd[p].session !== e.vrd.session || vrd[p].entry !== e.vrd.entry
              || vrd[p].pass !== e.vrd.pass || vrd[p].reason !== e.vrd.reason
              || vrd[p].added !== e.vrd.added;
          if (e.checked) wrong |= vrd[p].sell !== e.vrd.sell;
          if (e.vrd.added) wrong |= vrd[p].qty !== e.vrd.qty || vrd[p].notional !== e.vrd.notional;
          else wrong |= vrd[p].qty !== '0 || vrd[p].notional !== '0;
          if (wrong)
            error($sformatf(
                  "port %0d verdict pass %b reason %0d added %b sell %b qty %0h notional %0h session %0d entry %0d, expected pass %b reason %0d added %b sell %b qty %0h notional %0h: %s",
                  p,
                  vrd[p].pass,
                  vrd[p].reason,
                  vrd[p].added,
                  vrd[p].sell,
                  vrd[p].qty,
                  vrd[p].notional,
                  vrd[p].session,
                  vrd[p].entry,
                  e.vrd.pass,
                  e.vrd.reason,
                  e.vrd.added,
                  e.vrd.sell,
                  e.vrd.qty,
                  e.vrd.notional,
                  e.note
                  ));
        end
        if (e.checked) stat_exp[p][PST_CHECKS] = 1'b1;
        if (!e.vrd.pass) begin
          stat_exp[p][e.vrd.reason] = 1'b1;
          reject_exp[e.vrd.session] = 1'b1;
        end
        if (e.checked) reason_seen[e.vrd.reason]++;
        else exempt_seen++;
        grow_valid[p] = e.vrd.added;
        grow_vrd[p]   = e.vrd;
        inflight[p]--;
        entry_busy[e.vrd.entry] = 1'b0;
        tpl_inflight[e.tpl]--;
      end
      if (vrd_valid[p] === 1'b1 && shrink_ready[p] !== 1'b0)
        error($sformatf("port %0d shrink ready in a verdict cycle", p));
      if (vrd_q[p].size() > 0 && vrd_q[p][0].due == cycle + 1 && shrink_ready[p] !== 1'b0)
        error($sformatf("port %0d shrink ready in the cycle before a verdict", p));
      if (since_reset == 1 && shrink_ready[p] !== 1'b0)
        error($sformatf("port %0d shrink ready in the first cycle after reset", p));
      if (since_reset == 2 && shrink_ready[p] !== 1'b1)
        error($sformatf("port %0d shrink ready low in the second cycle after reset", p));
    end
    if (stat !== stat_exp) error($sformatf("statistic pulses %b, expected %b", stat, stat_exp));
    if (stat_reject !== reject_exp)
      error($sformatf("session reject pulses %h, expected %h", stat_reject, reject_exp));

    // field store reads
    for (int p = 0; p < NUM_PORTS; p++) begin
      while (read_q[p].size() > 0 && read_q[p][0].due < cycle) void'(read_q[p].pop_front());
      fld_data_d[p] = 'x;
      if (fld_rd_valid[p] === 1'b1) begin
        if (read_q[p].size() == 0 || read_q[p][0].due != cycle)
          error($sformatf(
                "port %0d field read of entry %0d without a request in the cycle before",
                p,
                fld_rd_entry[p]
                ));
        else if (fld_rd_entry[p] !== read_q[p][0].entry || fld_rd_copy[p] !== read_q[p][0].copy)
          error($sformatf(
                "port %0d field read of entry %0d copy %0d, expected entry %0d copy %0d",
                p,
                fld_rd_entry[p],
                fld_rd_copy[p],
                read_q[p][0].entry,
                read_q[p][0].copy
                ));
        if (!$isunknown(fld_rd_entry[p]) && !$isunknown(fld_rd_copy[p]))
          for (int k = 0; k < NUM_SLOTS; k++)
          fld_data_d[p][k] = fields_m[fld_rd_entry[p]][fld_rd_copy[p]][k];
      end else if (fld_rd_valid[p] !== 1'b0)
        error($sformatf("port %0d field read valid unknown", p));
    end

    // shrink handshakes, each in force in the cycle after its transfer
    for (int p = 0; p < NUM_PORTS; p++) begin
      shrink_taken[p]  = shrink_held[p];
      shrink_amount[p] = shrink_held_amount[p];
      shrink_held[p]   = 1'b0;
      if (shrink_valid[p]) begin
        if (shrink_ready[p] === 1'b1) begin
          shrink_held[p]        = 1'b1;
          shrink_held_amount[p] = shrink[p];
          shrinks_waiting[shrink[p].session]--;
          void'(shrink_q[p].pop_front());
          shrink_wait[p] = 0;
          shrink_count++;
        end else if (++shrink_wait[p] == SHRINK_LIMIT) begin
          error($sformatf(
                "port %0d shrink of session %0d not taken in %0d cycles",
                p,
                shrink[p].session,
                SHRINK_LIMIT
                ));
        end
      end
    end

    // config bus
    host_adjust = 1'b0;
    if (cfg_done === 1'b1 && !cfg_busy) error("config done without a request");
    else if (cfg_done !== 1'b0 && cfg_done !== 1'b1) error("config done unknown");
    else if (cfg_busy && cfg_done === 1'b1) begin
      if (cycle != cfg_start + 1)
        error($sformatf(
              "config done %0d cycles after the request to %h, expected 1",
              cycle - cfg_start,
              cfg_cur.addr
              ));
      expect_rsp.err   = cfg_refused(cfg_cur);
      expect_rsp.rdata = cfg_cur.write ? cfg_rsp.rdata : cfg_read_value(cfg_cur.addr);
      if (cfg_rsp.err !== expect_rsp.err)
        error($sformatf(
              "config %s %h data %h: err %b, expected %b",
              cfg_cur.write ? "write" : "read",
              cfg_cur.addr,
              cfg_cur.data,
              cfg_rsp.err,
              expect_rsp.err
              ));
      if (!cfg_cur.write && cfg_rsp.rdata !== expect_rsp.rdata)
        error($sformatf(
              "config read %h: %h, expected %h", cfg_cur.addr, cfg_rsp.rdata, expect_rsp.rdata));
      cfg_apply(cfg_cur);
      cfg_busy    = 1'b0;
      cfg_next_ok = cycle + 1 + rand_range(0, cfg_gap_max);
      cfg_count++;
    end else if (cfg_busy && cycle == cfg_start + CFG_LIMIT) begin
      $display("FAIL config request to %h got no done in %0d cycles", cfg_cur.addr, CFG_LIMIT);
      $fatal(1, "config bus hung");
    end

    apply_exposure();
    progress_frames();
    take_picks();
  endfunction

  function automatic void apply_exposure();
    int touched[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grow_valid[p]) touched.push_back(int'(grow_vrd[p].session));
      if (shrink_taken[p]) touched.push_back(int'(shrink_amount[p].session));
    end
    if (host_adjust) touched.push_back(host_session);
    foreach (touched[i]) begin
      int s;
      logic [2:0][63:0] taken_shrink;
      logic [2:0][63:0] taken_adjust;
      logic [2:0][63:0] grow;
      bit seen;
      s    = touched[i];
      seen = 1'b0;
      for (int j = 0; j < i; j++) if (touched[j] == s) seen = 1'b1;
      if (seen) continue;
      taken_shrink = '0;
      taken_adjust = '0;
      grow         = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (shrink_taken[p] && shrink_amount[p].session == s) begin
          taken_shrink[shrink_amount[p].sell] += 64'(shrink_amount[p].qty);
          taken_shrink[2] += shrink_amount[p].notional;
        end
        if (grow_valid[p] && grow_vrd[p].session == s) begin
          grow[grow_vrd[p].sell] += 64'(grow_vrd[p].qty);
          grow[2] += grow_vrd[p].notional;
          added_seen++;
        end
      end
      if (host_adjust && host_session == s) taken_adjust[host_counter] = host_amount;
      expo_m[s].buy =
          32'(next_count(64'(expo_m[s].buy), taken_shrink[0], taken_adjust[0], grow[0], QTY_W));
      expo_m[s].sell =
          32'(next_count(64'(expo_m[s].sell), taken_shrink[1], taken_adjust[1], grow[1], QTY_W));
      expo_m[s].notional =
          next_count(expo_m[s].notional, taken_shrink[2], taken_adjust[2], grow[2], NOTIONAL_W);
    end

    // frames of the added verdicts of this cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (grow_valid[p]) begin
        frame_t f;
        f.amounts.session  = grow_vrd[p].session;
        f.amounts.sell     = grow_vrd[p].sell;
        f.amounts.qty      = grow_vrd[p].qty;
        f.amounts.notional = grow_vrd[p].notional;
        f.resolve          = hold_frames ? NEVER : cycle + rand_range(0, frame_life);
        f.rollback         = chance(rollback_pct);
        frame_q[p].push_back(f);
        frames_open[grow_vrd[p].session]++;
      end
    end
  endfunction

  // frames of one port end in order, and a rolled-back frame offers its shrink from the next cycle
  function automatic void end_frame(int p, bit rollback, int earliest);
    frame_t f;
    f = frame_q[p].pop_front();
    frames_open[f.amounts.session]--;
    if (rollback) begin
      shrink_q[p].push_back('{amounts: f.amounts, earliest: earliest});
      shrinks_waiting[f.amounts.session]++;
    end
  endfunction

  function automatic void progress_frames();
    for (int p = 0; p < NUM_PORTS; p++)
    while (frame_q[p].size() > 0 && frame_q[p][0].resolve <= cycle)
    end_frame(p, frame_q[p][0].rollback && !burst, cycle + 1 + rand_range(0, shrink_delay));
  endfunction

  function automatic void take_picks();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (chk_valid[p]) begin
        expect_t e;
        e     = model_check(chk[p], tpl_width[chk[p].tpl], kill_all);
        e.due = cycle + RISK_VRD_CYCLES;
        if (pick_note[p] != "") e.note = {pick_note[p], ": ", e.note};
        vrd_q[p].push_back(e);
        read_q[p].push_back('{due: cycle + 1, entry: chk[p].entry, copy: chk[p].copy});
        last_expect[p] = e;
      end
    end
  endfunction

  // drive and clock

  function automatic void cfg_drive();
    if (!cfg_busy && cfg_q.size() > 0 && cycle >= cfg_next_ok) begin
      cfg_cur         = cfg_q.pop_front();
      cfg_busy        = 1'b1;
      cfg_start       = cycle;
      cfg_valid_d     = 1'b1;
      cfg_req_d.write = cfg_cur.write;
      cfg_req_d.addr  = cfg_cur.addr;
      cfg_req_d.wdata = cfg_cur.write ? cfg_cur.data : $urandom;
    end else if (!cfg_busy) begin
      cfg_valid_d = 1'b0;
      cfg_req_d   = 'x;
    end
  endfunction

  function automatic void shrink_drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (shrink_q[p].size() > 0 && shrink_q[p][0].earliest <= cycle) begin
        shrink_valid_d[p] = 1'b1;
        shrink_d[p]       = shrink_q[p][0].amounts;
      end else begin
        shrink_valid_d[p] = 1'b0;
        shrink_d[p]       = 'x;
      end
    end
  endfunction

  // The model runs at the rising edge and the stimulus for the next cycle is
  // set up right after it, so every input is driven at the falling edge to
  // stay clear of the edge the design samples.
  event evaluated;

  always @(posedge clk) begin
    evaluate();
    cycle++;
    chk_valid_d = '0;
    chk_d       = 'x;
    for (int p = 0; p < NUM_PORTS; p++) pick_note[p] = "";
    if (cfg_q.size() == 0 && !cfg_busy)
      for (int s = 0; s < NUM_SESSIONS; s++)
      if (reinstall[s]) begin
        reinstall[s] = 1'b0;
        installed[s] = 1'b1;
      end
    ->evaluated;
  end

  always @(negedge clk) begin
    if (rst_n_d) begin
      cfg_drive();
      shrink_drive();
    end
    chk_valid    <= chk_valid_d;
    chk          <= chk_d;
    shrink_valid <= shrink_valid_d;
    shrink       <= shrink_d;
    tpl_width    <= width_d;
    fld_rd_data  <= fld_data_d;
    cfg_valid    <= cfg_valid_d;
    cfg_req      <= cfg_req_d;
    kill_all     <= kill_all_d;
    rst_n        <= rst_n_d;
  end

  task automatic tick();
    @(evaluated);
  endtask

  task automatic run(int cycles);
    repeat (cycles) tick();
  endtask

  // scheduler

  function automatic bit can_pick(int p, int s);
    return installed[s] && sess_port[s] == p && cycle >= last_pick[s] + RISK_VRD_CYCLES
        && shrinks_waiting[s] == 0 && !(spec_clear && inflight[p] > 0)
        && !(chk_valid_d[1-p] && int'(chk_d[1-p].session) == s);
  endfunction

  function automatic int occupancy(int p);
    return inflight[p] + frame_q[p].size() + shrink_q[p].size();
  endfunction

  function automatic int free_entry();
    int e;
    for (int tries = 0; tries < 4 * NUM_ENTRIES; tries++) begin
      e = rand_range(0, NUM_ENTRIES - 1);
      if (!entry_busy[e]) return e;
    end
    $fatal(1, "no free entry");
    return 0;
  endfunction

  function automatic void pick(int p, int s, int t, int cnt, int e, bit copy, string note);
    if (!can_pick(p, s) || entry_busy[e])
      $fatal(
          1,
          "testbench broke a scheduler rule picking session %0d on port %0d at cycle %0d",
          s,
          p,
          cycle
      );
    chk_valid_d[p]     = 1'b1;
    chk_d[p].session   = sess_t'(s);
    chk_d[p].entry     = entry_t'(e);
    chk_d[p].copy      = copy;
    chk_d[p].tpl       = tpl_t'(t);
    chk_d[p].patch_cnt = 3'(cnt);
    pick_note[p]       = note;
    last_pick[s]       = cycle;
    entry_busy[e]      = 1'b1;
    tpl_inflight[t]++;
    inflight[p]++;
  endfunction

  function automatic logic [63:0] place(logic [63:0] value, int width);
    logic [63:0] mask;
    if (width >= 8) return value;
    mask = (64'd1 << (8 * width)) - 64'd1;
    return (rand64() & ~mask) | (value & mask);
  endfunction

  // fields of one copy with the quantity and price in place, noise everywhere else
  function automatic void set_fields(int e, bit copy, int t, logic [63:0] qty_raw,
                                     logic [63:0] price_raw);
    risk_desc_t desc;
    desc = desc_m[t];
    for (int c = 0; c < 2; c++) for (int k = 0; k < NUM_SLOTS; k++) fields_m[e][c][k] = rand64();
    fields_m[e][copy][desc.sel.price_slot] =
        place(price_raw, int'(width_d[t][desc.sel.price_slot]));
    if (desc.sel.qty_slot != desc.sel.price_slot)
      fields_m[e][copy][desc.sel.qty_slot] = place(qty_raw, int'(width_d[t][desc.sel.qty_slot]));
  endfunction

  // config helpers

  function automatic void cfg_push(bit write, logic [15:0] addr, logic [31:0] data);
    cfg_q.push_back('{write: write, addr: addr, data: data});
  endfunction

  task automatic do_cfg_wait();
    int count;
    int start;
    count = cfg_count;
    start = cycle;
    while (cfg_busy || cfg_q.size() > 0) begin
      tick();
      if (cfg_count != count) begin
        count = cfg_count;
        start = cycle;
      end
      if (cycle - start > 100) $fatal(1, "config queue stuck");
    end
  endtask

  function automatic void push_limits(int s, risk_limits_t limits);
    logic [15:0] addr[8];
    logic [31:0] data[8];
    addr = '{
        RREG_ORDER_QTY,
        RREG_ORDER_NOTIONAL_LO,
        RREG_ORDER_NOTIONAL_HI,
        RREG_OPEN_BUY,
        RREG_OPEN_SELL,
        RREG_OPEN_NOTIONAL_LO,
        RREG_OPEN_NOTIONAL_HI,
        RREG_CMD
    };
    data = '{
        limits.order_qty,
        limits.order_notional[31:0],
        limits.order_notional[63:32],
        limits.open_buy,
        limits.open_sell,
        limits.open_notional[31:0],
        limits.open_notional[63:32],
        cmd_word(RCMD_COMMIT_LIMITS, s, 0)
    };
    for (int k = 0; k < 8; k++) cfg_push(1, addr[k], data[k]);
  endfunction

  function automatic void stage_desc(int cls, int qty_slot, int price_slot, price_t price_min,
                                     price_t price_max);
    cfg_push(1, RREG_DESC, 32'(cls) | 32'(qty_slot) << 4 | 32'(price_slot) << 8);
    cfg_push(1, RREG_PRICE_MIN, price_min);
    cfg_push(1, RREG_PRICE_MAX, price_max);
  endfunction

  function automatic void push_desc(int t, int cls, int qty_slot, int price_slot, price_t price_min,
                                    price_t price_max);
    stage_desc(cls, qty_slot, price_slot, price_min, price_max);
    cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_DESC, t, 0));
  endfunction

  function automatic void stage_exposure(logic [31:0] buy, logic [31:0] sell,
                                         logic [63:0] notional);
    cfg_push(1, RREG_EXP_BUY, buy);
    cfg_push(1, RREG_EXP_SELL, sell);
    cfg_push(1, RREG_EXP_NOTIONAL_LO, notional[31:0]);
    cfg_push(1, RREG_EXP_NOTIONAL_HI, notional[63:32]);
  endfunction

  function automatic void stage_amount(logic [63:0] amount);
    cfg_push(1, RREG_ADJ_AMOUNT_LO, amount[31:0]);
    cfg_push(1, RREG_ADJ_AMOUNT_HI, amount[63:32]);
  endfunction

  function automatic void push_adjust(int s, int counter, logic [63:0] amount);
    stage_amount(amount);
    cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, s, counter));
  endfunction

  function automatic void push_kill(int s, bit value);
    logic [NUM_SESSIONS-1:0] bits;
    bits    = kill_m;
    bits[s] = value;
    if (s < 32) cfg_push(1, RREG_KILL_LO, bits[31:0]);
    else cfg_push(1, RREG_KILL_HI, 32'(bits >> 32));
  endfunction

  function automatic void push_exposure_read(int s);
    logic [15:0] base;
    base = RREG_EXPOSURE_BASE + 16'(RREG_EXPOSURE_STRIDE * s);
    cfg_push(0, base, 0);
    cfg_push(0, base + 4, 0);
    cfg_push(0, base + 8, 0);
    cfg_push(0, base + 12, 0);
  endfunction

  // no check, shrink or command left in flight
  task automatic do_quiet();
    int start;
    start = cycle;
    while (inflight[0] > 0 || inflight[1] > 0 || cfg_busy || cfg_q.size() > 0
           || shrink_q[0].size() > 0 || shrink_q[1].size() > 0 || shrink_held[0] || shrink_held[1]) begin
      tick();
      if (cycle - start > 2000) $fatal(1, "testbench did not go quiet");
    end
  endtask

  // Blocking steps of the directed cases run in one process of their own, so
  // their bodies are compiled once rather than at every call.
  typedef enum int {
    STEP_CFG_WAIT,
    STEP_QUIET,
    STEP_WRITE_EXPOSURE,
    STEP_EXPECT_EXPOSURE,
    STEP_ORDER
  } step_e;

  typedef struct {
    step_e        kind;
    int           session;
    int           tpl;
    int           count;
    logic [63:0]  first;
    logic [63:0]  second;
    logic [63:0]  third;
    risk_reason_e want;
    string        note;
  } step_t;

  step_t step_now;
  event  step_start;
  event  step_end;

  task automatic run_step(step_t step);
    step_now = step;
    ->step_start;
    @(step_end);
  endtask

  task automatic cfg_wait();
    run_step('{kind: STEP_CFG_WAIT, want: RISK_NONE, note: "", default: 0});
  endtask

  task automatic quiet();
    run_step('{kind: STEP_QUIET, want: RISK_NONE, note: "", default: 0});
  endtask

  task automatic write_exposure(int s, logic [31:0] buy, logic [31:0] sell, logic [63:0] notional);
    run_step('{kind: STEP_WRITE_EXPOSURE, session: s, first: 64'(buy), second: 64'(sell),
             third: notional, want: RISK_NONE, note: "", default: 0});
  endtask

  task automatic expect_exposure(int s, logic [31:0] buy, logic [31:0] sell, logic [63:0] notional,
                                 string note);
    run_step('{kind: STEP_EXPECT_EXPOSURE, session: s, first: 64'(buy), second: 64'(sell),
             third: notional, want: RISK_NONE, note: note, default: 0});
  endtask

  task automatic order(int s, int t, int cnt, logic [63:0] qty_raw, logic [63:0] price_raw,
                       risk_reason_e want, string note);
    run_step('{kind: STEP_ORDER, session: s, tpl: t, count: cnt, first: qty_raw,
             second: price_raw, third: 0, want: want, note: note});
  endtask

  function automatic risk_limits_t make_limits(logic [31:0] order_qty, logic [63:0] order_notional,
                                               logic [31:0] open_buy, logic [31:0] open_sell,
                                               logic [63:0] open_notional);
    risk_limits_t limits;
    limits.order_qty      = order_qty;
    limits.order_notional = order_notional;
    limits.open_buy       = open_buy;
    limits.open_sell      = open_sell;
    limits.open_notional  = open_notional;
    return limits;
  endfunction

  function automatic void set_widths(int t, int w0, int w1, int w2, int w3);
    width_d[t][0] = 4'(w0);
    width_d[t][1] = 4'(w1);
    width_d[t][2] = 4'(w2);
    width_d[t][3] = 4'(w3);
  endfunction

  // directed orders

  // pick now with the given raw slot values and check that the model agrees with the case
  function automatic void order_now(int p, int s, int t, int cnt, logic [63:0] qty_raw,
                                    logic [63:0] price_raw, string note);
    int e;
    e = free_entry();
    set_fields(e, 1'(e), t, qty_raw, price_raw);
    pick(p, s, t, cnt, e, 1'(e), note);
  endfunction

  function automatic void intend(int p, risk_reason_e want, string note);
    if (last_expect[p].vrd.reason != want)
      $fatal(
          1,
          "testbench case %s: the model gives reason %0d, the case intends %0d (%s)",
          note,
          last_expect[p].vrd.reason,
          want,
          last_expect[p].note
      );
  endfunction

  initial
    forever begin
      step_t step;
      int    s;
      int    p;
      @(step_start);
      step = step_now;
      s    = step.session;
      case (step.kind)
        STEP_CFG_WAIT: do_cfg_wait();
        STEP_QUIET: do_quiet();
        STEP_WRITE_EXPOSURE: begin
          // the host takes the session out of service while its counters are written
          while (cycle < last_pick[s] + RISK_VRD_CYCLES || frames_open[s] > 0 || shrinks_waiting[s] > 0)
          tick();
          installed[s] = 1'b0;
          stage_exposure(step.first[31:0], step.second[31:0], step.third);
          cfg_push(1, RREG_CMD, cmd_word(RCMD_WRITE_EXP, s, 0));
          reinstall[s] = 1'b1;
          do_cfg_wait();
        end
        STEP_EXPECT_EXPOSURE: begin
          do_quiet();
          if (expo_m[s].buy != step.first[31:0] || expo_m[s].sell != step.second[31:0]
              || expo_m[s].notional != step.third)
            $fatal(
                1,
                "testbench case %s: model counters %0h %0h %0h, the case intends %0h %0h %0h",
                step.note,
                expo_m[s].buy,
                expo_m[s].sell,
                expo_m[s].notional,
                step.first,
                step.second,
                step.third
            );
          push_exposure_read(s);
          do_cfg_wait();
        end
        default: begin
          p = sess_port[s];
          while (!can_pick(p, s)) tick();
          order_now(p, s, step.tpl, step.count, step.first, step.second, step.note);
          tick();
          intend(p, step.want, step.note);
          do_quiet();
        end
      endcase
      ->step_end;
    end

  // templates of the directed cases
  localparam int T_BUY = 1;
  localparam int T_SELL = 2;
  localparam int T_EXEMPT = 3;
  localparam int T_SAME = 4;
  localparam int T_WIDE = 5;
  localparam int T_HIGH = 100;
  localparam int T_FLIP = 6;
  localparam int T_NARROW = 7;

  task automatic directed_setup();
    for (int t = 0; t < NUM_TEMPLATES; t++) set_widths(t, 4, 4, 4, 4);
    set_widths(T_WIDE, 8, 5, 6, 7);
    set_widths(T_NARROW, 1, 2, 3, 4);
    for (int s = 0; s < NUM_SESSIONS; s++) sess_port[s] = s % NUM_PORTS;
    push_desc(T_BUY, RCLASS_BUY, 0, 1, 10, 1000);
    push_desc(T_SELL, RCLASS_SELL, 2, 3, 10, 1000);
    push_desc(T_SAME, RCLASS_BUY, 2, 2, 0, 32'hffff_ffff);
    push_desc(T_WIDE, RCLASS_SELL, 0, 1, 0, 32'hffff_ffff);
    push_desc(T_HIGH, RCLASS_BUY, 3, 0, 0, 32'hffff_ffff);
    push_desc(T_NARROW, RCLASS_BUY, 0, 2, 0, 32'hffff_ffff);
    cfg_wait();
  endtask

  task automatic test_registers();
    logic [31:0] values[STAGE_WORDS];
    // reset values
    cfg_push(0, RREG_CMD, 0);
    cfg_push(0, RREG_KILL_LO, 0);
    cfg_push(0, RREG_KILL_HI, 0);
    for (int w = 0; w < STAGE_WORDS; w++) if (is_stage(16'(4 * w))) cfg_push(0, 16'(4 * w), 0);
    push_exposure_read(0);
    push_exposure_read(NUM_SESSIONS - 1);
    cfg_wait();

    // staging and kill words read back what was written
    for (int w = 0; w < STAGE_WORDS; w++)
      if (is_stage(16'(4 * w))) begin
        values[w] = w == int'(RREG_DESC) / 4 ? {$urandom} & 32'h0000_0333 : $urandom;
        cfg_push(1, 16'(4 * w), values[w]);
      end
    cfg_push(1, RREG_KILL_LO, 32'h8000_0001);
    cfg_push(1, RREG_KILL_HI, 32'h0001_0080);
    for (int w = 0; w < STAGE_WORDS; w++) if (is_stage(16'(4 * w))) cfg_push(0, 16'(4 * w), 0);
    cfg_push(0, RREG_KILL_LO, 0);
    cfg_push(0, RREG_KILL_HI, 0);
    cfg_push(1, RREG_KILL_LO, 0);
    cfg_push(1, RREG_KILL_HI, 0);
    cfg_push(0, RREG_KILL_HI, 0);
    cfg_wait();

    // exposure readback is read only, and the high notional word is the one held by the low read
    write_exposure(5, 32'h1111_2222, 32'h3333_4444, 64'h5555_6666_7777_8888);
    write_exposure(6, 32'h0000_0001, 32'h0000_0002, 64'h9999_aaaa_bbbb_cccc);
    cfg_push(1, RREG_EXPOSURE_BASE + 16'h50, 32'hffff_ffff);
    cfg_push(1, RREG_EXPOSURE_BASE + 16'h54, 32'hffff_ffff);
    cfg_push(1, RREG_EXPOSURE_BASE + 16'h58, 32'hffff_ffff);
    cfg_push(1, RREG_EXPOSURE_BASE + 16'h5C, 32'hffff_ffff);
    cfg_push(1, 16'h7FC, 32'h1234_5678);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h5C, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h58, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h6C, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h68, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h5C, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h50, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h54, 0);
    cfg_push(0, RREG_EXPOSURE_BASE + 16'h7C, 0);
    cfg_wait();
    write_exposure(5, 0, 0, 0);
    write_exposure(6, 0, 0, 0);

    // offsets the window does not list read zero and take writes without an error
    for (int k = 0; k < 10; k++) begin
      logic [15:0] unlisted[10];
      unlisted = '{
          16'h00C,
          16'h02C,
          16'h03C,
          16'h058,
          16'h05C,
          16'h100,
          16'h3FC,
          16'h800,
          16'h4010,
          16'hFFFC
      };
      cfg_push(1, unlisted[k], $urandom);
      cfg_push(0, unlisted[k], 0);
    end
    for (int w = 0; w < STAGE_WORDS; w++) if (is_stage(16'(4 * w))) cfg_push(0, 16'(4 * w), 0);
    cfg_push(0, RREG_KILL_LO, 0);
    cfg_push(0, RREG_KILL_HI, 0);
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
  endtask

  task automatic test_errors();
    // refused commands change nothing and leave the last accepted command
    push_limits(8, make_limits(1000, 64'd1_000_000, 5000, 5000, 64'd10_000_000));
    cfg_push(0, RREG_CMD, 0);
    for (int op = 4; op < 8; op++) begin
      cfg_push(1, RREG_CMD, {18'b0, 2'(op), 1'b0, 3'(op), 1'b0, 7'd9});
      cfg_push(0, RREG_CMD, 0);
    end
    push_limits(8, make_limits(0, 0, 0, 0, 0));
    void'(cfg_q.pop_back());
    cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_LIMITS, 8 + 64, 0));
    cfg_push(1, RREG_CMD, cmd_word(RCMD_WRITE_EXP, 9 + 64, 0));
    cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, 8 + 64, 0));
    cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, 8, 3));
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
    order(8, T_BUY, 4, 100, 100, RISK_NONE, "limits kept after refused commands");
    expect_exposure(8, 100, 0, 10_000, "refused adjust");

    // a descriptor with class 3 is refused, the template keeps its descriptor
    push_desc(T_FLIP, RCLASS_BUY, 0, 1, 10, 20);
    stage_desc(3, 0, 1, 0, 32'hffff_ffff);
    cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_DESC, T_FLIP, 0));
    cfg_push(0, RREG_CMD, 0);
    cfg_push(0, RREG_DESC, 0);
    cfg_wait();
    order(8, T_FLIP, 4, 1, 30, RISK_BAND, "descriptor kept after class 3");

    // bits outside the command fields are ignored and read back as written
    stage_amount(30);
    cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, 8, RCNT_BUY) | 32'hffff_c880);
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
    expect_exposure(8, 70, 0, 10_000, "adjust with reserved bits set");
    cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, 8, RCNT_NOTIONAL) | 32'h8000_4000);
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
    expect_exposure(8, 70, 0, 9_970, "notional adjust with reserved bits set");

    // a template index with bit 6 set is a template, not an error
    order(8, T_HIGH, 4, 7, 11, RISK_NONE, "template above 63");
    write_exposure(8, 0, 0, 0);
    cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_LIMITS, 8, 3));
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
  endtask

  task automatic test_exempt();
    push_limits(10, make_limits(0, 0, 0, 0, 0));
    push_kill(10, 1'b1);
    cfg_wait();
    kill_all_d = 1'b1;
    order(10, T_EXEMPT, 0, 64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_ffff, RISK_NONE,
          "exempt with kills and no fields");
    order(10, T_BUY, 4, 1, 100, RISK_KILL, "buy under the kills");
    kill_all_d = 1'b0;
    order(10, T_EXEMPT, 4, 5, 5, RISK_NONE, "exempt with the session kill");
    order(10, T_BUY, 4, 1, 100, RISK_KILL, "buy under the session kill");
    push_kill(10, 1'b0);
    cfg_wait();
    order(10, T_BUY, 4, 0, 100, RISK_NONE, "zero quantity with zero limits");
    order(10, T_BUY, 4, 1, 100, RISK_ORDER_QTY, "limits zero after reset");
    expect_exposure(10, 0, 0, 0, "exempt moves nothing");
  endtask

  // each reason with the value at its limit and one past it
  task automatic test_limits();
    int s;
    s = 12;
    push_limits(s, make_limits(500, 64'd20_000, 800, 900, 64'd50_000));
    cfg_wait();
    order(s, T_BUY, 2, 10, 10, RISK_NONE, "price at the minimum");
    order(s, T_BUY, 2, 10, 9, RISK_BAND, "price below the minimum");
    order(s, T_BUY, 2, 10, 1000, RISK_NONE, "price at the maximum");
    order(s, T_BUY, 2, 10, 1001, RISK_BAND, "price above the maximum");
    write_exposure(s, 0, 0, 0);
    order(s, T_BUY, 2, 20, 1000, RISK_NONE, "notional at the order limit");
    order(s, T_BUY, 2, 21, 1000, RISK_ORDER_NOTIONAL, "notional past the order limit");
    push_limits(s, make_limits(500, 64'd1_000_000, 800, 900, 64'd1_000_000));
    cfg_wait();
    write_exposure(s, 0, 0, 0);
    order(s, T_BUY, 2, 500, 10, RISK_NONE, "quantity at the order limit");
    order(s, T_BUY, 2, 501, 10, RISK_ORDER_QTY, "quantity past the order limit");
    write_exposure(s, 300, 400, 0);
    order(s, T_BUY, 2, 500, 10, RISK_NONE, "open buy at its limit");
    expect_exposure(s, 800, 400, 5000, "grow of a buy");
    order(s, T_BUY, 2, 1, 10, RISK_OPEN_QTY, "open buy past its limit");
    order(s, T_BUY, 2, 0, 10, RISK_NONE, "zero quantity at the open buy limit");
    order(s + 2, T_SELL, 4, 1, 10, RISK_ORDER_QTY, "sell on a session without limits");
    write_exposure(s, 0, 400, 0);
    order(s, T_SELL, 4, 500, 10, RISK_NONE, "open sell at its limit");
    order(s, T_SELL, 4, 1, 10, RISK_OPEN_QTY, "open sell past its limit");
    order(s, T_BUY, 2, 1, 10, RISK_NONE, "buy beside a full sell side");
    expect_exposure(s, 1, 900, 5010, "grow of a sell");
    write_exposure(s, 0, 0, 64'd995_000);
    order(s, T_BUY, 2, 5, 1000, RISK_NONE, "open notional at its limit");
    order(s, T_SELL, 4, 1, 10, RISK_OPEN_NOTIONAL, "open notional past its limit, other side");
    order(s, T_BUY, 2, 0, 10, RISK_NONE, "zero notional at the open notional limit");

    // counters above cut limits reject even orders of zero amount
    write_exposure(s, 700, 0, 0);
    push_limits(s, make_limits(500, 64'd1_000_000, 600, 900, 64'd1_000_000));
    cfg_wait();
    order(s, T_BUY, 2, 0, 10, RISK_OPEN_QTY, "open buy above a cut limit");
    order(s, T_SELL, 4, 3, 10, RISK_NONE, "sell beside a buy side above its limit");
    write_exposure(s, 0, 0, 64'd2_000_000);
    order(s, T_BUY, 2, 0, 10, RISK_OPEN_NOTIONAL, "open notional above a cut limit");
    write_exposure(s, 0, 0, 0);

    // a band with the minimum above the maximum rejects every price
    push_desc(T_FLIP, RCLASS_SELL, 0, 1, 500, 400);
    cfg_wait();
    order(s, T_FLIP, 4, 1, 450, RISK_BAND, "band upside down");
    order(s, T_FLIP, 4, 1, 500, RISK_BAND, "band upside down at the minimum");
    order(s, T_FLIP, 4, 1, 400, RISK_BAND, "band upside down at the maximum");
  endtask

  // every reason against all the later ones, and each one alone
  task automatic test_precedence();
    int s;
    s = 14;
    push_desc(T_FLIP, RCLASS_BUY, 0, 1, 100, 200);
    push_limits(s, make_limits(10, 64'd100, 50, 50, 64'd1000));
    cfg_wait();
    write_exposure(s, 45, 0, 64'd990);
    push_kill(s, 1'b1);
    cfg_wait();
    order(s, T_FLIP, 1, 20, 300, RISK_KILL, "kill over fields");
    push_kill(s, 1'b0);
    cfg_wait();
    kill_all_d = 1'b1;
    order(s, T_FLIP, 1, 20, 300, RISK_KILL, "global kill over fields");
    kill_all_d = 1'b0;
    order(s, T_FLIP, 1, 20, 300, RISK_FIELDS, "fields over band");
    order(s, T_FLIP, 2, 20, 300, RISK_BAND, "band over quantity");
    order(s, T_FLIP, 2, 20, 150, RISK_ORDER_QTY, "quantity over notional");
    push_limits(s, make_limits(20, 64'd100, 50, 50, 64'd1000));
    cfg_wait();
    order(s, T_FLIP, 2, 20, 150, RISK_ORDER_NOTIONAL, "notional over open quantity");
    push_limits(s, make_limits(20, 64'd3000, 50, 50, 64'd1000));
    cfg_wait();
    order(s, T_FLIP, 2, 20, 150, RISK_OPEN_QTY, "open quantity over open notional");
    push_limits(s, make_limits(20, 64'd3000, 65, 50, 64'd1000));
    cfg_wait();
    order(s, T_FLIP, 2, 20, 150, RISK_OPEN_NOTIONAL, "open notional alone");
    push_limits(s, make_limits(20, 64'd3000, 65, 50, 64'd3990));
    cfg_wait();
    order(s, T_FLIP, 2, 20, 150, RISK_NONE, "all at their limits");
    expect_exposure(s, 65, 0, 64'd3990, "precedence grow");

    // each reason alone
    write_exposure(s, 0, 0, 0);
    push_limits(s, make_limits(20, 64'd3000, 20, 20, 64'd3000));
    cfg_wait();
    order(s, T_FLIP, 0, 20, 150, RISK_FIELDS, "no patch values");
    order(s, T_FLIP, 1, 20, 150, RISK_FIELDS, "price slot at the count");
    push_desc(T_FLIP, RCLASS_BUY, 1, 0, 100, 200);
    cfg_wait();
    order(s, T_FLIP, 1, 150, 20, RISK_FIELDS, "quantity slot at the count");
    order(s, T_FLIP, 2, 150, 20, RISK_BAND, "quantity slot below the count");
    order(s, T_FLIP, 2, 21, 150, RISK_ORDER_QTY, "order quantity alone");
    order(s, T_FLIP, 2, 19, 158, RISK_ORDER_NOTIONAL, "order notional alone");
    write_exposure(s, 0, 0, 0);
    push_limits(s, make_limits(20, 64'd3000, 15, 20, 64'd3000));
    cfg_wait();
    order(s, T_FLIP, 2, 16, 150, RISK_OPEN_QTY, "open quantity alone");
    push_limits(s, make_limits(20, 64'd3000, 20, 20, 64'd2000));
    cfg_wait();
    order(s, T_FLIP, 2, 16, 150, RISK_OPEN_NOTIONAL, "open notional alone");
    write_exposure(s, 0, 0, 0);
  endtask

  // slot selection, widths, out of range values and counts
  task automatic test_fields();
    int s;
    s = 16;
    push_limits(s, make_limits(
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff,
                32'hffff_ffff,
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff
                ));
    cfg_wait();
    // widths 8, 5 on the quantity and price slots of a sell
    order(s, T_WIDE, 2, 64'h0000_0000_8765_4321, 64'hff00_0000_1234, RISK_NONE,
          "width 8 and 5 in range");
    order(s, T_WIDE, 2, 64'h0000_0001_0000_0000, 5, RISK_FIELDS, "width 8 with bit 32 set");
    order(s, T_WIDE, 2, 64'h8000_0000_0000_0000, 5, RISK_FIELDS, "width 8 with bit 63 set");
    order(s, T_WIDE, 2, 3, 64'h01_0000_0000, RISK_FIELDS, "width 5 with byte 4 set");
    order(s, T_WIDE, 2, 3, 64'hfe00_00ff_ffff_ffff, RISK_FIELDS,
          "width 5 out of range with noise above");
    write_exposure(s, 0, 0, 0);
    // widths 1 to 4 ignore the bytes above them
    order(s, T_NARROW, 3, 64'hffff_ffff_ffff_ff7f, 64'hffff_ffff_ff12_3456, RISK_NONE,
          "widths 1 and 3 with noise above");
    expect_exposure(s, 32'h7f, 0, 64'h7f * 64'h12_3456, "narrow widths");
    set_widths(T_NARROW, 2, 4, 4, 4);
    order(s, T_NARROW, 3, 64'habcd, 64'h1_0000_0002, RISK_NONE, "widths 2 and 4 with noise above");
    set_widths(T_NARROW, 1, 2, 3, 4);
    // one slot for both values
    order(s, T_SAME, 3, 64'hdead_0000_0000_ffff, 64'hdead_0000_0000_ffff, RISK_NONE,
          "quantity and price from one slot");
    order(s, T_SAME, 2, 64'h10, 64'h10, RISK_FIELDS, "shared slot at the count");
    order(s, T_HIGH, 4, 6, 7, RISK_NONE, "quantity in slot 3, price in slot 0");
    order(s, T_HIGH, 3, 6, 7, RISK_FIELDS, "quantity slot 3 with three patches");
    set_widths(T_WIDE, 6, 7, 6, 7);
    write_exposure(s, 0, 0, 0);
    order(s, T_WIDE, 2, 64'h00_0000_ffff_ffff, 64'h0000_0000_ffff_ffff, RISK_NONE,
          "widths 6 and 7 at the 32-bit maximum");
    order(s, T_WIDE, 2, 64'h00_0100_0000_0000, 64'h0000_0000_ffff_ffff, RISK_FIELDS,
          "width 6 with byte 5 set");
    order(s, T_WIDE, 2, 64'h1, 64'h0001_0000_0000_0000, RISK_FIELDS, "width 7 with byte 6 set");
    set_widths(T_WIDE, 8, 5, 6, 7);
    write_exposure(s, 0, 0, 0);
  endtask

  // 32-bit values at their maxima and the full-width sums
  task automatic test_maxima();
    int s;
    s = 18;
    push_limits(s, make_limits(
                32'hffff_ffff,
                64'hffff_fffe_0000_0001,
                32'hffff_ffff,
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff
                ));
    cfg_wait();
    order(s, T_WIDE, 2, 32'hffff_ffff, 32'hffff_ffff, RISK_NONE, "both at the maximum");
    expect_exposure(s, 0, 32'hffff_ffff, 64'hffff_fffe_0000_0001, "largest notional");
    order(s, T_WIDE, 2, 1, 1, RISK_OPEN_QTY, "open sell would pass the 32-bit maximum");
    order(s, T_WIDE, 2, 0, 32'hffff_ffff, RISK_NONE, "zero quantity at the maximum");
    write_exposure(s, 0, 0, 64'h1_ffff_fffe);
    order(s, T_WIDE, 2, 32'hffff_ffff, 32'hffff_ffff, RISK_NONE, "open notional at the maximum");
    order(s, T_WIDE, 2, 1, 0, RISK_OPEN_QTY, "open sell at the maximum");
    write_exposure(s, 0, 0, 64'h2_0000_0000);
    order(s, T_WIDE, 2, 32'hffff_ffff, 32'hffff_ffff, RISK_OPEN_NOTIONAL,
          "open notional one past the maximum, no wrap");
    write_exposure(s, 0, 0, 0);
    push_limits(s, make_limits(
                32'hffff_ffff,
                64'hffff_fffe_0000_0000,
                32'hffff_ffff,
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff
                ));
    cfg_wait();
    order(s, T_WIDE, 2, 32'hffff_ffff, 32'hffff_ffff, RISK_ORDER_NOTIONAL,
          "notional one past the order limit");
    // carries between the partial products
    for (int k = 0; k < 6; k++) begin
      logic [31:0] factors[6][2];
      factors = '{
          '{32'h0001_0000, 32'h0001_0000},
          '{32'h0000_ffff, 32'hffff_0001},
          '{32'hffff_0000, 32'h0000_ffff},
          '{32'h8000_8000, 32'h8000_8000},
          '{32'h1234_5678, 32'h9abc_def0},
          '{32'hffff_fffe, 32'hffff_ffff}
      };
      write_exposure(s, 0, 0, 0);
      order(s, T_WIDE, 2, factors[k][0], factors[k][1],
            64'(factors[k][0]) * 64'(factors[k][1]) > 64'hffff_fffe_0000_0000 ? RISK_ORDER_NOTIONAL : RISK_NONE,
            $sformatf("product %0h x %0h", factors[k][0], factors[k][1]));
    end
    write_exposure(s, 0, 0, 0);
    push_limits(s, make_limits(
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff,
                32'hffff_ffff,
                32'hffff_ffff,
                64'hffff_ffff_ffff_ffff
                ));
    cfg_wait();
    write_exposure(s, 32'hffff_ffff, 32'h0, 64'hffff_ffff_ffff_ffff);
    order(s, T_BUY, 2, 0, 10, RISK_NONE, "buy of zero at both maxima");
    order(s, T_BUY, 2, 1, 10, RISK_OPEN_QTY, "buy of one at the maximum");
    write_exposure(s, 0, 0, 64'hffff_ffff_ffff_ffff);
    order(s, T_BUY, 2, 1, 10, RISK_OPEN_NOTIONAL, "notional of ten at the maximum");
    write_exposure(s, 0, 0, 0);
  endtask

  // grow, shrink and adjust with saturation
  task automatic test_saturation();
    int s;
    int p;
    s = 20;
    p = sess_port[s];
    push_limits(s, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
    cfg_wait();
    write_exposure(s, 0, 0, 0);
    hold_frames = 1'b1;
    order(s, T_BUY, 2, 100, 20, RISK_NONE, "frame to roll back");
    expect_exposure(s, 100, 0, 2000, "grown");
    end_frame(p, 1'b1, cycle);
    quiet();
    expect_exposure(s, 0, 0, 0, "shrunk");

    // a read answered in the cycle after the transfer still sees the counter before the shrink
    for (int lag = 0; lag < 3; lag++) begin
      order(s, T_BUY, 2, 40, 20, RISK_NONE, "frame to roll back under a read");
      repeat (lag) tick();
      end_frame(p, 1'b1, cycle);
      cfg_push(0, RREG_EXPOSURE_BASE + 16'(RREG_EXPOSURE_STRIDE * s), 0);
      cfg_push(0, RREG_EXPOSURE_BASE + 16'(RREG_EXPOSURE_STRIDE * s), 0);
      cfg_wait();
      quiet();
    end

    order(s, T_BUY, 2, 100, 20, RISK_NONE, "frame to roll back after an adjust");
    push_adjust(s, RCNT_BUY, 70);
    push_adjust(s, RCNT_NOTIONAL, 1500);
    cfg_wait();
    end_frame(p, 1'b1, cycle);
    quiet();
    expect_exposure(s, 0, 0, 0, "shrink saturates at zero");

    order(s, T_SELL, 4, 300, 20, RISK_NONE, "sell to commit");
    end_frame(p, 1'b0, cycle);
    expect_exposure(s, 0, 300, 6000, "committed sell stays");
    push_adjust(s, RCNT_SELL, 64'h1_0000_0000);
    cfg_wait();
    expect_exposure(s, 0, 0, 6000, "adjust above 32 bits clears a quantity");
    write_exposure(s, 32'hffff_fff0, 32'h10, 64'hffff_ffff_ffff_fff0);
    push_adjust(s, RCNT_BUY, 64'h1_0000_0005);
    push_adjust(s, RCNT_SELL, 5);
    push_adjust(s, RCNT_NOTIONAL, 64'hffff_ffff_ffff_ffff);
    cfg_wait();
    expect_exposure(s, 0, 11, 0, "adjusts saturate");
    write_exposure(s, 32'h10, 32'h10, 64'h1_0000_0000);
    push_adjust(s, RCNT_NOTIONAL, 64'h0_ffff_ffff);
    push_adjust(s, RCNT_BUY, 0);
    cfg_wait();
    expect_exposure(s, 32'h10, 32'h10, 1, "notional adjust across the 32-bit boundary");

    // both ports shrink in one cycle
    write_exposure(s, 0, 0, 0);
    write_exposure(s + 1, 0, 0, 0);
    push_limits(s + 1, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
    cfg_wait();
    order(s, T_BUY, 2, 10, 20, RISK_NONE, "port frame one");
    order(s + 1, T_SELL, 4, 30, 20, RISK_NONE, "other port frame one");
    end_frame(sess_port[s], 1'b1, cycle);
    end_frame(sess_port[s+1], 1'b1, cycle);
    quiet();
    expect_exposure(s, 0, 0, 0, "both shrunk");
    expect_exposure(s + 1, 0, 0, 0, "both shrunk");
    hold_frames = 1'b0;
  endtask

  // a change in cycle X = P + offset against a check picked in P
  typedef enum int {
    SWEEP_LIMITS,
    SWEEP_DESC,
    SWEEP_KILL,
    SWEEP_KILL_ALL,
    SWEEP_ADJUST_SEEN,
    SWEEP_ADJUST_ORDER,
    SWEEP_EXPOSURE,
    SWEEP_SHRINK
  } sweep_e;

  task automatic sweep(sweep_e kind, int offset, int counter);
    int    s;
    int    p;
    int    t;
    int    start;
    int    when;
    int    pick_at;
    bit    seen;
    string note;
    logic [63:0] qty;
    logic [63:0] price;
    risk_reason_e want;

    s     = 22 + counter;
    p     = sess_port[s];
    t     = counter == 1 ? T_SELL : T_BUY;
    qty   = 5;
    price = 10;
    note  = $sformatf("sweep %s offset %0d counter %0d", kind.name(), offset, counter);
    seen  = offset <= 0;

    // quiet start, ample limits, counters cleared
    push_limits(s, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
    push_desc(T_FLIP, RCLASS_EXEMPT, 0, 1, 0, 0);
    cfg_wait();
    write_exposure(s, 0, 0, 0);
    quiet();

    case (kind)
      SWEEP_LIMITS: begin
        push_limits(s, make_limits(3, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
        void'(cfg_q.pop_back());
        want = seen ? RISK_ORDER_QTY : RISK_NONE;
      end
      SWEEP_DESC: begin
        t = T_FLIP;
        stage_desc(RCLASS_BUY, 0, 1, 1000, 2000);
        want = seen ? RISK_BAND : RISK_NONE;
      end
      SWEEP_KILL: want = seen ? RISK_KILL : RISK_NONE;
      SWEEP_KILL_ALL: want = seen ? RISK_KILL : RISK_NONE;
      SWEEP_ADJUST_SEEN, SWEEP_ADJUST_ORDER: begin
        if (kind == SWEEP_ADJUST_SEEN) begin
          if (counter == 2) begin
            push_limits(s, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd60));
          end else push_limits(s, make_limits(1000, 64'd1_000_000, 20, 20, 64'd1_000_000));
          cfg_wait();
          write_exposure(s, counter == 0 ? 18 : 0, counter == 1 ? 18 : 0, counter == 2 ? 18 : 0);
          want = seen ? RISK_NONE : (counter == 2 ? RISK_OPEN_NOTIONAL : RISK_OPEN_QTY);
        end else begin
          write_exposure(s, counter == 0 ? 10 : 0, counter == 1 ? 10 : 0, 10);
          want = RISK_NONE;
        end
        stage_amount(12);
      end
      SWEEP_EXPOSURE: begin
        stage_exposure(counter == 0 ? 998 : 0, counter == 1 ? 998 : 0, 0);
        want = RISK_OPEN_QTY;
      end
      default: begin
        // an earlier order of the session holds most of the room until its frame rolls back
        push_limits(s, make_limits(1000, 64'd1_000_000, 100, 100, 64'd1_000_000));
        cfg_wait();
        hold_frames = 1'b1;
        order(s, t, 4, 60, price, RISK_NONE, {note, " first frame"});
        qty  = 50;
        want = offset < 0 ? RISK_NONE : RISK_OPEN_QTY;
      end
    endcase
    cfg_wait();

    start   = cycle;
    pick_at = start + 4;
    when    = pick_at + offset;
    while (cycle <= pick_at + 12) begin
      if (cycle == when - 1) begin
        case (kind)
          SWEEP_LIMITS: cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_LIMITS, s, 0));
          SWEEP_DESC: cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_DESC, T_FLIP, 0));
          SWEEP_KILL: push_kill(s, 1'b1);
          SWEEP_ADJUST_SEEN, SWEEP_ADJUST_ORDER:
          cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, s, counter));
          SWEEP_EXPOSURE: begin
            installed[s] = 1'b0;
            cfg_push(1, RREG_CMD, cmd_word(RCMD_WRITE_EXP, s, 0));
          end
          default: ;
        endcase
      end
      if (cycle == when && kind == SWEEP_KILL_ALL) kill_all_d = 1'b1;
      if (cycle == when && kind == SWEEP_SHRINK) end_frame(p, 1'b1, cycle);
      if (cycle == when && kind == SWEEP_EXPOSURE) installed[s] = 1'b1;
      if (cycle == pick_at) begin
        if (can_pick(p, s)) order_now(p, s, t, 4, qty, price, note);
        else error($sformatf("%s: shrink of session %0d still waiting at the pick", note, s));
      end
      tick();
      if (cycle == when && cfg_busy && cfg_start != when - 1)
        $fatal(1, "testbench case %s: command started at %0d, not %0d", note, cfg_start, when - 1);
      if (cycle == pick_at + 1 && last_pick[s] == pick_at) intend(p, want, note);
    end
    quiet();
    push_exposure_read(s);
    cfg_wait();
    hold_frames = 1'b0;
    while (frame_q[p].size() > 0) end_frame(p, 1'b0, cycle);
    kill_all_d = 1'b0;
    if (kind == SWEEP_KILL) push_kill(s, 1'b0);
    cfg_wait();
  endtask

  task automatic test_visibility();
    for (int offset = -3; offset <= 9; offset++) begin
      sweep(SWEEP_LIMITS, offset, 0);
      sweep(SWEEP_DESC, offset, 0);
      sweep(SWEEP_KILL, offset, 0);
      sweep(SWEEP_KILL_ALL, offset, 0);
      for (int counter = 0; counter < 3; counter++) begin
        sweep(SWEEP_ADJUST_SEEN, offset, counter);
        sweep(SWEEP_ADJUST_ORDER, offset, counter);
      end
      if (offset < 0)
        for (int counter = 0; counter < 2; counter++) sweep(SWEEP_EXPOSURE, offset, counter);
      if (offset != 0)
        for (int counter = 0; counter < 2; counter++) sweep(SWEEP_SHRINK, offset, counter);
    end
  endtask

  // the grow of a pass is seen by the next check of the session from its verdict cycle on
  task automatic test_grow();
    int s;
    int p;
    s = 30;
    p = sess_port[s];
    push_limits(s, make_limits(1000, 64'd1_000_000, 100, 100, 64'd1_000_000));
    cfg_wait();
    for (int gap = RISK_VRD_CYCLES; gap <= RISK_VRD_CYCLES + 2; gap++) begin
      write_exposure(s, 0, 0, 0);
      quiet();
      order_now(p, s, T_BUY, 4, 60, 10, "first of two");
      repeat (gap) tick();
      order_now(p, s, T_BUY, 4, 50, 10, $sformatf("second, %0d cycles later", gap));
      tick();
      intend(p, RISK_OPEN_QTY, "grow seen");
      quiet();
    end
    // back to back on one port, other sessions each cycle
    write_exposure(s, 0, 0, 0);
    for (int k = 0; k < 8; k++) begin
      push_limits(32 + 2 * k, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
      push_limits(33 + 2 * k, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
    end
    cfg_wait();
    for (int k = 0; k < 8; k++) begin
      order_now(0, 32 + 2 * k, k % 2 ? T_SELL : T_BUY, 4, 10 + k, 20 + k, "back to back port 0");
      order_now(1, 33 + 2 * k, k % 3 ? T_BUY : T_EXEMPT, 4, 1001 - k, 20, "back to back port 1");
      tick();
    end
    quiet();
  endtask

  // both ports pick in one cycle while each session gets an adjust around it
  task automatic test_both_ports();
    int a;
    int b;
    int pick_at;
    int first;
    int second;
    for (int order_first = 0; order_first < 2; order_first++)
      for (int offset = -3; offset <= 1; offset++) begin
        a = 40;
        b = 41;
        push_limits(a, make_limits(1000, 64'd1_000_000, 20, 20, 64'd1_000_000));
        push_limits(b, make_limits(1000, 64'd1_000_000, 20, 20, 64'd1_000_000));
        cfg_wait();
        write_exposure(a, 18, 0, 0);
        write_exposure(b, 0, 18, 0);
        stage_amount(12);
        cfg_wait();
        quiet();
        pick_at = cycle + 4;
        first   = pick_at + offset;
        second  = first + 2;
        while (cycle <= pick_at + 10) begin
          if (cycle == first - 1)
            cfg_push(1, RREG_CMD, cmd_word(
                     RCMD_ADJUST, order_first ? b : a, order_first ? RCNT_SELL : RCNT_BUY));
          if (cycle == second - 1)
            cfg_push(1, RREG_CMD, cmd_word(
                     RCMD_ADJUST, order_first ? a : b, order_first ? RCNT_BUY : RCNT_SELL));
          if (cycle == pick_at) begin
            order_now(0, a, T_BUY, 4, 5, 20, $sformatf(
                      "port 0 beside port 1, adjusts at %0d", offset));
            order_now(1, b, T_SELL, 4, 5, 20, $sformatf(
                      "port 1 beside port 0, adjusts at %0d", offset));
          end
          tick();
          if (cycle == pick_at + 1) begin
            intend(0, (order_first ? second : first) <= pick_at ? RISK_NONE : RISK_OPEN_QTY,
                   "port 0");
            intend(1, (order_first ? first : second) <= pick_at ? RISK_NONE : RISK_OPEN_QTY,
                   "port 1");
          end
        end
        quiet();
        push_exposure_read(a);
        push_exposure_read(b);
        cfg_wait();
      end
  endtask

  // a limit cut while the check is in flight: the grow keeps to the limit the check read
  task automatic test_cut_in_flight();
    int s;
    int p;
    s = 42;
    p = sess_port[s];
    push_limits(s, make_limits(1000, 64'd1_000_000, 100, 100, 64'd1_000_000));
    cfg_wait();
    write_exposure(s, 0, 0, 0);
    push_limits(s, make_limits(1000, 64'd1_000_000, 10, 100, 64'd1_000_000));
    void'(cfg_q.pop_back());
    cfg_wait();
    order_now(p, s, T_BUY, 4, 50, 10, "check before the cut");
    tick();
    intend(p, RISK_NONE, "passes on the old limit");
    cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_LIMITS, s, 0));
    quiet();
    order(s, T_BUY, 4, 0, 10, RISK_OPEN_QTY, "zero quantity above the cut limit");
    expect_exposure(s, 50, 0, 500, "counter above its cut limit");
    push_adjust(s, RCNT_BUY, 40);
    cfg_wait();
    order(s, T_BUY, 4, 0, 10, RISK_NONE, "zero quantity back at the limit");
    write_exposure(s, 0, 0, 0);
  endtask

  // a shrink in force in the cycle of an adjust or of an exposure write of its session
  task automatic test_shrink_meets_host();
    int s;
    int p;
    int offered;
    s = 44;
    p = sess_port[s];
    push_limits(s, make_limits(1000, 64'd1_000_000, 1000, 1000, 64'd1_000_000));
    cfg_wait();
    for (int kind = 0; kind < 2; kind++)
      for (int offset = -1; offset <= 2; offset++) begin
        write_exposure(s, 0, 0, 0);
        hold_frames = 1'b1;
        order(s, T_BUY, 4, 30, 10, RISK_NONE, "frame to roll back beside the host");
        hold_frames = 1'b0;
        if (kind == 0) stage_amount(20);
        else stage_exposure(100, 7, 64'd5000);
        cfg_wait();
        installed[s] = kind == 0;
        offered = cycle + 2;
        while (cycle <= offered + 4) begin
          // the shrink offered in cycle Y is in force in Y + 1, as is a command started in Y
          if (cycle == offered + offset)
            cfg_push(1, RREG_CMD, cmd_word(kind == 0 ? RCMD_ADJUST : RCMD_WRITE_EXP, s, RCNT_BUY));
          if (cycle == offered) end_frame(p, 1'b1, cycle);
          tick();
        end
        quiet();
        installed[s] = 1'b1;
        push_exposure_read(s);
        cfg_wait();
      end
    write_exposure(s, 0, 0, 0);
  endtask

  // random traffic

  int tpl_pool[$];

  function automatic risk_limits_t random_limits();
    risk_limits_t limits;
    logic [31:0] qty_cap;
    case (rand_range(
        0, 19
    ))
      0: return '1;
      1: return '0;
      default: begin
        qty_cap               = 32'(rand_range(1, 1000));
        limits.order_qty      = qty_cap;
        limits.order_notional = 64'(qty_cap) * 64'(rand_range(100, 8000));
        limits.open_buy       = qty_cap * 32'(rand_range(1, 10));
        limits.open_sell      = qty_cap * 32'(rand_range(1, 10));
        limits.open_notional  = limits.order_notional * 64'(rand_range(1, 10));
        if (chance(5)) limits.open_notional = '1;
        if (chance(5)) limits.order_notional = '1;
        return limits;
      end
    endcase
  endfunction

  function automatic void random_desc(int t);
    int     cls;
    price_t low;
    cls = rand_range(0, 9) < 2 ? RCLASS_EXEMPT : (chance(50) ? RCLASS_BUY : RCLASS_SELL);
    if (chance(4)) cls = 3;
    low = price_t'(rand_range(0, 5000));
    if (chance(10)) push_desc(t, cls, rand_range(0, 3), rand_range(0, 3), 0, '1);
    else if (chance(4)) push_desc(t, cls, rand_range(0, 3), rand_range(0, 3), low + 10, low);
    else
      push_desc(t, cls, rand_range(0, 3), rand_range(0, 3), low, low + price_t'(rand_range(0, 5000
                )));
  endfunction

  function automatic void random_widths(int t);
    for (int k = 0; k < NUM_SLOTS; k++) width_d[t][k] = chance(40) ? 4'd4 : 4'(rand_range(1, 8));
  endfunction

  function automatic logic [63:0] random_raw(logic [31:0] value, int width);
    logic [63:0] raw;
    raw = 64'(value);
    if (width > 4 && chance(12)) raw[8*rand_range(4, width-1)+:8] = 8'(rand_range(1, 255));
    return raw;
  endfunction

  function automatic void random_pick(int p);
    int                  s;
    int                  t;
    int                  e;
    int                  cnt;
    logic         [31:0] qty;
    logic         [31:0] price;
    risk_desc_t          desc;
    risk_limits_t        limits;
    bit                  found;
    bit                  copy;

    found = 1'b0;
    // the session whose verdict is due now is a favourite, to pick in its grow cycle
    for (int k = 0; k < NUM_SESSIONS && !found; k++)
    if (last_pick[k] + RISK_VRD_CYCLES == cycle && can_pick(p, k) && chance(50)) begin
      s     = k;
      found = 1'b1;
    end
    for (int tries = 0; tries < 8 && !found; tries++) begin
      s     = rand_range(0, NUM_SESSIONS - 1);
      found = can_pick(p, s);
    end
    if (!found) return;

    t      = tpl_pool[rand_range(0, tpl_pool.size()-1)];
    desc   = desc_m[t];
    limits = limits_m[s];
    cnt    = chance(70) ? 4 : rand_range(0, 4);
    case (rand_range(
        0, 9
    ))
      0: qty = limits.order_qty;
      1: qty = limits.order_qty + 1;
      2: qty = 0;
      3: qty = chance(50) ? '1 : $urandom;
      4: qty = 32'(rand_range(1, 20));
      default:
      qty = 32'(rand_range(0, int'(limits.order_qty > 2000 ? 2000 : limits.order_qty) + 2));
    endcase
    case (rand_range(
        0, 9
    ))
      0: price = desc.band.price_min;
      1: price = desc.band.price_max;
      2: price = desc.band.price_min - 1;
      3: price = desc.band.price_max + 1;
      4: price = $urandom;
      default:
      price = desc.band.price_max >= desc.band.price_min && desc.band.price_max - desc.band.price_min < 100000
          ? desc.band.price_min + price_t'($urandom % (desc.band.price_max - desc.band.price_min + 1))
          : price_t'(rand_range(1, 10000));
    endcase
    e    = free_entry();
    copy = chance(50);
    set_fields(e, copy, t, random_raw(qty, int'(width_d[t][desc.sel.qty_slot])), random_raw(
               desc.sel.qty_slot == desc.sel.price_slot ? qty : price,
               int'(width_d[t][desc.sel.price_slot])
               ));
    pick(p, s, t, cnt, e, copy, "");
  endfunction

  function automatic void random_cfg();
    int s;
    int t;
    case (rand_range(
        0, 39
    ))
      0, 1, 2, 3, 4, 5, 6, 7: push_limits(rand_range(0, NUM_SESSIONS - 1), random_limits());
      8, 9, 10, 11: begin
        t = tpl_pool[rand_range(0, tpl_pool.size()-1)];
        random_desc(t);
      end
      12, 13, 14, 15, 16, 17, 18, 19: begin
        s = rand_range(0, NUM_SESSIONS - 1);
        case (rand_range(
            0, 3
        ))
          0: push_adjust(s, rand_range(0, 2), rand64());
          1: push_adjust(s, rand_range(0, 2), 64'(rand_range(0, 3000)));
          default:
          push_adjust(s, 2, rand_range(0, 1) ? expo_m[s].notional / 2 : 64'(rand_range(0, 1_000_000
                      )));
        endcase
      end
      20, 21: begin
        // a few sessions killed at a time
        s = rand_range(0, NUM_SESSIONS - 1);
        if (kill_m != '0 && chance(70)) while (!kill_m[s]) s = (s + 1) % NUM_SESSIONS;
        push_kill(s, !kill_m[s]);
      end
      22, 23, 24, 25: push_exposure_read(rand_range(0, NUM_SESSIONS - 1));
      26, 27: begin
        s = rand_range(0, NUM_SESSIONS - 1);
        // frames of the session may still roll back while its counters are written
        if (installed[s] && !reinstall[s] && cycle >= last_pick[s] + RISK_VRD_CYCLES) begin
          installed[s] = 1'b0;
          reinstall[s] = 1'b1;
          if (frames_open[s] == 0 && shrinks_waiting[s] == 0)
            sess_port[s] = rand_range(0, NUM_PORTS - 1);
          stage_exposure(32'(rand_range(0, 3000)), 32'(rand_range(0, 3000)), chance(10
                         ) ? rand64() : 64'(rand_range(0, 10_000_000)));
          cfg_push(1, RREG_CMD, cmd_word(RCMD_WRITE_EXP, s, 0));
        end
      end
      28: begin
        logic [15:0] addr;
        addr = 16'(4 * rand_range(4, STAGE_WORDS - 1));
        if (is_stage(addr)) cfg_push(0, addr, 0);
      end
      29: begin
        case (rand_range(
            0, 4
        ))
          0:
          cfg_push(1, RREG_CMD, cmd_word(
                   risk_op_e'(rand_range(4, 7)), rand_range(0, 127), rand_range(0, 3)));
          1: cfg_push(1, RREG_CMD, cmd_word(RCMD_COMMIT_LIMITS, 64 + rand_range(0, 63), 0));
          2: cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, rand_range(0, 63), 3));
          3: cfg_push(1, RREG_CMD, cmd_word(RCMD_WRITE_EXP, 64 + rand_range(0, 63), 0));
          default: cfg_push(1, RREG_EXPOSURE_BASE + 16'(4 * rand_range(0, 255)), $urandom);
        endcase
        cfg_push(0, RREG_CMD, 0);
      end
      30: cfg_push(0, RREG_KILL_LO, 0);
      31: begin
        logic [15:0] addr;
        addr = chance(50) ? 16'(4 * rand_range(STAGE_WORDS, 255)) : 16'(4 * rand_range(512, 16383));
        if (!is_stage(addr)) begin
          cfg_push(1, addr, $urandom);
          cfg_push(0, addr, 0);
        end
      end
      32: begin
        s = rand_range(0, NUM_SESSIONS - 1);
        stage_amount(64'(rand_range(0, 500)));
        cfg_push(1, RREG_CMD, cmd_word(RCMD_ADJUST, s, rand_range(0, 2)
                 ) | ($urandom & 32'hffff_c880));
        cfg_push(0, RREG_CMD, 0);
      end
      default: ;
    endcase
  endfunction

  task automatic random_phase(int cycles, int pick_pct, int cfg_pct);
    for (int n = 0; n < cycles; n++) begin
      for (int p = 0; p < NUM_PORTS; p++)
      if (chance(pick_pct) && (burst || occupancy(p) < MAX_OCCUPANCY)) random_pick(p);
      if (cfg_q.size() == 0 && chance(cfg_pct)) random_cfg();
      if (kill_all_d ? chance(10) : $urandom % 400 == 0) kill_all_d = !kill_all_d;
      // noise in the field store and new widths where no check is in flight
      begin
        int e;
        int t;
        e = rand_range(0, NUM_ENTRIES - 1);
        if (!entry_busy[e])
          for (int k = 0; k < NUM_SLOTS; k++) fields_m[e][rand_range(0, 1)][k] = rand64();
        t = tpl_pool[rand_range(0, tpl_pool.size()-1)];
        if (tpl_inflight[t] == 0 && !(chk_valid_d[0] && chk_d[0].tpl == t)
            && !(chk_valid_d[1] && chk_d[1].tpl == t) && $urandom % 50 == 0)
          random_widths(t);
      end
      tick();
    end
  endtask

  task automatic random_setup();
    tpl_pool.delete();
    for (int t = 0; t < 24; t++) tpl_pool.push_back(t);
    for (int t = 120; t < 128; t++) tpl_pool.push_back(t);
    foreach (tpl_pool[i]) begin
      random_widths(tpl_pool[i]);
      random_desc(tpl_pool[i]);
    end
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      sess_port[s] = rand_range(0, NUM_PORTS - 1);
      if (!chance(5)) push_limits(s, random_limits());
    end
    cfg_wait();
  endtask

  task automatic drain();
    int start;
    start = cycle;
    while (inflight[0] > 0 || inflight[1] > 0 || frame_q[0].size() > 0 || frame_q[1].size() > 0
           || shrink_q[0].size() > 0 || shrink_q[1].size() > 0 || shrink_held[0] || shrink_held[1]
           || cfg_busy || cfg_q.size() > 0) begin
      for (int p = 0; p < NUM_PORTS; p++)
      for (int i = 0; i < frame_q[p].size(); i++)
      if (frame_q[p][i].resolve > cycle + 40) frame_q[p][i].resolve = cycle;
      tick();
      if (cycle - start > 5000) $fatal(1, "drain stuck");
    end
    kill_all_d = 1'b0;
  endtask

  task automatic final_readback();
    drain();
    for (int s = 0; s < NUM_SESSIONS; s++) push_exposure_read(s);
    cfg_push(0, RREG_KILL_LO, 0);
    cfg_push(0, RREG_KILL_HI, 0);
    cfg_push(0, RREG_CMD, 0);
    cfg_wait();
  endtask

  task automatic test_random(int cycles);
    cfg_gap_max  = 2;
    frame_life   = 30;
    rollback_pct = 35;
    shrink_delay = 3;
    random_setup();
    random_phase(cycles, 60, 30);
    // full rate on both ports with every frame committed at once
    drain();
    burst      = 1'b1;
    frame_life = 0;
    random_phase(cycles / 8, 100, 20);
    drain();
    burst      = 1'b0;
    frame_life = 30;
    // speculation off, one check per port at a time
    spec_clear = 1'b1;
    random_phase(cycles / 4, 80, 30);
    spec_clear = 1'b0;
    random_phase(cycles / 4, 90, 40);
    final_readback();
    for (int r = 0; r < 8; r++)
      if (reason_seen[r] == 0) error($sformatf("random traffic never reached reason %0d", r));
    if (shrink_count == 0 || exempt_seen == 0 || added_seen == 0)
      error("random traffic without shrinks, passes or exempt orders");
    $display("reasons %p, %0d exempt, %0d passes with a grow", reason_seen, exempt_seen,
             added_seen);
  endtask

  // reset in the middle of traffic, then a request and a command in the first cycle after it
  task automatic test_reset(int rounds);
    cfg_gap_max  = 1;
    frame_life   = 20;
    rollback_pct = 40;
    shrink_delay = 2;
    for (int round = 0; round < rounds; round++) begin
      random_setup();
      random_phase(rand_range(100, 600), 70, 30);
      rst_n_d = 1'b0;
      for (int n = rand_range(2, 5); n > 0; n--) begin
        // no request is taken in reset
        chk_valid_d = 2'(rand_range(0, 3));
        chk_d       = {$urandom, $urandom, $urandom};
        tick();
      end
      rst_n_d = 1'b1;
      for (int t = 0; t < NUM_TEMPLATES; t++) set_widths(t, 4, 4, 4, 4);
      sess_port[0] = 0;
      sess_port[1] = 1;
      order_now(0, 0, round % 2 ? T_BUY : T_EXEMPT, 4, 5, 5, "first cycle after reset");
      order_now(1, 1, T_BUY, 4, 0, 0, "first cycle after reset");
      push_kill(3, 1'b1);
      tick();
      if (cfg_start != cycle - 1)
        $fatal(1, "testbench: command after reset not in the first cycle");
      intend(0, RISK_NONE, "exempt after reset");
      intend(1, RISK_NONE, "every template exempt after reset");
      quiet();
      // every register and counter is back at zero
      for (int w = 0; w < STAGE_WORDS; w++) if (is_stage(16'(4 * w))) cfg_push(0, 16'(4 * w), 0);
      cfg_push(0, RREG_CMD, 0);
      cfg_push(0, RREG_KILL_LO, 0);
      for (int s = 0; s < NUM_SESSIONS; s += 7) push_exposure_read(s);
      push_kill(3, 1'b0);
      cfg_wait();
      push_desc(T_BUY, RCLASS_BUY, 0, 1, 0, '1);
      cfg_wait();
      order(2, T_BUY, 4, 1, 1, RISK_ORDER_QTY, "limits zero after reset");
    end
    final_readback();
  endtask

  initial begin
    int cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 50000;
    model_reset();
    rst_n_d = 1'b0;
    run(8);
    rst_n_d = 1'b1;
    tick();
    case (test_name)
      "directed": begin
        test_registers();
        directed_setup();
        test_errors();
        test_exempt();
        test_limits();
        test_precedence();
        test_fields();
        test_maxima();
        test_saturation();
        test_grow();
        test_cut_in_flight();
        test_shrink_meets_host();
        test_visibility();
        test_both_ports();
        final_readback();
      end
      "random": test_random(cycles);
      "reset":  test_reset(4);
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    run(10);
    if (errors == 0)
      $display(
          "PASS tb_gsk_risk %s: %0d verdicts, %0d config accesses, %0d shrinks in %0d cycles",
          test_name,
          verdicts,
          cfg_count,
          shrink_count,
          cycle
      );
    else $display("FAIL tb_gsk_risk %s: %0d mismatches", test_name, errors);
    $finish;
  end

endmodule

module gsk_build_cfg
  import gsk_pkg::*;
  import gsk_build_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_cfg_valid,
    input  cfg_req_t i_cfg_req,
    output logic     o_cfg_done,
    output cfg_rsp_t o_cfg_rsp,

    output tpl_info_t [NUM_TEMPLATES-1:0] o_tpl_info,

    // slot widths, copied from the descriptor RAM
    output gsk_risk_pkg::slot_widths_t [NUM_TEMPLATES-1:0] o_tpl_width,

    // the template addressed by the request being served
    output tpl_t o_tpl,
    input  logic i_in_use,
    input  logic i_held,

    output logic      o_tpl_req,
    output logic      o_tpl_we,
    output tpl_addr_t o_tpl_addr,
    output row_t      o_tpl_wdata,
    input  logic      i_tpl_grant,
    input  row_t      i_tpl_rdata,

    output logic  o_desc_rd_req,
    input  logic  i_desc_rd_grant,
    input  desc_t i_desc_rdata,
    output logic  o_desc_wr_en,
    output desc_t o_desc_wr_data,

    output logic o_refused
);

  localparam int SUMS = NUM_SLOTS + 1;
  localparam int BASE = NUM_SLOTS;
  localparam int ROW_WORDS = ROW_BYTES / 2;
  localparam int ROW_SUM_W = 16 + $clog2(ROW_WORDS);
  localparam int ACC_W = 16 + $clog2(ROW_WORDS * TPL_ROWS);

  typedef enum logic [3:0] {
    CFG_SWEEP,
    CFG_IDLE,
    CFG_CHECK,
    CFG_TPL_READ,
    CFG_TPL_WAIT,
    CFG_TPL_WRITE,
    CFG_DESC_READ,
    CFG_DESC_WAIT,
    CFG_DESC_WRITE,
    CFG_WALK,
    CFG_DONE
  } cfg_state_e;

  typedef enum logic [1:0] {
    AREA_TPL,
    AREA_DESC,
    AREA_NONE
  } area_e;

  cfg_state_e                                      state_r;
  cfg_req_t                                        req_r;
  area_e                                           area;
  tpl_t                                            tpl;
  logic       [              1:0]                  field;
  logic                                            locked;
  logic       [        ROW_W-1:0]                  row;
  logic       [              1:0]                  word;
  logic                                            enable_cmd_r;

  logic       [NUM_TEMPLATES-1:0]                  enabled_r;
  logic       [NUM_TEMPLATES-1:0][  TPL_LEN_W-1:0] len_r;
  logic       [NUM_TEMPLATES-1:0][PATCH_CNT_W-1:0] slots_r;

  // descriptor sweep after reset
  tpl_t                                            sweep_r;
  logic                                            sweep_ret_r;
  tpl_t                                            sweep_ret_tpl_r;
  logic                                            sweep_load_r;
  tpl_t                                            sweep_load_tpl_r;

  row_t                                            row_r;
  desc_t                                           desc_r;
  desc_t                                           desc_merged;
  logic                                            layout_ok;
  logic                                            layout_ok_r;

  // walk of the template rows at enable
  logic       [          ROW_W:0]                  walk_issue_r;
  logic       [          ROW_W:0]                  walk_done_r;
  logic                                            walk_ret_r;
  logic       [        ROW_W-1:0]                  walk_ret_row_r;
  logic                                            fold_valid_r;
  logic                                            row_sum_valid_r;
  row_t       [         SUMS-1:0]                  masked;
  row_t       [         SUMS-1:0]                  masked_r;
  logic       [         SUMS-1:0][  ROW_SUM_W-1:0] row_sum_r;
  logic       [         SUMS-1:0][      ACC_W-1:0] acc_r;

  // request decode
  always_comb begin
    if (!req_r.addr[15]) begin
      area = AREA_TPL;
      tpl  = req_r.addr[14:8];
    end else if (req_r.addr[14:11] == '0) begin
      area = AREA_DESC;
      tpl  = req_r.addr[10:4];
    end else begin
      area = AREA_NONE;
      tpl  = req_r.addr[10:4];
    end
  end

  assign field = req_r.addr[3:2];
  assign row = req_r.addr[7:4];
  assign word = req_r.addr[3:2];
  assign locked = enabled_r[tpl] || i_in_use || i_held;
  assign o_tpl = state_r == CFG_SWEEP ? sweep_r : tpl;

  function automatic logic slot_legal(input slot_t slot, input logic [TPL_LEN_W-1:0] len);
    return !slot.enable || (slot.width != '0 && slot.width <= WIDTH_W'(MAX_SLOT_BYTES)
        && TPL_LEN_W'(slot.offset) + TPL_LEN_W'(slot.width) <= len);
  endfunction

  function automatic logic slots_apart(input slot_t first, input slot_t second);
    logic [TPL_LEN_W-1:0] first_end;
    logic [TPL_LEN_W-1:0] second_end;
    first_end  = TPL_LEN_W'(first.offset) + TPL_LEN_W'(first.width);
    second_end = TPL_LEN_W'(second.offset) + TPL_LEN_W'(second.width);
    return !first.enable || !second.enable || first_end <= TPL_LEN_W'(second.offset)
        || second_end <= TPL_LEN_W'(first.offset);
  endfunction

  always_comb begin
    logic [TPL_LEN_W-1:0] len;
    len = i_desc_rdata.len;
    layout_ok = len != '0 && len <= TPL_LEN_W'(TPL_BYTES);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      layout_ok = layout_ok && slot_legal(i_desc_rdata.slot[k], len);
      if (k > 0) begin
        layout_ok = layout_ok && (i_desc_rdata.slot[k-1].enable || !i_desc_rdata.slot[k].enable);
      end
      for (int j = k + 1; j < NUM_SLOTS; j++) begin
        layout_ok = layout_ok && slots_apart(i_desc_rdata.slot[k], i_desc_rdata.slot[j]);
      end
    end
  end

  // length or slot word merge
  always_comb begin
    int first;
    desc_merged = i_desc_rdata;
    first = field == DESC_SLOTS_HI ? 2 : 0;
    if (field == DESC_LEN) begin
      desc_merged.len = req_r.wdata[TPL_LEN_W-1:0];
    end else begin
      for (int half = 0; half < 2; half++) begin
        desc_merged.slot[first+half].offset = req_r.wdata[16*half+:8];
        desc_merged.slot[first+half].width  = req_r.wdata[16*half+8+:4];
        desc_merged.slot[first+half].enable = req_r.wdata[16*half+15];
      end
    end
  end

  function automatic logic [31:0] slot_word(input slot_t low, input slot_t high);
    return {high.enable, 3'd0, high.width, high.offset, low.enable, 3'd0, low.width, low.offset};
  endfunction

  function automatic logic [PATCH_CNT_W-1:0] count_slots(input slot_t [NUM_SLOTS-1:0] slot);
    logic [PATCH_CNT_W-1:0] count;
    count = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      count = count + PATCH_CNT_W'(slot[k].enable);
    end
    return count;
  endfunction

  // The length, slot count and slot widths of every template are copies of
  // its descriptor, taken at every descriptor write and by a sweep of the RAM
  // after reset. The descriptor survives a reset, so the copies are read back
  // rather than cleared.
  gsk_risk_pkg::slot_widths_t [NUM_TEMPLATES-1:0] widths_r;
  logic width_write;

  // engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= CFG_SWEEP;
      enabled_r    <= '0;
      len_r        <= '0;
      slots_r      <= '0;
      widths_r     <= '0;
      o_cfg_rsp    <= '0;
      o_refused    <= 1'b0;
      enable_cmd_r <= 1'b0;
      walk_issue_r <= '0;
      sweep_r      <= '0;
    end else begin
      o_refused <= 1'b0;
      if (sweep_load_r) begin
        len_r[sweep_load_tpl_r]   <= desc_r.len;
        slots_r[sweep_load_tpl_r] <= count_slots(desc_r.slot);
        for (int k = 0; k < NUM_SLOTS; k++) begin
          widths_r[sweep_load_tpl_r][k] <= desc_r.slot[k].width;
        end
      end
      case (state_r)
        CFG_SWEEP: begin
          if (i_desc_rd_grant) begin
            sweep_r <= sweep_r + 1'b1;
            if (sweep_r == tpl_t'(NUM_TEMPLATES - 1)) begin
              state_r <= CFG_IDLE;
            end
          end
        end

        CFG_IDLE: begin
          if (i_cfg_valid) begin
            state_r      <= CFG_CHECK;
            o_cfg_rsp    <= '0;
            enable_cmd_r <= 1'b0;
          end
        end

        CFG_CHECK: begin
          state_r <= CFG_DONE;
          if (area == AREA_NONE) begin
            o_cfg_rsp.err <= 1'b1;
            o_refused     <= req_r.write;
          end else if (area == AREA_TPL) begin
            if (req_r.write && locked) begin
              o_cfg_rsp.err <= 1'b1;
              o_refused     <= 1'b1;
            end else begin
              state_r <= CFG_TPL_READ;
            end
          end else if (field == DESC_CTRL && req_r.write) begin
            if (!req_r.wdata[0]) begin
              enabled_r[tpl] <= 1'b0;
            end else if (enabled_r[tpl] || i_in_use || i_held) begin
              o_cfg_rsp.err <= 1'b1;
              o_refused     <= 1'b1;
            end else begin
              enable_cmd_r <= 1'b1;
              state_r      <= CFG_DESC_READ;
            end
          end else if (req_r.write && locked) begin
            o_cfg_rsp.err <= 1'b1;
            o_refused     <= 1'b1;
          end else begin
            state_r <= CFG_DESC_READ;
          end
        end

        CFG_TPL_READ: begin
          if (i_tpl_grant) begin
            state_r <= CFG_TPL_WAIT;
          end
        end

        CFG_TPL_WAIT: begin
          o_cfg_rsp.rdata <= req_r.write ? '0 : i_tpl_rdata[32*word+:32];
          state_r <= req_r.write ? CFG_TPL_WRITE : CFG_DONE;
        end

        CFG_TPL_WRITE: begin
          if (i_tpl_grant) begin
            state_r <= CFG_DONE;
          end
        end

        CFG_DESC_READ: begin
          if (i_desc_rd_grant) begin
            state_r <= CFG_DESC_WAIT;
          end
        end

        CFG_DESC_WAIT: begin
          state_r <= CFG_DONE;
          if (enable_cmd_r) begin
            if (layout_ok) begin
              state_r      <= CFG_WALK;
              walk_issue_r <= '0;
            end else begin
              o_cfg_rsp.err <= 1'b1;
              o_refused     <= 1'b1;
            end
          end else if (field == DESC_CTRL) begin
            o_cfg_rsp.rdata <= {i_desc_rdata.base_sum, 14'd0, i_in_use || i_held, enabled_r[tpl]};
          end else if (!req_r.write && field == DESC_LEN) begin
            o_cfg_rsp.rdata <= 32'(i_desc_rdata.len);
          end else if (!req_r.write) begin
            o_cfg_rsp.rdata <= field == DESC_SLOTS_HI ?
                slot_word(i_desc_rdata.slot[2], i_desc_rdata.slot[3]) :
                slot_word(i_desc_rdata.slot[0], i_desc_rdata.slot[1]);
          end else begin
            state_r <= CFG_DESC_WRITE;
          end
        end

        CFG_WALK: begin
          if (o_tpl_req && i_tpl_grant) begin
            walk_issue_r <= walk_issue_r + 1'b1;
          end
          if (walk_done_r == (ROW_W + 1)'(TPL_ROWS)) begin
            state_r <= CFG_DESC_WRITE;
          end
        end

        CFG_DESC_WRITE: begin
          state_r <= CFG_DONE;
          for (int k = 0; k < NUM_SLOTS; k++) begin
            widths_r[tpl][k] <= desc_r.slot[k].width;
          end
          len_r[tpl]   <= desc_r.len;
          slots_r[tpl] <= count_slots(desc_r.slot);
          if (enable_cmd_r) begin
            enabled_r[tpl] <= 1'b1;
          end
        end

        default: begin
          state_r <= CFG_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == CFG_IDLE && i_cfg_valid) begin
      req_r <= i_cfg_req;
    end
    if (state_r == CFG_TPL_WAIT) begin
      row_r <= i_tpl_rdata;
      row_r[32*word+:32] <= req_r.wdata;
    end
    // the sweep passes through desc_r to keep the RAM output off the copies
    if (sweep_ret_r) begin
      desc_r <= i_desc_rdata;
    end
    if (state_r == CFG_DESC_WAIT) begin
      desc_r      <= enable_cmd_r ? i_desc_rdata : desc_merged;
      layout_ok_r <= layout_ok;
    end
    if (state_r == CFG_WALK && walk_done_r == (ROW_W + 1)'(TPL_ROWS)) begin
      desc_r.base_sum <= gsk_crc_pkg::csum_fold32(32'(acc_r[BASE]));
      for (int k = 0; k < NUM_SLOTS; k++) begin
        desc_r.default_sum[k] <= gsk_crc_pkg::csum_fold32(32'(acc_r[k]));
      end
    end
  end

  assign o_cfg_done = state_r == CFG_DONE;

  // ram requests
  always_comb begin
    o_tpl_req   = 1'b0;
    o_tpl_we    = 1'b0;
    o_tpl_addr  = {tpl, row};
    o_tpl_wdata = row_r;
    case (state_r)
      CFG_TPL_READ: o_tpl_req = 1'b1;
      CFG_TPL_WRITE: begin
        o_tpl_req = 1'b1;
        o_tpl_we  = 1'b1;
      end
      CFG_WALK: begin
        o_tpl_req  = walk_issue_r < (ROW_W + 1)'(TPL_ROWS);
        o_tpl_addr = {tpl, walk_issue_r[ROW_W-1:0]};
      end
      default: ;
    endcase
  end

  assign o_desc_rd_req  = state_r == CFG_DESC_READ || state_r == CFG_SWEEP;
  assign o_desc_wr_en   = state_r == CFG_DESC_WRITE;
  assign o_desc_wr_data = desc_r;

  // sums at enable
  always_comb begin
    for (int i = 0; i < ROW_BYTES; i++) begin
      logic [TPL_LEN_W-1:0] position;
      logic                 in_slot;
      logic [          7:0] data;
      // byte 0 of a row is the first payload byte, the high byte of a word
      position = TPL_LEN_W'({walk_ret_row_r, 4'(i)});
      data = i_tpl_rdata[8*i+:8];
      in_slot = 1'b0;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        logic hit;
        hit = desc_r.slot[k].enable && position >= TPL_LEN_W'(desc_r.slot[k].offset)
            && position < TPL_LEN_W'(desc_r.slot[k].offset) + TPL_LEN_W'(desc_r.slot[k].width);
        in_slot = in_slot || hit;
        masked[k][8*(ROW_BYTES-1-i)+:8] = hit ? data : 8'd0;
      end
      masked[BASE][8*(ROW_BYTES-1-i)+:8] = !in_slot && position < desc_r.len ? data : 8'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_ret_r <= 1'b0;
      sweep_load_r <= 1'b0;
      walk_ret_r <= 1'b0;
      fold_valid_r <= 1'b0;
      row_sum_valid_r <= 1'b0;
      walk_done_r <= '0;
    end else begin
      sweep_ret_r <= state_r == CFG_SWEEP && i_desc_rd_grant;
      sweep_load_r <= sweep_ret_r;
      walk_ret_r <= state_r == CFG_WALK && o_tpl_req && i_tpl_grant;
      fold_valid_r <= walk_ret_r;
      row_sum_valid_r <= fold_valid_r;
      if (state_r != CFG_WALK) begin
        walk_done_r <= '0;
      end else if (row_sum_valid_r) begin
        walk_done_r <= walk_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_ret_tpl_r  <= sweep_r;
    sweep_load_tpl_r <= sweep_ret_tpl_r;
    if (state_r == CFG_WALK && o_tpl_req && i_tpl_grant) begin
      walk_ret_row_r <= walk_issue_r[ROW_W-1:0];
    end
    if (walk_ret_r) begin
      masked_r <= masked;
    end
    // row and template sums carry no end-around carry and are folded once
    // when the walk ends, which gives the same sums as one's-complement adds
    if (fold_valid_r) begin
      for (int s = 0; s < SUMS; s++) begin
        logic [ROW_SUM_W-1:0] row_sum;
        row_sum = '0;
        for (int w = 0; w < ROW_WORDS; w++) begin
          row_sum = row_sum + ROW_SUM_W'(masked_r[s][16*w+:16]);
        end
        row_sum_r[s] <= row_sum;
      end
    end
    if (state_r != CFG_WALK) begin
      acc_r <= '0;
    end else if (row_sum_valid_r) begin
      for (int s = 0; s < SUMS; s++) begin
        acc_r[s] <= acc_r[s] + ACC_W'(row_sum_r[s]);
      end
    end
  end

  // exported template facts
  always_comb begin
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      o_tpl_info[t].enabled = enabled_r[t];
      o_tpl_info[t].len     = len_r[t];
      o_tpl_info[t].slots   = slots_r[t];
    end
  end

  assign o_tpl_width = widths_r;
  assign width_write = state_r == CFG_DESC_WRITE;

`ifndef SYNTHESIS
  request_held_while_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != CFG_SWEEP && state_r != CFG_IDLE && state_r != CFG_DONE |-> i_cfg_valid && $stable(
      i_cfg_req
  ));

  enable_only_with_legal_layout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CFG_DESC_WRITE && enable_cmd_r |-> layout_ok_r);

  enable_walk_only_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CFG_WALK |-> !enabled_r[tpl]);

  no_template_write_while_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tpl_req && o_tpl_we |-> !locked);

  walk_reads_sixteen_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(walk_issue_r) <= TPL_ROWS && int'(walk_done_r) <= TPL_ROWS);

  // the widths seen by the risk check hold while the template can be used
  gsk_risk_pkg::slot_widths_t desc_widths;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      desc_widths[k] = desc_r.slot[k].width;
    end
  end

  width_write_while_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) width_write |-> !enabled_r[tpl]);

  widths_follow_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_wr_en |=> widths_r[$past(
      tpl
  )] === $past(
      desc_widths
  ));

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_width_check
    width_stable_while_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) enabled_r[t] |=> $stable(widths_r[t]));
  end

  done_is_a_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_done |=> !o_cfg_done);

  // the copies of the length and slot count follow the descriptor
  copies_follow_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_wr_en |=> len_r[$past(
      tpl
  )] === $past(
      desc_r.len
  ) && slots_r[$past(
      tpl
  )] === $past(
      count_slots(desc_r.slot)
  ));

  copies_follow_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_load_r |=> len_r[$past(
      sweep_load_tpl_r
  )] === $past(
      desc_r.len
  ) && slots_r[$past(
      sweep_load_tpl_r
  )] === $past(
      count_slots(desc_r.slot)
  ));

  // Field-store reads go ahead of the sweep. None are made before the
  // initialization sweep of the block has ended, so the sweep never waits.
  sweep_never_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CFG_SWEEP |-> i_desc_rd_grant);

  no_descriptor_work_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CFG_SWEEP || sweep_ret_r || sweep_load_r |-> !o_desc_wr_en && state_r != CFG_DESC_WAIT);

  enabled_only_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CFG_SWEEP |-> enabled_r == '0);
`endif

endmodule

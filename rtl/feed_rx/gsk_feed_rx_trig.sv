module gsk_feed_rx_trig
  import gsk_pkg::*;
  import gsk_feed_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input logic        i_sof,
    input logic        i_eof,
    input logic [31:0] i_data,
    input logic [15:0] i_byte_cnt,
    input logic        i_fcs_ok,
    input logic [ 3:0] i_err_kind,

    input logic [15:0] i_ahead_data,
    input logic [ 1:0] i_ahead_ctrl,
    // what the ahead register takes at this edge
    input logic [15:0] i_pins_data,
    input logic [ 1:0] i_pins_ctrl,

    input logic i_start_init,
    input ts_t  i_start_ts,
    input cyc_t i_start_cyc,

    input pos_t          i_pos,
    input logic          i_hdr_word,
    input logic          i_tag_word,
    input logic          i_tagged,
    input logic   [15:0] i_ip_len,
    input logic   [15:0] i_udp_len,
    input logic          i_udp_csum_zero,
    input check_e        i_check,

    input cyc_t i_cycle,
    input logic i_raw_fwd,

    output trig_id_t  o_hdr_id,
    output logic      o_hdr_valid,
    output trig_hdr_t o_hdr,
    output logic      o_fld_valid,
    output patches_t  o_fld,
    output logic      o_vrd_valid,
    output verdict_t  o_vrd,

    output logic o_fwd,

    output logic [FST_COUNT-1:0] o_stat
);

  localparam int NUM_HALVES = NUM_SLOTS * 4;
  localparam word_t LAST_WORD = '1;

  // frame tracking
  word_t                               word;
  word_t                               word_nxt_r;
  logic                                frame_on;
  logic                                frame_on_r;
  logic                                decided;
  logic                                decided_r;
  logic                                trig_frame;
  logic                                trig_frame_r;
  logic                                at_hdr_word;
  logic                                ahead_ok;
  logic                                ahead_end_r;
  logic                                hdr_fire;
  logic                                early_end;

  // trigger bytes
  logic        [           15:0]       id_head_r;
  trig_id_t                            id_r;
  logic        [            7:0]       session_byte;
  logic        [            7:0]       tpl_byte;
  logic        [            7:0]       count_byte;
  logic        [            7:0]       reserved_byte;
  logic                                count_ok;
  logic                                pins_len_bad;
  logic                                count_bad_r;
  logic                                malformed;

  // frame lengths and the promised cycle
  frame_len_t                          eth_len;
  logic        [           15:0]       ip_len_padded;
  frame_len_t                          max_len_r;
  frame_len_t                          min_len_r;
  frame_len_t                          udp_end_r;
  word_t                               udp_last_word_r;
  logic        [            2:0]       udp_last_lanes_r;
  word_t                               end_word;
  cyc_t                                promise_offset_r;
  cyc_t                                promise_r;
  word_t                               countdown_start_r;
  word_t                               countdown_r;
  logic                                trig_pend_r;
  logic                                end_event;
  logic                                ended;

  // fields
  logic                                fld_pend_r;
  pos_t                                fld_pos_r;
  logic        [PATCH_CNT_W-1:0]       count_r;
  logic        [ NUM_HALVES-1:0][15:0] halves_r;
  logic        [ NUM_HALVES-1:0][15:0] halves;
  logic                                fld_fire;
  logic                                fld_now;
  patches_t                            fld_value;

  // udp checksum
  logic        [            3:0]       head_lanes;
  logic        [            3:0]       tail_lanes;
  logic        [            3:0]       sum_lanes;
  logic        [           15:0]       sum_a;
  logic        [           16:0]       sum_b;
  logic                                sum_valid_r;
  logic                                sum_sof_r;
  logic        [           15:0]       sum_a_r;
  logic        [           16:0]       sum_b_r;
  logic        [           31:0]       udp_sum_r;
  logic        [           16:0]       udp_fold;
  logic                                udp_sum_ok;

  // verdict stages
  logic                                end1_valid_r;
  logic                                end1_err_char_r;
  logic                                end1_preamble_r;
  logic                                end1_long_r;
  logic                                end1_trunc_r;
  logic                                end1_fcs_r;
  logic                                end1_len_r;
  logic                                end1_csum_chk_r;
  logic                                end2_valid_r;
  logic                                end2_err_char_r;
  logic                                end2_preamble_r;
  logic                                end2_long_r;
  logic                                end2_trunc_r;
  logic                                end2_fcs_r;
  logic                                end2_len_r;
  logic                                end2_csum_chk_r;
  vrd_reason_e                         reason;

  logic                                fwd_r;
  logic        [  FST_COUNT-1:0]       stat_nxt;
  logic        [  FST_COUNT-1:0]       stat_vrd;
  logic        [  FST_COUNT-1:0]       stat_carry_nxt;
  logic        [  FST_COUNT-1:0]       stat_carry_r;

  assign word = i_sof ? '0 : word_nxt_r;
  assign frame_on = i_sof ? i_start_init : frame_on_r;
  assign decided = i_sof ? i_eof : decided_r;
  assign trig_frame = !i_sof && trig_frame_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_nxt_r <= '0;
      frame_on_r <= 1'b0;
    end else if (i_valid) begin
      word_nxt_r <= word == LAST_WORD ? word : word + 1'b1;
      frame_on_r <= frame_on && !i_eof;
    end
  end

  // header event, bytes 10 and 11 are taken from the pins one word ahead
  assign ahead_ok = i_ahead_ctrl == 2'b00;
  // the header word is never a start or tag word
  assign at_hdr_word = i_valid && i_hdr_word && !i_eof && frame_on_r && !decided_r;

  // A frame that ends in trigger bytes 10 and 11 is not a trigger. An error
  // or other control character there leaves a trigger, malformed by its byte
  // values, that gets a bad verdict at its end. Both checks of bytes 10 and
  // 11 are made on the pins and registered beside the ahead register, so the
  // header event leaves within the unit's output budget.
  always_ff @(posedge i_clk) begin
    ahead_end_r <= (i_pins_ctrl[0] && (i_pins_data[7:0] == CHAR_TERM ||
        i_pins_data[7:0] == CHAR_START)) || (i_pins_ctrl[1] && i_pins_data[15:8] == CHAR_TERM);
    count_bad_r <= i_pins_data[7:0] > 8'(NUM_SLOTS) || i_pins_data[15:8] != '0 || pins_len_bad;
  end

  assign hdr_fire = at_hdr_word && i_check == CHK_PASS && !ahead_end_r;
  assign early_end = i_valid && i_eof && frame_on && !decided;

  assign session_byte = i_data[23:16];
  assign tpl_byte = i_data[31:24];
  assign count_byte = i_ahead_data[7:0];
  assign reserved_byte = i_ahead_data[15:8];
  assign count_ok = count_byte <= 8'(NUM_SLOTS);

  // a session byte past the last session is malformed at every size
  assign malformed = session_byte[7:SESS_W] != '0 || tpl_byte[7] || count_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decided_r    <= 1'b0;
      trig_frame_r <= 1'b0;
    end else if (i_valid && i_sof) begin
      decided_r    <= i_eof;
      trig_frame_r <= 1'b0;
    end else if (at_hdr_word || early_end) begin
      decided_r    <= 1'b1;
      trig_frame_r <= hdr_fire;
    end
  end

  // The ID is registered a word ahead of the header event, its last two bytes
  // taken from the pins register, and held until the next frame's ID. The
  // dedup front hashes and compares it straight from this register, also in
  // the cycle after the header when a feed B header waits behind feed A.
  always_ff @(posedge i_clk) begin
    if (i_valid && !i_tag_word) begin
      if (i_pos == pos_t'(HDR_WORD - 2)) begin
        id_head_r <= {i_data[23:16], i_data[31:24]};
      end
      if (i_pos == pos_t'(HDR_WORD - 1)) begin
        id_r <= {
          id_head_r,
          i_data[7:0],
          i_data[15:8],
          i_data[23:16],
          i_data[31:24],
          i_ahead_data[7:0],
          i_ahead_data[15:8]
        };
      end
    end
  end

  assign o_hdr_id = id_r;

  // payload bounds for every value of the count field, so the lookup by
  // count never leaves the table
  always_comb begin
    pins_len_bad = 1'b0;
    for (int count = 0; count < 2 ** PATCH_CNT_W; count++) begin
      if (i_pins_data[PATCH_CNT_W-1:0] == PATCH_CNT_W'(count)) begin
        pins_len_bad = i_udp_len < 16'(UDP_HDR_BYTES + TRIG_FIXED_BYTES + 8 * count) ||
            i_udp_len > 16'(UDP_HDR_BYTES + TRIG_FIXED_BYTES + 8 * count + MAX_TRAIL_BYTES);
      end
    end
  end

  assign o_hdr_valid = hdr_fire;

  always_comb begin
    o_hdr.id          = id_r;
    o_hdr.session     = session_byte[SESS_W-1:0];
    o_hdr.tpl         = tpl_byte[TPL_W-1:0];
    o_hdr.patch_cnt   = count_byte[PATCH_CNT_W-1:0];
    o_hdr.malformed   = malformed;
    o_hdr.ts_arrival  = i_start_ts;
    o_hdr.start_cyc   = i_start_cyc;
    o_hdr.verdict_cyc = promise_r;
  end

  // lengths, settled long before the header word
  assign eth_len = frame_len_t'(i_tagged ? ETH_HDR_BYTES + VLAN_TAG_BYTES : ETH_HDR_BYTES);
  assign end_word = word_t'(max_len_r >> 2);

  assign ip_len_padded = i_ip_len < 16'(MIN_IP_LEN) ? 16'(MIN_IP_LEN) : i_ip_len;

  always_ff @(posedge i_clk) begin
    max_len_r <= eth_len + frame_len_t'(ip_len_padded) + frame_len_t'(4);
    if (eth_len + frame_len_t'(i_ip_len) + frame_len_t'(4) < frame_len_t'(MIN_FRAME_BYTES)) begin
      min_len_r <= frame_len_t'(MIN_FRAME_BYTES);
    end else begin
      min_len_r <= eth_len + frame_len_t'(i_ip_len) + frame_len_t'(4);
    end
    udp_end_r <= eth_len + frame_len_t'(i_ip_len) - frame_len_t'(1);
    udp_last_word_r <= word_t'(udp_end_r >> 2);
    udp_last_lanes_r <= 3'(udp_end_r[1:0]) + 3'd1;
    countdown_start_r <= end_word - word_t'(HDR_WORD) - word_t'(i_tagged) - word_t'(1);
    promise_offset_r <= cyc_t'(end_word) - cyc_t'(HDR_WORD) - cyc_t'(i_tagged) + cyc_t'(VRD_LATENCY);
  end

  // The promised cycle is formed a cycle ahead from the cycle count plus one,
  // which keeps the cycle input off the header event outputs. The offset is
  // settled several words before the header word.
  always_ff @(posedge i_clk) begin
    promise_r <= i_cycle + promise_offset_r + cyc_t'(1);
  end

  // verdict deadline
  assign ended = i_valid && i_eof;
  assign end_event = trig_pend_r && (ended || countdown_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_pend_r <= 1'b0;
      countdown_r <= '0;
    end else if (hdr_fire) begin
      trig_pend_r <= 1'b1;
      countdown_r <= countdown_start_r;
    end else begin
      if (end_event) begin
        trig_pend_r <= 1'b0;
      end
      if (countdown_r != '0) begin
        countdown_r <= countdown_r - 1'b1;
      end
    end
  end

  // patch values
  always_comb begin
    halves = halves_r;
    for (int half = 0; half < NUM_HALVES; half++) begin
      if (int'(i_pos) * 2 == half + PATCH_HALF_BASE) begin
        halves[half] = {i_data[7:0], i_data[15:8]};
      end
      if (int'(i_pos) * 2 + 1 == half + PATCH_HALF_BASE) begin
        halves[half] = {i_data[23:16], i_data[31:24]};
      end
      if (int'(i_pos) * 2 + 2 == half + PATCH_HALF_BASE) begin
        halves[half] = {i_ahead_data[7:0], i_ahead_data[15:8]};
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      fld_value[slot] = {halves[4*slot], halves[4*slot+1], halves[4*slot+2], halves[4*slot+3]};
      if (slot >= int'(count_r)) begin
        fld_value[slot] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && !i_tag_word) begin
      halves_r <= halves;
    end
  end

  assign fld_now = hdr_fire && (malformed || count_byte == '0);
  assign fld_fire = fld_pend_r && trig_pend_r && i_valid && !i_eof && !i_tag_word &&
      i_pos == fld_pos_r && ahead_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fld_pend_r <= 1'b0;
    end else if (hdr_fire) begin
      fld_pend_r <= !fld_now;
    end else if (fld_fire || !trig_pend_r) begin
      fld_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_fire) begin
      count_r   <= count_byte[PATCH_CNT_W-1:0];
      fld_pos_r <= pos_t'(HDR_WORD) + pos_t'({count_byte[PATCH_CNT_W-1:0], 1'b0});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_fld_valid <= 1'b0;
    end else begin
      o_fld_valid <= fld_now || fld_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fld_now) begin
      o_fld <= '0;
    end else if (fld_fire) begin
      o_fld <= fld_value;
    end
  end

  // udp checksum over the pseudo-header fields and the datagram
  always_comb begin
    head_lanes = 4'b0000;
    if (!i_tag_word) begin
      if (i_pos == pos_t'(5)) begin
        head_lanes = 4'b1000;
      end else if (i_pos == pos_t'(6)) begin
        head_lanes = 4'b1100;
      end else if (i_pos >= pos_t'(7)) begin
        head_lanes = 4'b1111;
      end
    end
    if (i_pos < pos_t'(HDR_WORD - 2) || word < udp_last_word_r) begin
      tail_lanes = 4'b1111;
    end else if (word == udp_last_word_r) begin
      tail_lanes = 4'b1111 >> (3'd4 - udp_last_lanes_r);
    end else begin
      tail_lanes = 4'b0000;
    end
    sum_lanes = head_lanes & tail_lanes;
    sum_a = {sum_lanes[0] ? i_data[7:0] : 8'h00, sum_lanes[1] ? i_data[15:8] : 8'h00};
    sum_b = {1'b0, sum_lanes[2] ? i_data[23:16] : 8'h00, sum_lanes[3] ? i_data[31:24] : 8'h00};
    // the udp length sits in the header and again in the pseudo-header
    if (!i_tag_word && i_pos == pos_t'(9)) begin
      sum_b = sum_b << 1;
    end
  end

  // lane selection is registered ahead of the accumulator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sum_sof_r <= i_sof;
      sum_a_r   <= sum_a;
      sum_b_r   <= sum_b;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      udp_sum_r <= (sum_sof_r ? 32'd0 : udp_sum_r) + 32'(sum_a_r) + 32'(sum_b_r);
    end
  end

  // The sum is complete in the cycle that decides the verdict. Its fold is
  // compared without the end-around increment, because a fold of 0xFFFF or
  // 0x1FFFE is exactly a one's-complement sum of 0xFFFF.
  assign udp_fold   = 17'(udp_sum_r[31:16]) + 17'(udp_sum_r[15:0]);
  assign udp_sum_ok = udp_fold == 17'h0_FFFF || udp_fold == 17'h1_FFFE;

  // verdict pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end1_valid_r <= 1'b0;
      end2_valid_r <= 1'b0;
    end else begin
      end1_valid_r <= end_event;
      end2_valid_r <= end1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    end1_err_char_r <= ended && (i_err_kind[KIND_CHAR] || i_err_kind[KIND_CONTROL]);
    end1_preamble_r <= ended && i_err_kind[KIND_PREAMBLE];
    end1_long_r <= !ended || i_err_kind[KIND_LONG] || frame_len_t'(i_byte_cnt) > max_len_r;
    end1_trunc_r <= frame_len_t'(i_byte_cnt) < min_len_r;
    end1_fcs_r <= !i_fcs_ok;
    end1_len_r <= i_udp_len != i_ip_len - 16'(IP_HDR_BYTES);
    end1_csum_chk_r <= !i_udp_csum_zero;
    end2_err_char_r <= end1_err_char_r;
    end2_preamble_r <= end1_preamble_r;
    end2_long_r <= end1_long_r;
    end2_trunc_r <= end1_trunc_r;
    end2_fcs_r <= end1_fcs_r;
    end2_len_r <= end1_len_r;
    end2_csum_chk_r <= end1_csum_chk_r;
  end

  always_comb begin
    if (end2_err_char_r) begin
      reason = VRD_ERR_CHAR;
    end else if (end2_preamble_r) begin
      reason = VRD_PREAMBLE;
    end else if (end2_long_r) begin
      reason = VRD_LONG;
    end else if (end2_trunc_r) begin
      reason = VRD_TRUNC;
    end else if (end2_fcs_r) begin
      reason = VRD_FCS;
    end else if (end2_len_r) begin
      reason = VRD_LEN;
    end else if (end2_csum_chk_r && !udp_sum_ok) begin
      reason = VRD_UDP_CSUM;
    end else begin
      reason = VRD_GOOD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_vrd_valid <= 1'b0;
    end else begin
      o_vrd_valid <= end2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (end2_valid_r) begin
      o_vrd.good   <= reason == VRD_GOOD;
      o_vrd.reason <= reason;
    end
  end

  // raw forwarding decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_r <= 1'b0;
    end else if (i_valid && i_sof) begin
      fwd_r <= 1'b0;
    end else if (at_hdr_word) begin
      fwd_r <= i_raw_fwd && !hdr_fire;
    end
  end

  assign o_fwd = fwd_r;

  // statistics
  always_comb begin
    stat_nxt = '0;
    stat_nxt[FST_FRAMES] = i_valid && i_sof && i_start_init;
    stat_nxt[FST_INIT_DROP] = i_valid && i_sof && !i_start_init;
    stat_nxt[FST_TRIGGERS] = hdr_fire;
    stat_nxt[FST_MALFORMED] = hdr_fire && malformed;
    if (at_hdr_word) begin
      case (i_check)
        CHK_VLAN: stat_nxt[FST_VLAN_DROP] = 1'b1;
        CHK_IP_HDR: stat_nxt[FST_IP_HDR_ERR] = 1'b1;
        CHK_IP_CSUM: stat_nxt[FST_IP_CSUM_ERR] = 1'b1;
        CHK_MAC: stat_nxt[FST_MAC_MISMATCH] = 1'b1;
        CHK_UDP_LEN: stat_nxt[FST_UDP_LEN_ERR] = 1'b1;
        CHK_NO_GROUP: stat_nxt[FST_NO_GROUP] = 1'b1;
        default: begin
        end
      endcase
    end
    if (ended && frame_on && !trig_frame) begin
      if (i_err_kind[KIND_CHAR] || i_err_kind[KIND_CONTROL]) begin
        stat_nxt[FST_ERR_CHAR] = 1'b1;
      end else if (i_err_kind[KIND_PREAMBLE]) begin
        stat_nxt[FST_PREAMBLE_ERR] = 1'b1;
      end else if (i_err_kind[KIND_LONG]) begin
        stat_nxt[FST_LONG] = 1'b1;
      end else if (i_byte_cnt < 16'(MIN_FRAME_BYTES)) begin
        stat_nxt[FST_SHORT] = 1'b1;
      end else if (!i_fcs_ok) begin
        stat_nxt[FST_FCS_ERR] = 1'b1;
      end else begin
        stat_nxt[FST_NOT_TRIGGER] = 1'b1;
      end
    end
  end

  always_comb begin
    stat_vrd = '0;
    if (end2_valid_r && reason != VRD_GOOD) begin
      stat_vrd[FST_BAD_VERDICT] = 1'b1;
      case (reason)
        VRD_ERR_CHAR: stat_vrd[FST_ERR_CHAR] = 1'b1;
        VRD_PREAMBLE: stat_vrd[FST_PREAMBLE_ERR] = 1'b1;
        VRD_LONG: stat_vrd[FST_LONG] = 1'b1;
        VRD_TRUNC: stat_vrd[FST_SHORT] = 1'b1;
        VRD_FCS: stat_vrd[FST_FCS_ERR] = 1'b1;
        VRD_LEN: stat_vrd[FST_UDP_LEN_ERR] = 1'b1;
        default: stat_vrd[FST_UDP_CSUM_ERR] = 1'b1;
      endcase
    end
  end

  // A verdict can fall in the cycle in which a following short frame ends
  // with the same counter. The second pulse is carried to the next cycle so
  // that both are counted.
  always_comb begin
    for (int i = 0; i < FST_COUNT; i++) begin
      stat_carry_nxt[i] = (stat_nxt[i] && stat_vrd[i]) ||
          (stat_carry_r[i] && (stat_nxt[i] || stat_vrd[i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat       <= '0;
      stat_carry_r <= '0;
    end else begin
      o_stat       <= stat_nxt | stat_vrd | stat_carry_r;
      stat_carry_r <= stat_carry_nxt;
    end
  end

`ifndef SYNTHESIS
  logic event_pend_r;
  logic event_fld_r;
  cyc_t event_promise_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_pend_r <= 1'b0;
      event_fld_r  <= 1'b0;
    end else begin
      if (o_hdr_valid) begin
        event_pend_r    <= 1'b1;
        event_fld_r     <= 1'b0;
        event_promise_r <= o_hdr.verdict_cyc;
      end
      if (o_fld_valid) begin
        event_fld_r <= 1'b1;
      end
      if (o_vrd_valid) begin
        event_pend_r <= 1'b0;
      end
    end
  end

  header_after_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |-> !event_pend_r);

  one_fields_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fld_valid |-> event_pend_r && !event_fld_r);

  verdict_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid |-> event_pend_r && !o_hdr_valid && !o_fld_valid);

  verdict_by_promised_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pend_r |-> !cyc_before(
      event_promise_r, i_cycle
  ));

  good_verdict_has_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vrd_valid && o_vrd.good |-> event_fld_r);

  no_raw_for_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_r |-> !trig_frame_r);

  stat_carry_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (stat_carry_r & stat_nxt & stat_vrd) == '0);

  id_matches_header_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr_valid |-> id_r[15:0] == {i_data[7:0], i_data[15:8]});

  logic ahead_end_check;
  logic [15:0] udp_len_last;
  logic count_bad_check;

  assign ahead_end_check = (i_ahead_ctrl[0] && (i_ahead_data[7:0] == CHAR_TERM ||
      i_ahead_data[7:0] == CHAR_START)) || (i_ahead_ctrl[1] && i_ahead_data[15:8] == CHAR_TERM);

  always_ff @(posedge i_clk) begin
    udp_len_last <= i_udp_len;
  end

  assign count_bad_check = !count_ok || reserved_byte != '0 || udp_len_last <
      16'(UDP_HDR_BYTES + TRIG_FIXED_BYTES + 8 * int'(count_byte[PATCH_CNT_W-1:0])) ||
      udp_len_last > 16'(UDP_HDR_BYTES + TRIG_FIXED_BYTES + 8 * int'(count_byte[PATCH_CNT_W-1:0]) +
      MAX_TRAIL_BYTES);

  // compared with === because the UDP length is x before the first frame
  ahead_end_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ahead_end_r === ahead_end_check);

  count_bad_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> count_bad_r === count_bad_check);

  header_word_has_no_start_or_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_hdr_word |-> !i_sof && !i_tag_word && i_pos == pos_t'(HDR_WORD));

  id_held_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hdr_valid |=> $stable(id_r));

  fields_within_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fld_fire |-> !fld_now);
`endif

endmodule

module gsk_tcp_rx_parse
  import gsk_pkg::*;
  import gsk_tcp_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input logic        i_sof,
    input logic        i_eof,
    input logic [31:0] i_data,
    input logic [ 3:0] i_keep,
    input logic [15:0] i_byte_cnt,
    input logic        i_fcs_ok,
    input logic        i_err,

    input logic             i_init_done,
    input mac_addr_t        i_local_mac,
    input ip_addr_t         i_local_ip,
    input logic             i_vlan_en,
    input logic      [11:0] i_vlan_id,

    output logic             o_buf_we,
    output buf_addr_t        o_buf_addr,
    output logic      [31:0] o_buf_data,
    input  buf_ptr_t         i_rd_ptr,

    output logic        o_desc_valid,
    input  logic        i_desc_ready,
    output frame_desc_t o_desc,

    output logic o_stat_frame,
    output logic o_stat_init_drop,
    output logic o_stat_buf_full,
    output logic o_stat_not_ours,
    output logic o_stat_fcs_err,
    output logic o_stat_ip_csum_err,
    output logic o_stat_tcp_csum_err
);

  localparam int INDEX_W = FRAME_WORDS_W;
  localparam int POS_W = 12;
  localparam int END_W = 17;
  localparam int IP_START = ETH_HDR_BYTES;
  localparam int IP_END = ETH_HDR_BYTES + IP_HDR_BYTES;
  localparam int PSEUDO_START = ETH_HDR_BYTES + 12;
  localparam logic [15:0] PSEUDO_BIAS = 16'(IP_HDR_BYTES) - 16'(IP_PROTO_TCP);
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int CARRY_W = 2;
  localparam int ACC_W = 16 + CARRY_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [POS_W-1:0] pos_t;

  // checksum lanes of one word
  typedef struct packed {
    logic ip_a;
    logic ip_b;
    logic tcp_a;
    logic tcp_a_full;
    logic tcp_b;
    logic tcp_b_full;
    logic pseudo;
  } lanes_t;

  // frame state
  logic                            in_frame_r;
  logic                            admit_r;
  index_t                          index_r;
  logic                            tagged_r;
  logic         [            11:0] vlan_id_r;
  buf_ptr_t                        wr_ptr_r;
  buf_ptr_t                        start_ptr_r;
  frame_words_t                    words_r;

  // captured fields
  mac_addr_t                       dst_mac_r;
  logic         [            15:0] ethertype_r;
  logic         [             7:0] ver_ihl_r;
  logic         [            15:0] total_len_r;
  logic         [            15:0] pseudo_len_r;
  logic         [       END_W-1:0] ip_end_r;
  logic         [            13:0] frag_r;
  logic         [             7:0] proto_r;
  ip_addr_t                        src_ip_r;
  ip_addr_t                        dst_ip_r;
  logic         [            15:0] src_port_r;
  logic         [            15:0] dst_port_r;
  seq_t                            seq_r;
  seq_t                            ack_r;
  logic         [             3:0] data_off_r;
  logic         [             7:0] flags_r;
  logic         [            15:0] wnd_r;
  csum_t                           ip_sum_r;
  logic         [     CARRY_W-1:0] ip_carry_r;
  csum_t                           tcp_sum_r;
  logic         [     CARRY_W-1:0] tcp_carry_r;

  // word decode
  logic         [            15:0] half_a;
  logic         [            15:0] half_b;
  index_t                          word_index;
  logic                            word_tagged;
  logic                            tag_word;
  logic                            eff_valid;
  index_t                          eff_index;
  index_t                          next_index;
  logic                            next_tagged;
  index_t                          next_eff_index;
  lanes_t                          lanes_r;
  logic         [            15:0] ip_a;
  logic         [            15:0] ip_b;
  logic         [            15:0] tcp_a;
  logic         [            15:0] tcp_b;
  logic         [            15:0] tcp_pseudo;
  logic                            word_admit;
  logic                            start_admit;
  buf_ptr_t                        used_words;
  logic                            buf_room;
  logic                            desc_room;
  logic         [DESC_COUNT_W-1:0] desc_count;

  // end of frame, checked one cycle after eof
  logic                            final_r;
  logic                            final_admit_r;
  logic                            final_fcs_ok_r;
  logic                            final_err_r;
  frame_bytes_t                    final_bytes_r;
  logic         [            15:0] frame_bytes_wide_r;
  logic                            frame_bad;
  logic                            not_ours;
  logic                            vlan_ok;
  logic                            ipv4;
  logic                            ip_shape;
  logic                            tcp_shape;
  logic                            ip_sum_ok;
  logic                            tcp_sum_ok;
  logic                            keep_frame;
  logic         [             7:0] tcp_hdr_bytes;
  frame_desc_t                     desc_in;
  logic                            desc_push;
  logic                            desc_ready_in;

  // lane 0 is the earlier byte and the high byte of a network word
  assign half_a = {i_data[7:0], i_data[15:8]};
  assign half_b = {i_data[23:16], i_data[31:24]};

  assign word_index = i_sof ? '0 : index_r;
  assign word_tagged = tagged_r && !i_sof;

  // the tag moves every later field by one word
  assign tag_word = word_index == index_t'(3) && half_a == ETHERTYPE_VLAN && !word_tagged;
  assign eff_valid = !tag_word;
  assign eff_index = (word_tagged && word_index >= index_t'(4)) ? word_index - 1'b1 : word_index;

  // Checksum lanes are decoded one word ahead from the index the next word
  // will have, which keeps the start-of-frame decode off the accumulators.
  // A start word and the tag word add nothing, so the decode may ignore them.
  function automatic lanes_t lanes_at(input index_t index, input logic [END_W-1:0] ip_end);
    lanes_t lanes;
    pos_t   pos_a;
    pos_t   pos_b;
    pos_a = pos_t'(index) << 2;
    pos_b = pos_a + pos_t'(2);
    lanes.ip_a = pos_a >= pos_t'(IP_START) && pos_a < pos_t'(IP_END);
    lanes.ip_b = pos_b >= pos_t'(IP_START) && pos_b < pos_t'(IP_END);
    lanes.tcp_a = pos_a >= pos_t'(PSEUDO_START) && END_W'(pos_a) < ip_end;
    lanes.tcp_a_full = END_W'(pos_a) + 1'b1 < ip_end;
    lanes.tcp_b = pos_b >= pos_t'(PSEUDO_START) && END_W'(pos_b) < ip_end;
    lanes.tcp_b_full = END_W'(pos_b) + 1'b1 < ip_end;
    lanes.pseudo = index == index_t'(5);
    return lanes;
  endfunction

  assign next_index = i_sof ? index_t'(1) : index_r != '1 ? index_r + 1'b1 : index_r;
  assign next_tagged = word_tagged || tag_word;
  assign next_eff_index = (next_tagged && next_index >= index_t'(4)) ? next_index - 1'b1 : next_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_r <= '0;
    end else if (i_valid) begin
      lanes_r <= lanes_at(next_eff_index, ip_end_r);
    end
  end

  assign ip_a = lanes_r.ip_a ? half_a : '0;
  assign ip_b = lanes_r.ip_b ? half_b : '0;
  assign tcp_a = !lanes_r.tcp_a ? '0 : lanes_r.tcp_a_full ? half_a : {half_a[15:8], 8'h00};
  assign tcp_b = !lanes_r.tcp_b ? '0 : lanes_r.tcp_b_full ? half_b : {half_b[15:8], 8'h00};

  // pseudo-header protocol and tcp length, added once the length is known
  assign tcp_pseudo = lanes_r.pseudo ? pseudo_len_r : '0;

  // admission at the start of a frame
  assign used_words = wr_ptr_r - i_rd_ptr;
  assign buf_room = int'(used_words) <= BUF_WORDS - MAX_FRAME_WORDS;
  assign desc_room = int'(desc_count) < DESC_DEPTH;
  assign start_admit = i_init_done && buf_room && desc_room;
  assign word_admit = i_sof ? start_admit : admit_r;

  assign o_buf_we = i_valid && word_admit && i_keep != 4'b0000;
  assign o_buf_addr = wr_ptr_r[BUF_ADDR_W-1:0];
  assign o_buf_data = i_data;

  assign o_stat_frame = i_valid && i_sof && i_init_done;
  assign o_stat_init_drop = i_valid && i_sof && !i_init_done;
  assign o_stat_buf_full = i_valid && i_sof && i_init_done && !start_admit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      admit_r     <= 1'b0;
      index_r     <= '0;
      tagged_r    <= 1'b0;
      wr_ptr_r    <= '0;
      start_ptr_r <= '0;
      words_r     <= '0;
    end else begin
      if (i_valid) begin
        if (i_sof) begin
          admit_r     <= start_admit;
          tagged_r    <= 1'b0;
          start_ptr_r <= wr_ptr_r;
          words_r     <= frame_words_t'(o_buf_we);
          index_r     <= index_t'(1);
        end else begin
          words_r <= words_r + frame_words_t'(o_buf_we);
          if (index_r != '1) begin
            index_r <= index_r + 1'b1;
          end
          if (tag_word) begin
            tagged_r <= 1'b1;
          end
        end
        in_frame_r <= !i_eof;
        if (o_buf_we) begin
          wr_ptr_r <= wr_ptr_r + 1'b1;
        end
      end

      // drop a frame by winding the write pointer back
      if (final_r && !keep_frame) begin
        wr_ptr_r <= start_ptr_r;
      end
    end
  end

  // field capture
  always_ff @(posedge i_clk) begin
    if (i_valid && i_sof) begin
      dst_mac_r[47:16] <= {half_a, half_b};
      ip_sum_r <= '0;
      ip_carry_r <= '0;
      tcp_sum_r <= '0;
      tcp_carry_r <= '0;
      ip_end_r <= '0;
    end else if (i_valid && eff_valid) begin
      {ip_carry_r, ip_sum_r} <= ACC_W'(ip_sum_r) + ACC_W'(ip_carry_r) + ACC_W'(ip_a) + ACC_W'(ip_b);
      {tcp_carry_r, tcp_sum_r} <= ACC_W'(tcp_sum_r) + ACC_W'(tcp_carry_r) + ACC_W'(tcp_a) +
          ACC_W'(tcp_b) + ACC_W'(tcp_pseudo);
      case (eff_index)
        index_t'(1):  dst_mac_r[15:0] <= half_a;
        index_t'(3): begin
          ethertype_r <= half_a;
          ver_ihl_r   <= half_b[15:8];
        end
        index_t'(4): begin
          total_len_r  <= half_a;
          pseudo_len_r <= half_a - PSEUDO_BIAS;
          ip_end_r     <= END_W'(half_a) + END_W'(ETH_HDR_BYTES);
        end
        index_t'(5): begin
          frag_r  <= half_a[13:0];
          proto_r <= half_b[7:0];
        end
        index_t'(6):  src_ip_r[31:16] <= half_b;
        index_t'(7): begin
          src_ip_r[15:0]  <= half_a;
          dst_ip_r[31:16] <= half_b;
        end
        index_t'(8): begin
          dst_ip_r[15:0] <= half_a;
          src_port_r     <= half_b;
        end
        index_t'(9): begin
          dst_port_r   <= half_a;
          seq_r[31:16] <= half_b;
        end
        index_t'(10): begin
          seq_r[15:0]  <= half_a;
          ack_r[31:16] <= half_b;
        end
        index_t'(11): begin
          ack_r[15:0] <= half_a;
          data_off_r  <= half_b[15:12];
          flags_r     <= half_b[7:0];
        end
        index_t'(12): wnd_r <= half_a;
        default:      ;
      endcase
    end
    if (i_valid && tag_word) begin
      vlan_id_r <= half_b[11:0];
    end
  end

  // frame end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_r <= 1'b0;
      final_admit_r <= 1'b0;
    end else begin
      final_r <= i_valid && i_eof;
      final_admit_r <= i_valid && i_eof && word_admit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && i_eof) begin
      final_fcs_ok_r     <= i_fcs_ok;
      final_err_r        <= i_err;
      final_bytes_r      <= frame_bytes_t'(i_byte_cnt);
      frame_bytes_wide_r <= i_byte_cnt;
    end
  end

  // The one's-complement sums hold their carries out of bit 15 in a register
  // and add them with the next word, which keeps every add at 18 bits. A sum
  // is complete when its pending carry is counted, and it is 0xFFFF exactly
  // when the 16 bits equal 0xFFFF minus that carry.
  assign ip_sum_ok = ip_sum_r == ~16'(ip_carry_r);
  assign tcp_sum_ok = tcp_sum_r == ~16'(tcp_carry_r);

  assign frame_bad = !final_fcs_ok_r || final_err_r ||
      frame_bytes_wide_r < 16'(MIN_FRAME_BYTES) || frame_bytes_wide_r > 16'(MAX_FRAME_BYTES);
  assign vlan_ok = i_vlan_en ? tagged_r && vlan_id_r == i_vlan_id : !tagged_r;
  assign not_ours = !vlan_ok || !(dst_mac_r == i_local_mac || dst_mac_r == MAC_BROADCAST);

  assign tcp_hdr_bytes = {2'b00, data_off_r, 2'b00};
  assign ipv4 = ethertype_r == ETHERTYPE_IPV4;
  assign ip_shape = ipv4 && ver_ihl_r == 8'h45 && frag_r == '0 &&
      total_len_r >= 16'(IP_HDR_BYTES) &&
      ip_end_r + END_W'(VLAN_TAG_BYTES) * END_W'(tagged_r) + END_W'(FCS_BYTES) <=
      END_W'(frame_bytes_wide_r);
  assign tcp_shape = ip_shape && proto_r == IP_PROTO_TCP && data_off_r >= 4'd5 &&
      total_len_r >= 16'(IP_HDR_BYTES) + 16'(tcp_hdr_bytes);

  assign keep_frame = final_admit_r && !frame_bad && !not_ours &&
      !(ip_shape && !ip_sum_ok) && !(tcp_shape && !tcp_sum_ok);

  assign o_stat_fcs_err = final_r && final_admit_r && frame_bad;
  assign o_stat_not_ours = final_r && final_admit_r && !frame_bad && not_ours;
  assign o_stat_ip_csum_err = final_r && final_admit_r && !frame_bad && !not_ours &&
      ip_shape && !ip_sum_ok;
  assign o_stat_tcp_csum_err = final_r && final_admit_r && !frame_bad && !not_ours &&
      ip_shape && ip_sum_ok && tcp_shape && !tcp_sum_ok;

  // descriptor
  always_comb begin
    desc_in.kind = FRAME_RAW_OTHER;
    if (tcp_shape) begin
      desc_in.kind = dst_ip_r == i_local_ip ? FRAME_SEGMENT : FRAME_RAW_TCP;
    end
    desc_in.start = start_ptr_r[BUF_ADDR_W-1:0];
    desc_in.words = words_r;
    desc_in.bytes = final_bytes_r;
    desc_in.remote_ip = src_ip_r;
    desc_in.remote_port = src_port_r;
    desc_in.local_port = dst_port_r;
    desc_in.seq = seq_r;
    desc_in.ack = ack_r;
    desc_in.flags = flags_r;
    desc_in.wnd_raw = wnd_r;
    desc_in.pay_off = PAY_OFF_W'(ETH_HDR_BYTES + IP_HDR_BYTES) +
        PAY_OFF_W'(VLAN_TAG_BYTES) * PAY_OFF_W'(tagged_r) + PAY_OFF_W'(tcp_hdr_bytes);
    desc_in.pay_len = seg_len_t'(total_len_r - 16'(IP_HDR_BYTES) - 16'(tcp_hdr_bytes));
  end

  assign desc_push = final_r && keep_frame;

  gsk_fifo #(
      .WIDTH($bits(frame_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_push),
      .o_ready(desc_ready_in),
      .i_data (desc_in),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (o_desc),
      .o_count(desc_count)
  );

`ifndef SYNTHESIS
  buffer_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_words) <= BUF_WORDS);

  frame_fits_its_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_frame_r && admit_r |-> int'(words_r) <= MAX_FRAME_WORDS);

  descriptor_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> desc_ready_in);

  one_drop_reason_per_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_stat_fcs_err, o_stat_not_ours, o_stat_ip_csum_err, o_stat_tcp_csum_err}
  ));

  check_ends_before_next_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) final_r |-> !(i_valid && i_sof));

  segment_fits_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    desc_push && desc_in.kind != FRAME_RAW_OTHER |->
      int'(desc_in.pay_off) + int'(desc_in.pay_len) + FCS_BYTES <= int'(desc_in.bytes));
`endif

endmodule

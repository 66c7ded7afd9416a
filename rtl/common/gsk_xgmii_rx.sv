module gsk_xgmii_rx
  import gsk_crc_pkg::*;
#(
    parameter int MAX_BYTES = 2000
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [31:0] i_rxd,
    input  logic [ 3:0] i_rxc,
    output logic        o_valid,
    output logic        o_sof,
    output logic        o_eof,
    output logic [31:0] o_data,
    output logic [ 3:0] o_keep,
    output logic [15:0] o_byte_cnt,
    output logic        o_fcs_ok,
    output logic        o_err,
    output logic [ 3:0] o_err_kind,
    output logic        o_seq_os,
    output logic        o_in_frame
);

  localparam int LATENCY = 2;
  localparam logic [15:0] BYTE_LIMIT = MAX_BYTES[15:0];

  // o_err_kind bits
  localparam int ERR_PREAMBLE = 0;
  localparam int ERR_CHAR = 1;
  localparam int ERR_CONTROL = 2;
  localparam int ERR_LONG = 3;

  localparam logic [7:0] CHAR_IDLE = 8'h07;
  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERM = 8'hFD;
  localparam logic [7:0] CHAR_ERROR = 8'hFE;
  localparam logic [7:0] CHAR_SEQ = 8'h9C;
  localparam logic [31:0] WORD_IDLE = {4{CHAR_IDLE}};
  localparam logic [23:0] PREAMBLE_TAIL = 24'h55_5555;
  localparam logic [31:0] PREAMBLE_SFD = 32'hD555_5555;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SFD,
    ST_DATA,
    ST_DISCARD
  } state_e;

  if (MAX_BYTES < 64 || MAX_BYTES > 65000) begin : g_bad_max
    $error("gsk_xgmii_rx: MAX_BYTES out of range");
  end

  logic   [31:0] rxd_r;
  logic   [ 3:0] rxc_r;

  // lane decode
  logic   [ 3:0] lane_term;
  logic   [ 3:0] lane_error;
  logic   [ 3:0] lane_other;
  logic   [ 3:0] data_lanes;
  logic   [ 2:0] num_bytes;
  logic          has_term;
  logic          is_start;
  logic          start_clean;
  logic          sfd_clean;
  logic          is_seq;
  logic   [ 3:0] word_errors;

  state_e        state_r;
  state_e        state_nxt;
  logic          first_r;
  logic          first_nxt;
  logic   [15:0] count_r;
  logic   [15:0] count_nxt;
  logic   [ 3:0] kinds_r;
  logic   [ 3:0] kinds_nxt;

  logic          out_valid;
  logic          out_sof;
  logic          out_eof;
  logic   [ 3:0] out_keep;
  logic   [ 3:0] out_kinds;
  logic   [15:0] out_count;
  logic          out_in_frame;
  logic          out_seq_os;

  logic   [15:0] word_count;
  logic          word_long;
  crc32_t        crc_r;
  crc32_t        crc_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rxd_r <= WORD_IDLE;
      rxc_r <= 4'hF;
    end else begin
      rxd_r <= i_rxd;
      rxc_r <= i_rxc;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      lane_term[lane]  = rxc_r[lane] && rxd_r[8*lane+:8] == CHAR_TERM;
      lane_error[lane] = rxc_r[lane] && rxd_r[8*lane+:8] == CHAR_ERROR;
      lane_other[lane] = rxc_r[lane] && !lane_term[lane] && !lane_error[lane];
    end
  end

  // bytes ahead of the first /T/
  assign data_lanes = {~|lane_term[3:0], ~|lane_term[2:0], ~|lane_term[1:0], ~lane_term[0]};
  assign num_bytes = 3'(data_lanes[0]) + 3'(data_lanes[1]) + 3'(data_lanes[2]) + 3'(data_lanes[3]);
  assign has_term = |lane_term;

  assign word_errors[ERR_PREAMBLE] = 1'b0;
  assign word_errors[ERR_CHAR] = |(lane_error & data_lanes);
  assign word_errors[ERR_CONTROL] = |(lane_other & data_lanes);
  assign word_errors[ERR_LONG] = word_long;

  assign is_start = rxc_r[0] && rxd_r[7:0] == CHAR_START;
  assign start_clean = rxc_r[3:1] == 3'b000 && rxd_r[31:8] == PREAMBLE_TAIL;
  assign sfd_clean = rxc_r == 4'b0000 && rxd_r == PREAMBLE_SFD;
  assign is_seq = rxc_r == 4'b0001 && rxd_r[7:0] == CHAR_SEQ;

  assign word_count = count_r + 16'(num_bytes);
  assign word_long = word_count > BYTE_LIMIT;

  // framing
  always_comb begin
    state_nxt = state_r;
    first_nxt = first_r;
    count_nxt = count_r;
    kinds_nxt = kinds_r;

    out_valid = 1'b0;
    out_sof = 1'b0;
    out_eof = 1'b0;
    out_keep = 4'b0000;
    out_kinds = 4'b0000;
    out_count = count_r;
    out_in_frame = 1'b0;
    out_seq_os = 1'b0;

    case (state_r)
      ST_IDLE, ST_DISCARD: begin
        if (state_r == ST_IDLE && is_seq) begin
          out_seq_os = 1'b1;
        end
        if (state_r == ST_DISCARD && has_term) begin
          state_nxt = ST_IDLE;
        end
      end

      ST_SFD: begin
        out_in_frame = 1'b1;
        if (!is_start && has_term) begin
          out_valid = 1'b1;
          out_sof = 1'b1;
          out_eof = 1'b1;
          out_kinds = kinds_r | word_errors;
          out_kinds[ERR_PREAMBLE] = 1'b1;
          state_nxt = ST_IDLE;
        end else if (!is_start) begin
          kinds_nxt = kinds_r | word_errors;
          kinds_nxt[ERR_PREAMBLE] = kinds_r[ERR_PREAMBLE] || !sfd_clean;
          state_nxt = ST_DATA;
        end
      end

      ST_DATA: begin
        out_in_frame = 1'b1;
        if (!is_start) begin
          out_valid = 1'b1;
          out_sof   = first_r;
          out_eof   = has_term || word_long;
          out_keep  = data_lanes;
          out_count = word_count;
          kinds_nxt = kinds_r | word_errors;
          if (out_eof) begin
            out_kinds = kinds_nxt;
          end
          first_nxt = 1'b0;
          count_nxt = word_count;
          if (has_term) begin
            state_nxt = ST_IDLE;
          end else if (word_long) begin
            state_nxt = ST_DISCARD;
          end
        end
      end
    endcase

    // A start in lane 0 always opens a frame. One that arrives inside a frame
    // first closes the old frame with an empty eof word.
    if (is_start) begin
      if (state_r == ST_SFD || state_r == ST_DATA) begin
        out_valid = 1'b1;
        out_sof = first_r;
        out_eof = 1'b1;
        out_kinds = kinds_r;
        out_kinds[ERR_CONTROL] = 1'b1;
      end
      out_in_frame = 1'b1;
      state_nxt = ST_SFD;
      first_nxt = 1'b1;
      count_nxt = '0;
      kinds_nxt = '0;
      kinds_nxt[ERR_PREAMBLE] = !start_clean;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      first_r <= 1'b0;
      count_r <= '0;
      kinds_r <= '0;
    end else begin
      state_r <= state_nxt;
      first_r <= first_nxt;
      count_r <= count_nxt;
      kinds_r <= kinds_nxt;
    end
  end

  // fcs over every data byte, checked on the eof word
  assign crc_nxt = crc32_word(
      out_sof ? CRC32_INIT : crc_r,
      rxd_r,
      3'(out_keep[0]) + 3'(out_keep[1]) + 3'(out_keep[2]) + 3'(out_keep[3])
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= CRC32_INIT;
    end else if (out_valid) begin
      crc_r <= crc_nxt;
    end
  end

  // outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_sof <= 1'b0;
      o_eof <= 1'b0;
      o_keep <= '0;
      o_byte_cnt <= '0;
      o_fcs_ok <= 1'b0;
      o_err <= 1'b0;
      o_err_kind <= '0;
      o_seq_os <= 1'b0;
      o_in_frame <= 1'b0;
    end else begin
      o_valid <= out_valid;
      o_sof <= out_sof;
      o_eof <= out_eof;
      o_keep <= out_keep;
      o_byte_cnt <= out_count;
      o_fcs_ok <= out_valid && out_eof && crc32_check(crc_nxt);
      o_err <= out_valid && out_eof && |out_kinds;
      o_err_kind <= out_kinds;
      o_seq_os <= out_seq_os;
      o_in_frame <= out_in_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= rxd_r;
  end

`ifndef SYNTHESIS
  fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == $past(
      i_rxd, LATENCY
  ));

  keep_is_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> o_keep inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  partial_keep_only_at_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_keep != 4'b1111 |-> o_eof);

  flags_only_at_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_valid && o_eof) |-> !o_fcs_ok && !o_err && o_err_kind == '0);

  err_matches_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err == (o_err_kind != '0));

  output_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_in_frame);

  frame_length_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> int'(o_byte_cnt) <= MAX_BYTES + 4);

  long_frame_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_eof && int'(o_byte_cnt) > MAX_BYTES |-> o_err_kind[ERR_LONG]);

  data_state_tracks_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_SFD |-> first_r && count_r == '0);

  seq_only_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_os |-> !o_in_frame);
`endif

endmodule

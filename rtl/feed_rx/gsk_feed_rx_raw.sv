module gsk_feed_rx_raw
  import gsk_pkg::*;
  import gsk_feed_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_valid,
    input logic        i_sof,
    input logic        i_eof,
    input logic [31:0] i_data,
    input logic [ 3:0] i_keep,
    input logic        i_bad,

    // decision for the frame whose first word leaves the delay line
    input logic i_fwd,

    output logic      o_raw_valid,
    output raw_beat_t o_raw,
    output logic      o_raw_done
);

  typedef struct packed {
    logic        sof;
    logic        eof;
    logic [31:0] data;
    logic [3:0]  keep;
    logic        bad;
  } slot_t;

  logic      [RAW_DELAY-1:0] line_valid_r;
  slot_t     [RAW_DELAY-1:0] line_r;
  slot_t                     late;
  logic                      late_valid;

  logic                      late_fwd_r;
  logic                      fwd;
  logic      [         31:0] hold0_r;
  logic                      hold0_valid_r;
  logic      [         31:0] hold1_r;
  logic                      hold1_valid_r;
  logic                      tail_pend_r;
  logic      [          3:0] tail_keep_r;
  logic                      tail_bad_r;

  logic                      beat_valid;
  raw_beat_t                 beat;

  // The frame is held back until its header has been parsed, because only
  // then is it known not to be a trigger.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
    end else begin
      line_valid_r <= {line_valid_r[RAW_DELAY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    line_r[0] <= '{sof: i_sof, eof: i_eof, data: i_data, keep: i_keep, bad: i_bad};
    for (int stage = 1; stage < RAW_DELAY; stage++) begin
      line_r[stage] <= line_r[stage-1];
    end
  end

  assign late = line_r[RAW_DELAY-1];
  assign late_valid = line_valid_r[RAW_DELAY-1];
  assign fwd = late.sof ? i_fwd : late_fwd_r;

  // fcs removal, two words are held until the frame end is known
  always_comb begin
    beat_valid = 1'b0;
    beat.data  = hold1_r;
    beat.keep  = 4'b1111;
    beat.last  = 1'b0;
    beat.bad   = 1'b0;
    if (tail_pend_r) begin
      beat_valid = 1'b1;
      beat.data  = hold0_r;
      beat.keep  = tail_keep_r;
      beat.last  = 1'b1;
      beat.bad   = tail_bad_r;
    end else if (late_valid && !late.sof && hold1_valid_r) begin
      beat_valid = 1'b1;
      beat.last  = late.eof && late.keep == 4'b0000;
      beat.bad   = beat.last && late.bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_fwd_r    <= 1'b0;
      hold0_valid_r <= 1'b0;
      hold1_valid_r <= 1'b0;
      tail_pend_r   <= 1'b0;
    end else begin
      tail_pend_r <= 1'b0;
      if (late_valid) begin
        late_fwd_r <= fwd;
        if (late.sof) begin
          hold0_valid_r <= !late.eof;
          hold1_valid_r <= 1'b0;
        end else if (!late.eof) begin
          hold0_valid_r <= 1'b1;
          hold1_valid_r <= hold0_valid_r;
        end else begin
          tail_pend_r   <= hold1_valid_r && late.keep != 4'b0000;
          hold0_valid_r <= 1'b0;
          hold1_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_valid && !late.eof) begin
      hold0_r <= late.data;
      hold1_r <= hold0_r;
    end
    if (late_valid && late.eof) begin
      tail_keep_r <= late.keep;
      tail_bad_r  <= late.bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_raw_valid <= 1'b0;
      o_raw_done  <= 1'b0;
    end else begin
      o_raw_valid <= beat_valid && fwd;
      o_raw_done  <= beat_valid && fwd && beat.last && !beat.bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid) begin
      o_raw <= beat;
    end
  end

`ifndef SYNTHESIS
  keep_only_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_raw_valid && !o_raw.last |-> o_raw.keep == 4'b1111 && !o_raw.bad);

  tail_has_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_pend_r |-> !late_valid);
`endif

endmodule

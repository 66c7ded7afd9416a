module gsk_mac_tx_arb
  import gsk_pkg::*;
  import gsk_mac_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                               i_allow,
    input logic       [NUM_CLASSES-1:0]       i_valid,
    input seg_len_t   [NUM_CLASSES-1:0]       i_len,
    input frame_len_t [NUM_CLASSES-1:0]       i_hdr_len,
    input logic       [NUM_CLASSES-1:0][11:0] i_quantum,

    output logic      o_pick,
    output tx_class_e o_pick_class
);

  localparam int REMAIN_W = FRAME_LEN_W + 1;

  logic       [            1:0]               ptr_r;
  logic                                       fresh_r;
  frame_len_t [NUM_CLASSES-1:0]               deficit_r;
  frame_len_t [NUM_CLASSES-1:0]               credit;
  logic       [NUM_CLASSES-1:0][REMAIN_W-1:0] remain;
  logic       [NUM_CLASSES-1:0]               fits;
  logic       [NUM_CLASSES-1:0]               passed;
  logic                                       found;
  logic       [            1:0]               winner;

  // The frame length is max(60, header + len). Both differences are formed before the late
  // length input arrives, which leaves one subtraction on the offer path.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      logic                revisit;
      logic                padded;
      logic [REMAIN_W-1:0] after_hdr;
      logic [REMAIN_W-1:0] after_pad;
      revisit = fresh_r && 2'(c) == ptr_r;
      credit[c] = revisit ? deficit_r[c] : deficit_r[c] + frame_len_t'(i_quantum[c]);
      after_hdr = {1'b0, credit[c]} - {1'b0, i_hdr_len[c]};
      after_pad = {1'b0, credit[c]} - REMAIN_W'(MIN_DATA_BYTES);
      padded = frame_len_t'(i_len[c]) < frame_len_t'(MIN_DATA_BYTES) - i_hdr_len[c];
      remain[c] = padded ? after_pad : after_hdr - REMAIN_W'(i_len[c]);
      fits[c] = i_valid[c] && (padded ? !after_pad[REMAIN_W-1]
          : !after_hdr[REMAIN_W-1] && after_hdr >= REMAIN_W'(i_len[c]));
    end
  end

  // Every class is tried in the same cycle, in round-robin order from the pointer, so a frame
  // is granted in its offer cycle whatever class the pointer rests on. A valid class that is
  // passed over has had its visit and keeps the quantum, as in the one-class-a-cycle form.
  always_comb begin
    found  = 1'b0;
    winner = ptr_r;
    passed = '0;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      logic [1:0] c;
      c = ptr_r + 2'(k);
      if (!found) begin
        if (fits[c]) begin
          found  = 1'b1;
          winner = c;
        end else begin
          passed[c] = 1'b1;
        end
      end
    end
  end

  assign o_pick = i_allow && found;
  assign o_pick_class = tx_class_e'(winner);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r     <= '0;
      fresh_r   <= 1'b0;
      deficit_r <= '0;
    end else if (i_allow) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (passed[c]) begin
          deficit_r[c] <= i_valid[c] ? credit[c] : '0;
        end else if (found && 2'(c) == winner) begin
          deficit_r[c] <= remain[c][FRAME_LEN_W-1:0];
        end
      end
      ptr_r   <= winner;
      fresh_r <= found;
    end
  end

`ifndef SYNTHESIS
  pick_only_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick |-> i_valid[o_pick_class]);

  pick_when_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_allow && i_valid != '0 && fits == i_valid |-> o_pick);

  deficit_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deficit_r[ptr_r] < frame_len_t'(2 ** FRAME_LEN_W - 4096));
`endif

endmodule

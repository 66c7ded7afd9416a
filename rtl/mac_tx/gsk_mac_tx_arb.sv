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

  typedef logic [REMAIN_W-1:0] remain_t;

  logic       [            1:0]       ptr_r;
  logic                               fresh_r;
  frame_len_t [NUM_CLASSES-1:0]       deficit_r;
  frame_len_t [NUM_CLASSES-1:0]       hdr_len_r;
  logic       [NUM_CLASSES-1:0][11:0] quantum_r;

  // credit of the next visit, less the header and less the minimum frame
  frame_len_t [NUM_CLASSES-1:0]       credit_r;
  remain_t    [NUM_CLASSES-1:0]       after_hdr_r;
  remain_t    [NUM_CLASSES-1:0]       after_pad_r;

  logic       [NUM_CLASSES-1:0]       padded;
  logic       [NUM_CLASSES-1:0]       fits;
  logic       [NUM_CLASSES-1:0]       passed;
  logic                               found;
  logic       [            1:0]       winner;

  frame_len_t [NUM_CLASSES-1:0]       deficit_nxt;
  frame_len_t [NUM_CLASSES-1:0]       credit_nxt;
  remain_t    [NUM_CLASSES-1:0]       after_hdr_nxt;
  remain_t    [NUM_CLASSES-1:0]       after_pad_nxt;

  // fit test on registered differences
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      padded[c] = frame_len_t'(i_len[c]) < frame_len_t'(MIN_DATA_BYTES) - hdr_len_r[c];
      fits[c] = i_valid[c] && (padded[c] ? !after_pad_r[c][REMAIN_W-1]
          : !after_hdr_r[c][REMAIN_W-1] && after_hdr_r[c] >= remain_t'(i_len[c]));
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

  // The credit of the next visit and its two differences are formed for every outcome from
  // registers and the settings of the next cycle, and the pick only selects one. This keeps
  // the adders off the path from the fit test back into the deficit.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      frame_len_t quantum;
      frame_len_t hold_credit;
      frame_len_t paid;
      remain_t    paid_hdr;
      remain_t    paid_pad;
      remain_t    spent_hdr;
      remain_t    spent_pad;
      frame_len_t carried;
      remain_t    carried_hdr;
      remain_t    carried_pad;
      logic       is_winner;

      quantum = frame_len_t'(i_quantum[c]);

      // untouched by this cycle
      hold_credit = fresh_r && 2'(c) == ptr_r ? deficit_r[c] : deficit_r[c] + quantum;

      // granted, the class stays on its visit
      paid = padded[c] ? after_pad_r[c][FRAME_LEN_W-1:0]
          : after_hdr_r[c][FRAME_LEN_W-1:0] - frame_len_t'(i_len[c]);
      paid_hdr = after_pad_r[c] - remain_t'(i_hdr_len[c]);
      paid_pad = after_pad_r[c] - remain_t'(MIN_DATA_BYTES);
      spent_hdr = after_hdr_r[c] - remain_t'(i_hdr_len[c]) - remain_t'(i_len[c]);
      spent_pad = after_hdr_r[c] - remain_t'(MIN_DATA_BYTES) - remain_t'(i_len[c]);

      // passed over, an empty class restarts from zero
      carried = i_valid[c] ? credit_r[c] + quantum : quantum;
      carried_hdr = i_valid[c] ? {1'b0, credit_r[c] + quantum} - remain_t'(i_hdr_len[c])
          : remain_t'(quantum) - remain_t'(i_hdr_len[c]);
      carried_pad = i_valid[c] ? {1'b0, credit_r[c] + quantum} - remain_t'(MIN_DATA_BYTES)
          : remain_t'(quantum) - remain_t'(MIN_DATA_BYTES);

      is_winner = found && 2'(c) == winner;
      deficit_nxt[c] = deficit_r[c];
      credit_nxt[c] = hold_credit;
      after_hdr_nxt[c] = {1'b0, hold_credit} - remain_t'(i_hdr_len[c]);
      after_pad_nxt[c] = {1'b0, hold_credit} - remain_t'(MIN_DATA_BYTES);
      if (i_allow && is_winner) begin
        deficit_nxt[c] = paid;
        credit_nxt[c] = paid;
        after_hdr_nxt[c] = padded[c] ? paid_hdr : spent_hdr;
        after_pad_nxt[c] = padded[c] ? paid_pad : spent_pad;
      end else if (i_allow && passed[c]) begin
        deficit_nxt[c] = i_valid[c] ? credit_r[c] : '0;
        credit_nxt[c] = carried;
        after_hdr_nxt[c] = carried_hdr;
        after_pad_nxt[c] = carried_pad;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r       <= '0;
      fresh_r     <= 1'b0;
      deficit_r   <= '0;
      hdr_len_r   <= '0;
      quantum_r   <= '0;
      credit_r    <= '0;
      after_hdr_r <= '0;
      after_pad_r <= {NUM_CLASSES{remain_t'(-MIN_DATA_BYTES)}};
    end else begin
      if (i_allow) begin
        ptr_r   <= winner;
        fresh_r <= found;
      end
      deficit_r   <= deficit_nxt;
      hdr_len_r   <= i_hdr_len;
      quantum_r   <= i_quantum;
      credit_r    <= credit_nxt;
      after_hdr_r <= after_hdr_nxt;
      after_pad_r <= after_pad_nxt;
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

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    credit_follows_deficit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_r[c] == (fresh_r && 2'(c) == ptr_r ? deficit_r[c]
          : deficit_r[c] + frame_len_t'(quantum_r[c])));

    differences_follow_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      after_hdr_r[c] == {1'b0, credit_r[c]} - remain_t'(hdr_len_r[c])
      && after_pad_r[c] == {1'b0, credit_r[c]} - remain_t'(MIN_DATA_BYTES));
  end
`endif

endmodule

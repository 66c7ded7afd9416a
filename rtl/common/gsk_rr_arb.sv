module gsk_rr_arb #(
    parameter int N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_accept,
    output logic                 o_valid,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_idx
);

  localparam int IDX_W = $clog2(N);

  if (N < 2) begin : g_bad_size
    $error("gsk_rr_arb: N must be at least 2");
  end

  // bit i is set when any of bits i down to 0 is set, in log2(N) levels
  function automatic logic [N-1:0] prefix_or(input logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic logic [N-1:0] lowest_one(input logic [N-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  // column b holds every index whose bit b is set
  function automatic logic [IDX_W-1:0][N-1:0] index_masks();
    logic [IDX_W-1:0][N-1:0] masks;
    for (int b = 0; b < IDX_W; b++) begin
      for (int i = 0; i < N; i++) begin
        masks[b][i] = i[b];
      end
    end
    return masks;
  endfunction

  localparam logic [IDX_W-1:0][N-1:0] INDEX_MASKS = index_masks();

  logic [N-1:0] mask_r;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // grant
  assign masked_req = i_req & mask_r;
  assign masked_grant = lowest_one(masked_req);
  assign plain_grant = lowest_one(i_req);

  assign o_valid = |i_req;
  assign o_grant = (|masked_req) ? masked_grant : plain_grant;

  always_comb begin
    for (int b = 0; b < IDX_W; b++) begin
      o_grant_idx[b] = |(o_grant & INDEX_MASKS[b]);
    end
  end

  // priority moves to the indices above the accepted grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else if (i_accept && o_valid) begin
      mask_r <= prefix_or(o_grant) << 1;
    end
  end

`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  grant_within_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  valid_is_any_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (|i_req));

  grant_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $onehot(o_grant));

  index_matches_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_grant[o_grant_idx]);

  mask_is_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (mask_r & (mask_r << 1)) == (mask_r << 1));
`endif

endmodule

module gsk_mac_tx_enc
  import gsk_pkg::*;
  import gsk_crc_pkg::*;
  import gsk_mac_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input wire_kind_e i_kind,
    input logic i_kill,
    input logic [31:0] i_data,
    input logic [1:0] i_bytes,

    output logic                o_start,
    output logic [XGMII_DW-1:0] o_txd,
    output logic [XGMII_CW-1:0] o_txc
);

  wire_kind_e                     kind_r;
  logic       [        31:0]      data_r;
  logic       [         1:0]      bytes_r;
  crc32_t                         crc_r;
  crc32_t                         crc_last;
  logic       [        31:0]      fcs_r;
  logic       [        31:0]      fcs_last;
  logic       [XGMII_DW-1:0]      txd;
  logic       [XGMII_CW-1:0]      txc;
  logic       [         3:0][1:0] shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kind_r <= K_IDLE;
    end else begin
      kind_r <= i_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r  <= i_data;
    bytes_r <= i_bytes;
  end

  // fcs byte for each lane, taken modulo 4 so the index stays inside the word
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      shift[lane] = 2'(lane) - bytes_r;
    end
  end

  assign crc_last = crc32_word(crc_r, data_r, {1'b0, bytes_r});
  assign fcs_last = crc32_fcs(crc_last);

  always_comb begin
    txd = {4{XGMII_IDLE}};
    txc = '1;
    case (kind_r)
      K_START: begin
        if (!i_kill) begin
          txd = {PREAMBLE, PREAMBLE, PREAMBLE, XGMII_START};
          txc = 4'b0001;
        end
      end
      K_PRE: begin
        txd = {SFD, PREAMBLE, PREAMBLE, PREAMBLE};
        txc = '0;
      end
      K_DATA: begin
        txd = data_r;
        txc = '0;
      end
      K_LAST: begin
        txc = '0;
        for (int lane = 0; lane < 4; lane++) begin
          txd[8*lane+:8] = lane < int'(bytes_r) ? data_r[8*lane+:8] : fcs_last[8*shift[lane]+:8];
        end
      end
      K_FCS: begin
        txd = crc32_fcs(crc_r);
        txc = '0;
      end
      K_TAIL: begin
        for (int lane = 0; lane < 4; lane++) begin
          if (lane < int'(bytes_r)) begin
            txd[8*lane+:8] = fcs_r[8*shift[lane]+:8];
            txc[lane] = 1'b0;
          end else if (lane == int'(bytes_r)) begin
            txd[8*lane+:8] = XGMII_TERM;
          end
        end
      end
      K_TERM: begin
        txd[7:0] = XGMII_TERM;
      end
      K_ABORT: begin
        txd = {4{XGMII_ERROR}};
      end
      K_BADFCS: begin
        // the complement of the fcs is the running crc itself
        txd = crc_r;
        txc = '0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_txd   <= {4{XGMII_IDLE}};
      o_txc   <= '1;
      o_start <= 1'b0;
      crc_r   <= CRC32_INIT;
      fcs_r   <= '0;
    end else begin
      o_txd   <= txd;
      o_txc   <= txc;
      o_start <= kind_r == K_START && !i_kill;
      if (kind_r == K_START) begin
        crc_r <= CRC32_INIT;
      end else if (kind_r == K_DATA) begin
        crc_r <= crc32_word(crc_r, data_r, 3'd4);
      end
      if (kind_r == K_LAST) begin
        fcs_r <= fcs_last;
      end
    end
  end

`ifndef SYNTHESIS
  last_beat_carries_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind_r inside {K_LAST, K_TAIL} |-> bytes_r != '0);

  tail_follows_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    kind_r == K_LAST |=> kind_r == K_TAIL && $stable(
      bytes_r
  ));

  kill_only_on_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill |-> kind_r == K_START);

  start_in_lane_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_txc[0] && o_txd[7:0] == XGMII_START |-> o_txc[3:1] == '0 && o_start);
`endif

endmodule

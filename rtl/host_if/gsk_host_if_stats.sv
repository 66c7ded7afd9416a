module gsk_host_if_stats
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [   NUM_FEEDS-1:0][FST_COUNT-1:0] i_feed_stat,
    input logic [   DST_COUNT-1:0]                i_dedup_stat,
    input logic [   XST_COUNT-1:0]                i_exact_stat,
    input logic [   SST_COUNT-1:0]                i_sched_stat,
    input logic [   OST_COUNT-1:0]                i_build_stat,
    input logic [   CST_COUNT-1:0]                i_tcp_tx_stat,
    input logic [   BST_COUNT-1:0]                i_retx_stat,
    input logic [   NUM_PORTS-1:0][RST_COUNT-1:0] i_tcp_rx_stat,
    input logic [   NUM_PORTS-1:0][TST_COUNT-1:0] i_mac_stat,
    input logic [   NUM_PORTS-1:0][          2:0] i_mac_bytes,
    input logic [   HST_COUNT-1:0]                i_host_stat,
    input logic [   NUM_PORTS-1:0][PST_COUNT-1:0] i_risk_stat,
    input logic [NUM_SESSIONS-1:0]                i_risk_stat_reject,

    input  logic [ 3:0] i_rd_block,
    input  logic [ 4:0] i_rd_index,
    output logic        o_rd_hit,
    input  logic        i_rd_valid,
    output logic        o_rd_data_valid,
    output logic [31:0] o_rd_data
);

  // blocks from 0x400 to the host streams, then the risk and session reject blocks
  localparam int NUM_UNIT_COUNTERS = NUM_FEEDS * FST_COUNT + DST_COUNT + XST_COUNT + SST_COUNT +
      OST_COUNT + CST_COUNT + BST_COUNT + NUM_PORTS * (RST_COUNT + TST_COUNT) + HST_COUNT;
  localparam int NUM_COUNTERS = NUM_UNIT_COUNTERS + PST_COUNT + NUM_SESSIONS;

  // The register map gives the reject counter of session s the word 0xB00 +
  // 4 * s, so the first block takes up to 32 sessions and the second the rest.
  localparam int REJECT_LOW_SIZE = NUM_SESSIONS < 32 ? NUM_SESSIONS : 32;
  localparam int REJECT_HIGH_SIZE = NUM_SESSIONS - REJECT_LOW_SIZE;

  localparam int CTR_W = $clog2(NUM_COUNTERS);
  localparam int CTR_SLOTS = 1 << CTR_W;
  localparam logic [CTR_W-1:0] LAST_COUNTER = CTR_W'(NUM_COUNTERS - 1);

  // A counter is flushed at least once per sweep of NUM_COUNTERS cycles, and
  // host reads can at most double that. TST_BYTES adds up to four a cycle and
  // a risk counter two, so eleven bits of pending count cannot overflow.
  localparam int PEND_W = 11;

  typedef logic [15:0][5:0] block_table_t;

  localparam block_table_t BLOCK_SIZE = {
    6'(REJECT_HIGH_SIZE),
    6'(REJECT_LOW_SIZE),
    6'(PST_COUNT),
    6'(HST_COUNT),
    6'(TST_COUNT),
    6'(TST_COUNT),
    6'(RST_COUNT),
    6'(RST_COUNT),
    6'(BST_COUNT),
    6'(CST_COUNT),
    6'(OST_COUNT),
    6'(SST_COUNT),
    6'(XST_COUNT),
    6'(DST_COUNT),
    6'(FST_COUNT),
    6'(FST_COUNT)
  };

  typedef logic [15:0][CTR_W-1:0] base_table_t;

  function automatic base_table_t block_bases();
    base_table_t bases;
    int next;
    next = 0;
    for (int block = 0; block < 16; block++) begin
      bases[block] = CTR_W'(next);
      next += int'(BLOCK_SIZE[block]);
    end
    return bases;
  endfunction

  localparam base_table_t BLOCK_BASE = block_bases();
  localparam int MAC_BLOCK = 10;
  localparam int RISK_BLOCK = 13;

  // one flat pulse vector in the order of the counter blocks
  logic [NUM_COUNTERS-1:0] pulse;
  logic [NUM_COUNTERS-1:0] pulse_r;
  logic [   NUM_PORTS-1:0][2:0] mac_bytes_r;
  logic [   NUM_PORTS-1:0][PST_COUNT-1:0] risk_stat_r;
  logic [NUM_COUNTERS-1:0][2:0] add;

  // the risk block's slot stays empty, its counters take the sum of both ports
  assign pulse = {
    i_risk_stat_reject,
    {PST_COUNT{1'b0}},
    i_host_stat,
    i_mac_stat,
    i_tcp_rx_stat,
    i_retx_stat,
    i_tcp_tx_stat,
    i_build_stat,
    i_sched_stat,
    i_exact_stat,
    i_dedup_stat,
    i_feed_stat
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= '0;
      mac_bytes_r <= '0;
      risk_stat_r <= '0;
    end else begin
      pulse_r <= pulse;
      mac_bytes_r <= i_mac_bytes;
      risk_stat_r <= i_risk_stat;
    end
  end

  // byte counters take a count, risk counters both ports' pulses, the rest a pulse
  always_comb begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      add[counter] = {2'd0, pulse_r[counter]};
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      add[int'(BLOCK_BASE[MAC_BLOCK+port])+TST_BYTES] = mac_bytes_r[port];
      for (int index = 0; index < PST_COUNT; index++) begin
        add[int'(BLOCK_BASE[RISK_BLOCK])+index] += 3'(risk_stat_r[port][index]);
      end
    end
  end

  // pending pulses per counter and the flags of counters written since reset
  logic [NUM_COUNTERS-1:0][PEND_W-1:0] pending_r;
  logic [   CTR_SLOTS-1:0][PEND_W-1:0] pending_pad;
  logic [NUM_COUNTERS-1:0]             written_r;
  logic [   CTR_SLOTS-1:0]             written_pad;

  // stage 0: one flush a cycle, a host read or the next counter of the sweep
  logic [       CTR_W-1:0]             sweep_r;
  logic [       CTR_W-1:0]             read_addr;
  logic [       CTR_W-1:0]             flush_addr;

  // stage 1: read-modify-write of the RAM word
  logic                                s1_valid_r;
  logic                                s1_read_r;
  logic [       CTR_W-1:0]             s1_addr_r;
  logic [      PEND_W-1:0]             s1_add_r;
  logic                                s1_written_r;
  logic                                s1_forward_r;
  logic [            31:0]             ram_rdata;
  logic [            31:0]             old_count;
  logic [            31:0]             new_count;
  logic [            31:0]             last_count_r;

  assign o_rd_hit   = {1'b0, i_rd_index} < BLOCK_SIZE[i_rd_block];
  assign read_addr  = BLOCK_BASE[i_rd_block] + CTR_W'(i_rd_index);
  assign flush_addr = i_rd_valid ? read_addr : sweep_r;

  always_comb begin
    pending_pad = '0;
    pending_pad[NUM_COUNTERS-1:0] = pending_r;
    written_pad = '0;
    written_pad[NUM_COUNTERS-1:0] = written_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r   <= '0;
      pending_r <= '0;
    end else begin
      if (!i_rd_valid) begin
        sweep_r <= sweep_r == LAST_COUNTER ? '0 : sweep_r + 1'b1;
      end
      for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
        if (flush_addr == CTR_W'(counter)) begin
          pending_r[counter] <= PEND_W'(add[counter]);
        end else begin
          pending_r[counter] <= pending_r[counter] + PEND_W'(add[counter]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_read_r  <= 1'b0;
    end else begin
      s1_valid_r <= 1'b1;
      s1_read_r  <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_addr_r    <= flush_addr;
    s1_add_r     <= pending_pad[flush_addr];
    s1_written_r <= written_pad[flush_addr];
    s1_forward_r <= s1_valid_r && s1_addr_r == flush_addr;
  end

  // The RAM gives the old word for a read of the word written in the same
  // cycle, so a flush right behind one of the same counter takes its sum.
  gsk_ram_1r1w #(
      .DEPTH(CTR_SLOTS),
      .WIDTH(32)
  ) u_counts (
      .i_clk    (i_clk),
      .i_wr_en  (s1_valid_r),
      .i_wr_addr(s1_addr_r),
      .i_wr_data(new_count),
      .i_rd_en  (1'b1),
      .i_rd_addr(flush_addr),
      .o_rd_data(ram_rdata)
  );

  always_comb begin
    if (s1_forward_r) begin
      old_count = last_count_r;
    end else if (s1_written_r) begin
      old_count = ram_rdata;
    end else begin
      old_count = '0;
    end
  end

  assign new_count = old_count + 32'(s1_add_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      o_rd_data_valid <= 1'b0;
    end else begin
      o_rd_data_valid <= s1_valid_r && s1_read_r;
      if (s1_valid_r) begin
        for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
          if (s1_addr_r == CTR_W'(counter)) begin
            written_r[counter] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    last_count_r <= new_count;
  end

  assign o_rd_data = last_count_r;

`ifndef SYNTHESIS
  logic [NUM_COUNTERS-1:0] pending_full;

  always_comb begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      pending_full[counter] = pending_r[counter] == '1;
    end
  end

  pending_never_wraps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_full == '0);

  read_only_of_a_counter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_rd_hit);

  sweep_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r <= LAST_COUNTER);

  one_read_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> !i_rd_valid);
`endif

endmodule

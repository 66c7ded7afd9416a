module gsk_host_if_stats
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_FEEDS-1:0][FST_COUNT-1:0] i_feed_stat,
    input logic [DST_COUNT-1:0]                i_dedup_stat,
    input logic [XST_COUNT-1:0]                i_exact_stat,
    input logic [SST_COUNT-1:0]                i_sched_stat,
    input logic [OST_COUNT-1:0]                i_build_stat,
    input logic [CST_COUNT-1:0]                i_tcp_tx_stat,
    input logic [BST_COUNT-1:0]                i_retx_stat,
    input logic [NUM_PORTS-1:0][RST_COUNT-1:0] i_tcp_rx_stat,
    input logic [NUM_PORTS-1:0][TST_COUNT-1:0] i_mac_stat,
    input logic [HST_COUNT-1:0]                i_host_stat,

    input  logic [ 3:0] i_rd_block,
    input  logic [ 4:0] i_rd_index,
    output logic        o_rd_hit,
    output logic [31:0] o_rd_data
);

  localparam int NUM_BLOCKS_STAT = 13;

  typedef enum logic [3:0] {
    BLK_FEED_A  = 4'd0,
    BLK_FEED_B  = 4'd1,
    BLK_DEDUP   = 4'd2,
    BLK_EXACT   = 4'd3,
    BLK_SCHED   = 4'd4,
    BLK_BUILD   = 4'd5,
    BLK_TCP_TX  = 4'd6,
    BLK_RETX    = 4'd7,
    BLK_PORT_RX0 = 4'd8,
    BLK_PORT_RX1 = 4'd9,
    BLK_PORT_TX0 = 4'd10,
    BLK_PORT_TX1 = 4'd11,
    BLK_HOST    = 4'd12
  } stat_block_e;

  logic [NUM_BLOCKS_STAT-1:0][31:0] block_data;
  logic [NUM_BLOCKS_STAT-1:0][ 5:0] block_size;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    gsk_host_if_counters #(
        .N(FST_COUNT)
    ) u_counters (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_pulse   (i_feed_stat[f]),
        .i_rd_index(i_rd_index),
        .o_rd_data (block_data[BLK_FEED_A+f])
    );
    assign block_size[BLK_FEED_A+f] = 6'(FST_COUNT);
  end

  gsk_host_if_counters #(
      .N(DST_COUNT)
  ) u_dedup (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_dedup_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_DEDUP])
  );
  assign block_size[BLK_DEDUP] = 6'(DST_COUNT);

  gsk_host_if_counters #(
      .N(XST_COUNT)
  ) u_exact (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_exact_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_EXACT])
  );
  assign block_size[BLK_EXACT] = 6'(XST_COUNT);

  gsk_host_if_counters #(
      .N(SST_COUNT)
  ) u_sched (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_sched_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_SCHED])
  );
  assign block_size[BLK_SCHED] = 6'(SST_COUNT);

  gsk_host_if_counters #(
      .N(OST_COUNT)
  ) u_build (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_build_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_BUILD])
  );
  assign block_size[BLK_BUILD] = 6'(OST_COUNT);

  gsk_host_if_counters #(
      .N(CST_COUNT)
  ) u_tcp_tx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_tcp_tx_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_TCP_TX])
  );
  assign block_size[BLK_TCP_TX] = 6'(CST_COUNT);

  gsk_host_if_counters #(
      .N(BST_COUNT)
  ) u_retx (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_retx_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_RETX])
  );
  assign block_size[BLK_RETX] = 6'(BST_COUNT);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gsk_host_if_counters #(
        .N(RST_COUNT)
    ) u_rx (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_pulse   (i_tcp_rx_stat[p]),
        .i_rd_index(i_rd_index),
        .o_rd_data (block_data[BLK_PORT_RX0+p])
    );
    assign block_size[BLK_PORT_RX0+p] = 6'(RST_COUNT);

    gsk_host_if_counters #(
        .N(TST_COUNT)
    ) u_tx (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_pulse   (i_mac_stat[p]),
        .i_rd_index(i_rd_index),
        .o_rd_data (block_data[BLK_PORT_TX0+p])
    );
    assign block_size[BLK_PORT_TX0+p] = 6'(TST_COUNT);
  end

  gsk_host_if_counters #(
      .N(HST_COUNT)
  ) u_host (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pulse   (i_host_stat),
      .i_rd_index(i_rd_index),
      .o_rd_data (block_data[BLK_HOST])
  );
  assign block_size[BLK_HOST] = 6'(HST_COUNT);

  // decode
  always_comb begin
    o_rd_hit  = 1'b0;
    o_rd_data = '0;
    if (int'(i_rd_block) < NUM_BLOCKS_STAT) begin
      o_rd_hit = {1'b0, i_rd_index} < block_size[i_rd_block];
      if (o_rd_hit) begin
        o_rd_data = block_data[i_rd_block];
      end
    end
  end

endmodule

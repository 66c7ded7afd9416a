module gsk_dedup_store
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // copy words, written when a header event attaches or allocates
    input logic      i_copy_wr_valid,
    input logic      i_copy_wr_feed,
    input entry_t    i_copy_wr_entry,
    input copy_hdr_t i_copy_wr_hdr,
    input copy_rpt_t i_copy_wr_rpt,
    input cyc_t      i_copy_wr_arrival,

    // patch values
    input logic     [NUM_FEEDS-1:0] i_fld_wr_valid,
    input entry_t   [NUM_FEEDS-1:0] i_fld_wr_entry,
    input patches_t [NUM_FEEDS-1:0] i_fld_wr_data,

    // order builder read
    input  logic     i_fld_rd_valid,
    input  entry_t   i_fld_rd_entry,
    input  logic     i_fld_rd_copy,
    output patches_t o_fld_rd_data,

    // risk check reads, one port per order port
    input  logic     [NUM_PORTS-1:0] i_risk_fld_rd_valid,
    input  entry_t   [NUM_PORTS-1:0] i_risk_fld_rd_entry,
    input  logic     [NUM_PORTS-1:0] i_risk_fld_rd_copy,
    output patches_t [NUM_PORTS-1:0] o_risk_fld_rd_data,

    // takeover read
    input  logic      i_hdr_rd_valid,
    input  entry_t    i_hdr_rd_entry,
    input  logic      i_hdr_rd_copy,
    output copy_hdr_t o_hdr_rd_data,

    // report read
    input  logic      i_rpt_rd_valid,
    input  entry_t    i_rpt_rd_entry,
    input  logic      i_rpt_rd_copy,
    output copy_rpt_t o_rpt_rd_data,

    // scheduler read of the arrival cycle, both copies at once
    input  entry_t                 i_arrival_rd_entry,
    output cyc_t   [NUM_FEEDS-1:0] o_arrival_rd_data
);

  patches_t  [NUM_FEEDS-1:0]                fld_rdata;
  patches_t  [NUM_PORTS-1:0][NUM_FEEDS-1:0] risk_rdata;
  logic      [NUM_PORTS-1:0]                risk_copy_r;
  copy_hdr_t [NUM_FEEDS-1:0]                hdr_rdata;
  copy_rpt_t [NUM_FEEDS-1:0]                rpt_rdata;
  logic                                     fld_copy_r;
  logic                                     hdr_copy_r;
  logic                                     rpt_copy_r;
  cyc_t      [NUM_FEEDS-1:0]                arrival_rdata;
  logic                                     hdr_bypass_r;
  logic                                     rpt_bypass_r;
  logic      [NUM_FEEDS-1:0]                arrival_bypass_r;
  copy_hdr_t                                copy_hdr_r;
  copy_rpt_t                                copy_rpt_r;
  cyc_t                                     copy_arrival_r;

  for (genvar feed = 0; feed < NUM_FEEDS; feed++) begin : g_feed
    gsk_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(patches_t))
    ) u_fields (
        .i_clk    (i_clk),
        .i_wr_en  (i_fld_wr_valid[feed]),
        .i_wr_addr(i_fld_wr_entry[feed]),
        .i_wr_data(i_fld_wr_data[feed]),
        .i_rd_en  (i_fld_rd_valid && i_fld_rd_copy == feed),
        .i_rd_addr(i_fld_rd_entry),
        .o_rd_data(fld_rdata[feed])
    );

    // Each risk port reads a copy of its own, written with the builder's
    // copy, so no read ever waits for another.
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_risk
      gsk_ram_1r1w #(
          .DEPTH(NUM_ENTRIES),
          .WIDTH($bits(patches_t))
      ) u_risk_fields (
          .i_clk    (i_clk),
          .i_wr_en  (i_fld_wr_valid[feed]),
          .i_wr_addr(i_fld_wr_entry[feed]),
          .i_wr_data(i_fld_wr_data[feed]),
          .i_rd_en  (i_risk_fld_rd_valid[port] && i_risk_fld_rd_copy[port] == feed),
          .i_rd_addr(i_risk_fld_rd_entry[port]),
          .o_rd_data(risk_rdata[port][feed])
      );
    end

    gsk_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(copy_hdr_t))
    ) u_hdr (
        .i_clk    (i_clk),
        .i_wr_en  (i_copy_wr_valid && i_copy_wr_feed == feed),
        .i_wr_addr(i_copy_wr_entry),
        .i_wr_data(i_copy_wr_hdr),
        .i_rd_en  (i_hdr_rd_valid && i_hdr_rd_copy == feed),
        .i_rd_addr(i_hdr_rd_entry),
        .o_rd_data(hdr_rdata[feed])
    );

    gsk_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(copy_rpt_t))
    ) u_rpt (
        .i_clk    (i_clk),
        .i_wr_en  (i_copy_wr_valid && i_copy_wr_feed == feed),
        .i_wr_addr(i_copy_wr_entry),
        .i_wr_data(i_copy_wr_rpt),
        .i_rd_en  (i_rpt_rd_valid && i_rpt_rd_copy == feed),
        .i_rd_addr(i_rpt_rd_entry),
        .o_rd_data(rpt_rdata[feed])
    );

    gsk_ram_1r1w #(
        .DEPTH(NUM_ENTRIES),
        .WIDTH($bits(cyc_t))
    ) u_arrival (
        .i_clk    (i_clk),
        .i_wr_en  (i_copy_wr_valid && i_copy_wr_feed == feed),
        .i_wr_addr(i_copy_wr_entry),
        .i_wr_data(i_copy_wr_arrival),
        .i_rd_en  (1'b1),
        .i_rd_addr(i_arrival_rd_entry),
        .o_rd_data(arrival_rdata[feed])
    );
  end

  // read data follows the copy of the last read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fld_copy_r  <= 1'b0;
      hdr_copy_r  <= 1'b0;
      rpt_copy_r  <= 1'b0;
      risk_copy_r <= '0;
    end else begin
      if (i_fld_rd_valid) begin
        fld_copy_r <= i_fld_rd_copy;
      end
      if (i_hdr_rd_valid) begin
        hdr_copy_r <= i_hdr_rd_copy;
      end
      if (i_rpt_rd_valid) begin
        rpt_copy_r <= i_rpt_rd_copy;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_risk_fld_rd_valid[port]) begin
          risk_copy_r[port] <= i_risk_fld_rd_copy[port];
        end
      end
    end
  end

  // A copy word read in the cycle of its write is taken from the write.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_bypass_r <= 1'b0;
      rpt_bypass_r <= 1'b0;
      arrival_bypass_r <= '0;
    end else begin
      hdr_bypass_r <= i_hdr_rd_valid && i_copy_wr_valid && i_copy_wr_feed == i_hdr_rd_copy &&
          i_copy_wr_entry == i_hdr_rd_entry;
      rpt_bypass_r <= i_rpt_rd_valid && i_copy_wr_valid && i_copy_wr_feed == i_rpt_rd_copy &&
          i_copy_wr_entry == i_rpt_rd_entry;
      for (int feed = 0; feed < NUM_FEEDS; feed++) begin
        arrival_bypass_r[feed] <= i_copy_wr_valid && i_copy_wr_feed == 1'(feed) &&
            i_copy_wr_entry == i_arrival_rd_entry;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_copy_wr_valid) begin
      copy_hdr_r     <= i_copy_wr_hdr;
      copy_rpt_r     <= i_copy_wr_rpt;
      copy_arrival_r <= i_copy_wr_arrival;
    end
  end

  assign o_fld_rd_data = fld_rdata[fld_copy_r];
  assign o_hdr_rd_data = hdr_bypass_r ? copy_hdr_r : hdr_rdata[hdr_copy_r];
  assign o_rpt_rd_data = rpt_bypass_r ? copy_rpt_r : rpt_rdata[rpt_copy_r];

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      o_risk_fld_rd_data[port] = risk_rdata[port][risk_copy_r[port]];
    end
  end

  always_comb begin
    for (int feed = 0; feed < NUM_FEEDS; feed++) begin
      o_arrival_rd_data[feed] = arrival_bypass_r[feed] ? copy_arrival_r : arrival_rdata[feed];
    end
  end

`ifndef SYNTHESIS
  write_enables_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_fld_wr_valid
  ) && !$isunknown(
      i_copy_wr_valid
  ));

  field_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fld_rd_valid |-> !$isunknown(
      {i_fld_rd_entry, i_fld_rd_copy}
  ));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_risk_check
    risk_read_valid_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        i_risk_fld_rd_valid[port]
    ));

    risk_read_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_risk_fld_rd_valid[port] |-> !$isunknown(
        {i_risk_fld_rd_entry[port], i_risk_fld_rd_copy[port]}
    ));
  end
`endif

endmodule

module gsk_host_if_axil
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic               i_axil_awvalid,
    output logic               o_axil_awready,
    input  logic [AXIL_AW-1:0] i_axil_awaddr,
    input  logic               i_axil_wvalid,
    output logic               o_axil_wready,
    input  logic [       31:0] i_axil_wdata,
    input  logic [        3:0] i_axil_wstrb,
    output logic               o_axil_bvalid,
    input  logic               i_axil_bready,
    output logic [        1:0] o_axil_bresp,
    input  logic               i_axil_arvalid,
    output logic               o_axil_arready,
    input  logic [AXIL_AW-1:0] i_axil_araddr,
    output logic               o_axil_rvalid,
    input  logic               i_axil_rready,
    output logic [       31:0] o_axil_rdata,
    output logic [        1:0] o_axil_rresp,

    output logic               o_req_valid,
    input  logic               i_req_ready,
    output logic               o_req_write,
    output logic [AXIL_AW-1:2] o_req_addr,
    output logic [       31:0] o_req_wdata,
    output logic [        3:0] o_req_strb,
    input  logic               i_rsp_valid,
    input  logic               i_rsp_write,
    input  logic [        1:0] i_rsp_resp,
    input  logic [       31:0] i_rsp_rdata
);

  logic               aw_held_r;
  logic [AXIL_AW-1:2] aw_addr_r;
  logic               w_held_r;
  logic [       31:0] w_data_r;
  logic [        3:0] w_strb_r;
  logic               ar_held_r;
  logic [AXIL_AW-1:2] ar_addr_r;
  logic               wr_taken_r;
  logic               rd_taken_r;
  logic               read_older_r;
  logic               bvalid_r;
  logic [        1:0] bresp_r;
  logic               rvalid_r;
  logic [        1:0] rresp_r;
  logic [       31:0] rdata_r;

  logic               aw_fire;
  logic               w_fire;
  logic               ar_fire;
  logic               b_fire;
  logic               r_fire;
  logic               wr_pending;
  logic               rd_pending;
  logic               write_complete_nxt;
  logic               take;

  // Ready is gated by the reset input itself so that an address can be taken
  // at the first edge after reset, while nothing is taken during it.
  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign o_axil_arready = i_rst_n && !ar_held_r;

  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire = i_axil_wvalid && o_axil_wready;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign b_fire = bvalid_r && i_axil_bready;
  assign r_fire = rvalid_r && i_axil_rready;

  // service order, a write and a read completing together go write first
  assign wr_pending = aw_held_r && w_held_r && !wr_taken_r;
  assign rd_pending = ar_held_r && !rd_taken_r;
  assign write_complete_nxt = (aw_held_r || aw_fire) && (w_held_r || w_fire);

  assign o_req_valid = wr_pending || rd_pending;
  assign o_req_write = wr_pending && (!rd_pending || !read_older_r);
  assign o_req_addr = o_req_write ? aw_addr_r : ar_addr_r;
  assign o_req_wdata = w_data_r;
  assign o_req_strb = w_strb_r;
  assign take = o_req_valid && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r    <= 1'b0;
      w_held_r     <= 1'b0;
      ar_held_r    <= 1'b0;
      wr_taken_r   <= 1'b0;
      rd_taken_r   <= 1'b0;
      read_older_r <= 1'b0;
      bvalid_r     <= 1'b0;
      bresp_r      <= '0;
      rvalid_r     <= 1'b0;
      rresp_r      <= '0;
      rdata_r      <= '0;
    end else begin
      if (aw_fire) begin
        aw_held_r <= 1'b1;
      end
      if (w_fire) begin
        w_held_r <= 1'b1;
      end
      if (ar_fire) begin
        ar_held_r    <= 1'b1;
        read_older_r <= !write_complete_nxt || wr_taken_r;
      end

      if (take && o_req_write) begin
        wr_taken_r <= 1'b1;
      end
      if (take && !o_req_write) begin
        rd_taken_r <= 1'b1;
      end

      if (i_rsp_valid && i_rsp_write) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_rsp_resp;
      end
      if (i_rsp_valid && !i_rsp_write) begin
        rvalid_r <= 1'b1;
        rresp_r  <= i_rsp_resp;
        rdata_r  <= i_rsp_rdata;
      end

      if (b_fire) begin
        bvalid_r   <= 1'b0;
        aw_held_r  <= 1'b0;
        w_held_r   <= 1'b0;
        wr_taken_r <= 1'b0;
      end
      if (r_fire) begin
        rvalid_r   <= 1'b0;
        ar_held_r  <= 1'b0;
        rd_taken_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) begin
      aw_addr_r <= i_axil_awaddr[AXIL_AW-1:2];
    end
    if (w_fire) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_r <= i_axil_araddr[AXIL_AW-1:2];
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;
  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rresp  = rresp_r;
  assign o_axil_rdata  = rdata_r;

`ifndef SYNTHESIS
  // address bits 1:0 are ignored by the register map
  unaligned_write_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire && i_axil_awaddr[1:0] != '0);

  unaligned_read_seen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ar_fire && i_axil_araddr[1:0] != '0);

  bvalid_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid_r && !i_axil_bready |=> bvalid_r && $stable(
      bresp_r
  ));

  rvalid_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rvalid_r && !i_axil_rready |=> rvalid_r && $stable(
      {rresp_r, rdata_r}
  ));

  one_write_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bvalid_r |-> aw_held_r && w_held_r && wr_taken_r);

  one_read_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rvalid_r |-> ar_held_r && rd_taken_r);

  response_only_for_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rsp_valid |-> (i_rsp_write ? wr_taken_r && !bvalid_r : rd_taken_r && !rvalid_r));

  master_holds_awaddr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));

  master_holds_wdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      {i_axil_wdata, i_axil_wstrb}
  ));

  master_holds_araddr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
`endif

endmodule

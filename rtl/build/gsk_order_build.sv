module gsk_order_build
  import gsk_pkg::*;
  import gsk_build_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // template and descriptor windows and commands
    input  logic     i_cfg_valid,
    input  cfg_req_t i_cfg_req,
    output logic     o_cfg_done,
    output cfg_rsp_t o_cfg_rsp,

    output tpl_info_t [NUM_TEMPLATES-1:0] o_tpl_info,
    input  logic      [NUM_TEMPLATES-1:0] i_tpl_held,

    // slot widths of every descriptor, for the risk check
    output gsk_risk_pkg::slot_widths_t [NUM_TEMPLATES-1:0] o_tpl_width,

    // per port, frames granted to the new-segment class
    input  tx_req_t [NUM_PORTS-1:0] i_tx_req,
    input  logic    [NUM_PORTS-1:0] i_grant_valid,
    input  grant_t  [NUM_PORTS-1:0] i_grant,
    output logic    [NUM_PORTS-1:0] o_psum_valid,
    output csum_t   [NUM_PORTS-1:0] o_psum,
    output logic    [NUM_PORTS-1:0] o_pay_valid,
    input  logic    [NUM_PORTS-1:0] i_pay_ready,
    output beat_t   [NUM_PORTS-1:0] o_pay,

    // field store of the dedup front
    output logic     o_fld_rd_valid,
    output entry_t   o_fld_rd_entry,
    output logic     o_fld_rd_copy,
    input  patches_t i_fld_rd_data,

    // host segment staging, data one cycle after the request
    output logic [NUM_PORTS-1:0]                  o_hseg_rd_valid,
    output logic [NUM_PORTS-1:0][HSEG_SLOT_W-1:0] o_hseg_rd_slot,
    output logic [NUM_PORTS-1:0][HSEG_WORD_W-1:0] o_hseg_rd_addr,
    input  logic [NUM_PORTS-1:0][           31:0] i_hseg_rd_data,

    output logic [OST_COUNT-1:0] o_stat
);

  logic       [NUM_PORTS-1:0]           grant_new;
  logic       [NUM_PORTS-1:0]           lookup_valid;
  tx_req_t    [NUM_PORTS-1:0]           lookup;
  logic       [NUM_PORTS-1:0]           lookup_accept;
  logic                                 lookup_turn_r;
  logic                                 lookup_port;
  logic                                 lookup_any;
  fetch_job_t [NUM_PORTS-1:0]           fetch;
  logic       [NUM_PORTS-1:0]           job_valid;
  patch_job_t [NUM_PORTS-1:0]           job;

  logic       [NUM_PORTS-1:0]           row_req;
  tpl_addr_t  [NUM_PORTS-1:0]           row_addr;
  logic       [NUM_PORTS-1:0]           row_grant;
  logic                                 row_turn_r;
  logic       [NUM_PORTS-1:0][JOBS-1:0] use_valid;
  logic       [NUM_PORTS-1:0][JOBS-1:0] use_hseg;
  tpl_t       [NUM_PORTS-1:0][JOBS-1:0] use_tpl;

  logic                                 ram_en;
  logic                                 ram_we;
  tpl_addr_t                            ram_addr;
  row_t                                 ram_wdata;
  row_t                                 ram_rdata;

  logic                                 desc_rd_en;
  tpl_t                                 desc_rd_addr;
  desc_t                                desc_rdata;

  tpl_t                                 cfg_tpl;
  logic                                 cfg_in_use;
  logic                                 cfg_tpl_req;
  logic                                 cfg_tpl_we;
  tpl_addr_t                            cfg_tpl_addr;
  row_t                                 cfg_tpl_wdata;
  logic                                 cfg_tpl_grant;
  logic                                 cfg_desc_rd_req;
  logic                                 cfg_desc_rd_grant;
  logic                                 cfg_desc_wr_en;
  desc_t                                cfg_desc_wr_data;
  logic                                 refused;
  logic                                 order_issue_r;
  logic                                 hseg_issue_r;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign grant_new[p] = i_grant_valid[p] && i_grant[p].class_id == CLS_NEW;
    assign fetch[p].is_hseg = i_tx_req[p].is_hseg;
    assign fetch[p].tpl = i_tx_req[p].tpl;
    assign fetch[p].len = i_tx_req[p].len;
    assign fetch[p].hslot = i_tx_req[p].hslot;

    gsk_build_sum u_sum (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_grant        (grant_new[p]),
        .i_req          (i_tx_req[p]),
        .o_lookup_valid (lookup_valid[p]),
        .o_lookup       (lookup[p]),
        .i_lookup_accept(lookup_accept[p]),
        .i_patches      (i_fld_rd_data),
        .i_desc         (desc_rdata),
        .o_psum_valid   (o_psum_valid[p]),
        .o_psum         (o_psum[p]),
        .o_job_valid    (job_valid[p]),
        .o_job          (job[p])
    );

    gsk_build_stream u_stream (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_grant        (grant_new[p]),
        .i_fetch        (fetch[p]),
        .i_job_valid    (job_valid[p]),
        .i_job          (job[p]),
        .o_row_req      (row_req[p]),
        .o_row_addr     (row_addr[p]),
        .i_row_grant    (row_grant[p]),
        .i_row_data     (ram_rdata),
        .o_hseg_rd_valid(o_hseg_rd_valid[p]),
        .o_hseg_rd_slot (o_hseg_rd_slot[p]),
        .o_hseg_rd_addr (o_hseg_rd_addr[p]),
        .i_hseg_rd_data (i_hseg_rd_data[p]),
        .o_pay_valid    (o_pay_valid[p]),
        .i_pay_ready    (i_pay_ready[p]),
        .o_pay          (o_pay[p]),
        .o_use_valid    (use_valid[p]),
        .o_use_hseg     (use_hseg[p]),
        .o_use_tpl      (use_tpl[p])
    );
  end

  // field store and descriptor reads, one port a cycle
  assign lookup_port = lookup_valid[1] && (!lookup_valid[0] || lookup_turn_r);
  assign lookup_any = |lookup_valid;
  assign lookup_accept[0] = lookup_any && !lookup_port;
  assign lookup_accept[1] = lookup_any && lookup_port;

  assign o_fld_rd_valid = lookup_any && !lookup[lookup_port].is_hseg;
  assign o_fld_rd_entry = lookup[lookup_port].entry;
  assign o_fld_rd_copy = lookup[lookup_port].copy;

  assign desc_rd_en = o_fld_rd_valid || cfg_desc_rd_grant;
  assign desc_rd_addr = o_fld_rd_valid ? lookup[lookup_port].tpl : cfg_tpl;
  assign cfg_desc_rd_grant = cfg_desc_rd_req && !o_fld_rd_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_turn_r <= 1'b0;
      order_issue_r <= 1'b0;
      hseg_issue_r  <= 1'b0;
    end else begin
      if (lookup_any) begin
        lookup_turn_r <= !lookup_port;
      end
      order_issue_r <= o_fld_rd_valid;
      hseg_issue_r  <= lookup_any && lookup[lookup_port].is_hseg;
    end
  end

  gsk_ram_1r1w #(
      .DEPTH(NUM_TEMPLATES),
      .WIDTH(DESC_BITS)
  ) u_desc (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_desc_wr_en),
      .i_wr_addr(cfg_tpl),
      .i_wr_data(cfg_desc_wr_data),
      .i_rd_en  (desc_rd_en),
      .i_rd_addr(desc_rd_addr),
      .o_rd_data(desc_rdata)
  );

  // template rows, ports ahead of the host
  always_comb begin
    row_grant = '0;
    if (row_req[0] && (!row_req[1] || !row_turn_r)) begin
      row_grant[0] = 1'b1;
    end else if (row_req[1]) begin
      row_grant[1] = 1'b1;
    end
  end

  assign cfg_tpl_grant = cfg_tpl_req && !(|row_req);
  assign ram_en = (|row_grant) || cfg_tpl_grant;
  assign ram_we = cfg_tpl_grant && cfg_tpl_we;
  assign ram_addr = row_grant[0] ? row_addr[0] : row_grant[1] ? row_addr[1] : cfg_tpl_addr;
  assign ram_wdata = cfg_tpl_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_turn_r <= 1'b0;
    end else if (|row_grant) begin
      row_turn_r <= row_grant[0];
    end
  end

  gsk_ram_sp #(
      .DEPTH(TPL_RAM_DEPTH),
      .WIDTH(ROW_BITS)
  ) u_templates (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // orders between grant and last beat
  always_comb begin
    cfg_in_use = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int j = 0; j < JOBS; j++) begin
        if (use_valid[p][j] && !use_hseg[p][j] && use_tpl[p][j] == cfg_tpl) begin
          cfg_in_use = 1'b1;
        end
      end
    end
  end

  gsk_build_cfg u_cfg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg_valid    (i_cfg_valid),
      .i_cfg_req      (i_cfg_req),
      .o_cfg_done     (o_cfg_done),
      .o_cfg_rsp      (o_cfg_rsp),
      .o_tpl_info     (o_tpl_info),
      .o_tpl_width    (o_tpl_width),
      .o_tpl          (cfg_tpl),
      .i_in_use       (cfg_in_use),
      .i_held         (i_tpl_held[cfg_tpl]),
      .o_tpl_req      (cfg_tpl_req),
      .o_tpl_we       (cfg_tpl_we),
      .o_tpl_addr     (cfg_tpl_addr),
      .o_tpl_wdata    (cfg_tpl_wdata),
      .i_tpl_grant    (cfg_tpl_grant),
      .i_tpl_rdata    (ram_rdata),
      .o_desc_rd_req  (cfg_desc_rd_req),
      .i_desc_rd_grant(cfg_desc_rd_grant),
      .i_desc_rdata   (desc_rdata),
      .o_desc_wr_en   (cfg_desc_wr_en),
      .o_desc_wr_data (cfg_desc_wr_data),
      .o_refused      (refused)
  );

  // statistics
  always_comb begin
    o_stat = '0;
    o_stat[OST_ORDERS] = order_issue_r;
    o_stat[OST_HSEGS] = hseg_issue_r;
    o_stat[OST_TPL_REFUSED] = refused;
  end

`ifndef SYNTHESIS
  // psum order per port is kept by the lookup queue, so count grants against sums
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check
    logic [3:0] owed_r;
    logic [7:0] age_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owed_r <= '0;
        age_r  <= '0;
      end else begin
        owed_r <= owed_r + 4'(grant_new[p]) - 4'(o_psum_valid[p]);
        age_r  <= (owed_r == '0 || o_psum_valid[p]) ? '0 : age_r + 1'b1;
      end
    end

    one_psum_per_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psum_valid[p] |-> owed_r != '0);

    psum_within_eight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r < 8'd8);
  end

  one_ram_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({row_grant, cfg_tpl_grant}));

  no_write_to_template_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> !cfg_in_use);

  field_read_for_orders_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fld_rd_valid |-> $onehot(
      lookup_accept
  ));
`endif

endmodule

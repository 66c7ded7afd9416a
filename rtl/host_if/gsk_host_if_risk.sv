module gsk_host_if_risk
  import gsk_pkg::*;
  import gsk_risk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // access from the register engine, held from the start until done
    input  logic                    i_start,
    input  logic                    i_write,
    input  logic [ RISK_ADDR_W-1:2] i_addr,
    input  logic [            31:0] i_wdata,
    input  logic [             3:0] i_strb,
    input  logic [NUM_SESSIONS-1:0] i_sess_installed,
    output logic                    o_done,
    output logic [             1:0] o_resp,
    output logic [            31:0] o_rdata,

    // config bus to the risk unit
    output logic     o_cfg_valid,
    output cfg_req_t o_cfg_req,
    input  logic     i_cfg_done,
    input  cfg_rsp_t i_cfg_rsp
);

  localparam int REG_WORDS = int'(RREG_ADJ_AMOUNT_HI) / 4 + 1;

  logic                       valid_r;
  logic                       merge_r;
  cfg_req_t                   req_r;
  logic                       done_r;
  logic     [            1:0] resp_r;
  logic     [           31:0] rdata_r;

  logic     [RISK_ADDR_W-1:0] offset;
  logic     [           31:0] byte_mask;
  logic                       is_exposure;
  logic                       is_cmd;
  logic                       mapped;
  risk_op_e                   cmd_op;
  sess_t                      cmd_session;
  logic                       exposure_refused;
  logic                       refused;
  logic                       full_word;

  assign offset = {i_addr, 2'b00};
  assign full_word = i_strb == 4'hf;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{i_strb[lane]}};
    end
  end

  // address map of the window
  assign is_exposure = offset >= RISK_ADDR_W'(RREG_EXPOSURE_BASE);
  assign is_cmd = offset == RISK_ADDR_W'(RREG_CMD);

  always_comb begin
    mapped = is_exposure;
    if (int'(i_addr) < REG_WORDS) begin
      mapped = !(offset inside {RISK_ADDR_W'('h00C), RISK_ADDR_W'('h02C), RISK_ADDR_W'('h03C)});
    end
  end

  // The host interface keeps the install state, so it refuses an exposure
  // write for an installed session or one under removal itself. An index past
  // the last session is left to the risk unit to refuse.
  assign cmd_op = risk_op_e'(i_wdata[10:8]);
  assign cmd_session = sess_t'(i_wdata[6:0]);
  assign exposure_refused = cmd_op == RCMD_WRITE_EXP && i_wdata[6:0] < 7'(NUM_SESSIONS) &&
      i_sess_installed[cmd_session];
  assign refused = i_write && (is_exposure || (is_cmd && (!full_word || exposure_refused)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      merge_r <= 1'b0;
      done_r  <= 1'b0;
      resp_r  <= RESP_OKAY;
      rdata_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        resp_r  <= RESP_OKAY;
        rdata_r <= '0;
        if (!mapped) begin
          done_r <= 1'b1;
          resp_r <= RESP_DECERR;
        end else if (refused) begin
          done_r <= 1'b1;
          resp_r <= RESP_SLVERR;
        end else begin
          valid_r <= 1'b1;
          merge_r <= i_write && !full_word;
        end
      end else if (valid_r && i_cfg_done) begin
        if (merge_r && !i_cfg_rsp.err) begin
          merge_r <= 1'b0;
        end else begin
          valid_r <= 1'b0;
          merge_r <= 1'b0;
          done_r  <= 1'b1;
          resp_r  <= i_cfg_rsp.err ? RESP_SLVERR : RESP_OKAY;
          rdata_r <= (i_write || i_cfg_rsp.err) ? '0 : i_cfg_rsp.rdata;
        end
      end
    end
  end

  // a partial write reads the word, merges the strobed bytes and writes it
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      req_r.write <= i_write && full_word;
      req_r.addr  <= 16'(offset);
      req_r.wdata <= i_wdata;
    end else if (valid_r && i_cfg_done && merge_r) begin
      req_r.write <= 1'b1;
      req_r.wdata <= (i_cfg_rsp.rdata & ~byte_mask) | (i_wdata & byte_mask);
    end
  end

  assign o_cfg_valid = valid_r;
  assign o_cfg_req = req_r;
  assign o_done = done_r;
  assign o_resp = resp_r;
  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !valid_r && !done_r);

  request_held_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && !i_cfg_done |=> valid_r && $stable(
      req_r
  ));

  done_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_done |-> valid_r);

  access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> $stable(
      {i_write, i_addr, i_wdata, i_strb}
  ));

  refused_never_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && (!mapped || refused) |=> !valid_r);

  command_written_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r && o_cfg_req.write |-> o_cfg_req.addr != RREG_CMD || full_word);

  readback_never_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> !o_cfg_req.write || o_cfg_req.addr < RREG_EXPOSURE_BASE);

  one_answer_per_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |=> !done_r);
`endif

endmodule

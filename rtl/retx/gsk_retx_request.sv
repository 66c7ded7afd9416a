module gsk_retx_request
  import gsk_pkg::*;
  import gsk_retx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_install_valid,
    input sess_t i_install_session,
    input logic  i_una_valid,
    input sess_t i_una_session,
    input logic  i_dupack_valid,
    input sess_t i_dupack,
    input logic  i_expire_valid,
    input sess_t i_expire,

    input logic [NUM_SESSIONS-1:0] i_active,

    input logic     [NUM_PORTS-1:0] i_job_take,
    input sess_t    [NUM_PORTS-1:0] i_job_session,
    input rd_kind_e [NUM_PORTS-1:0] i_job_kind,

    output logic [NUM_SESSIONS-1:0] o_rto_req,
    output logic [NUM_SESSIONS-1:0] o_fast_req
);

  logic                          dupack_valid_r;
  sess_t                         dupack_r;
  logic                          dupack_live;
  logic  [NUM_SESSIONS-1:0][1:0] dupack_count_r;
  logic  [NUM_SESSIONS-1:0]      rto_pend_r;
  logic  [NUM_SESSIONS-1:0]      fast_pend_r;

  // The duplicate ACK is registered before its count is looked up, to keep
  // the lookup off the input. One that meets an advance or an install of its
  // own session in the same cycle is dropped, because that clears the count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dupack_valid_r <= 1'b0;
    end else begin
      dupack_valid_r <= i_dupack_valid
          && !(i_una_valid && i_una_session == i_dupack)
          && !(i_install_valid && i_install_session == i_dupack);
    end
  end

  always_ff @(posedge i_clk) begin
    dupack_r <= i_dupack;
  end

  // resend requests and duplicate acknowledgments
  assign dupack_live = dupack_valid_r && i_active[dupack_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rto_pend_r     <= '0;
      fast_pend_r    <= '0;
      dupack_count_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (i_job_take[port] && i_job_kind[port] != RD_HOFF) begin
          fast_pend_r[i_job_session[port]] <= 1'b0;
          if (i_job_kind[port] == RD_RTO) begin
            rto_pend_r[i_job_session[port]] <= 1'b0;
          end
        end
      end
      if (i_expire_valid) begin
        rto_pend_r[i_expire] <= 1'b1;
      end
      if (dupack_live && dupack_count_r[dupack_r] != 2'd3) begin
        dupack_count_r[dupack_r] <= dupack_count_r[dupack_r] + 1'b1;
        if (dupack_count_r[dupack_r] == 2'd2) begin
          fast_pend_r[dupack_r] <= 1'b1;
        end
      end
      if (i_una_valid) begin
        dupack_count_r[i_una_session] <= '0;
      end
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (!i_active[session]) begin
          rto_pend_r[session]  <= 1'b0;
          fast_pend_r[session] <= 1'b0;
        end
      end
      if (i_install_valid) begin
        dupack_count_r[i_install_session] <= '0;
      end
    end
  end

  assign o_rto_req  = rto_pend_r;
  assign o_fast_req = fast_pend_r;

endmodule

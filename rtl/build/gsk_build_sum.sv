module gsk_build_sum
  import gsk_pkg::*;
  import gsk_build_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_grant,
    input tx_req_t i_req,

    output logic    o_lookup_valid,
    output tx_req_t o_lookup,
    input  logic    i_lookup_accept,

    input patches_t i_patches,
    input desc_t    i_desc,

    output logic  o_psum_valid,
    output csum_t o_psum,

    output logic       o_job_valid,
    output patch_job_t o_job
);

  localparam int REQ_BITS = $bits(tx_req_t);

  logic                          queue_ready;
  logic     [$clog2(JOBS+1)-1:0] queue_count;

  logic                          read_valid_r;
  logic                          read_hseg_r;
  logic     [   PATCH_CNT_W-1:0] read_count_r;
  seg_len_t                      read_len_r;
  csum_t                         read_hsum_r;

  csum_t                         base_r;
  csum_t    [     NUM_SLOTS-1:0] term_r;
  logic                          term_valid_r;
  logic                          term_hseg_r;
  csum_t                         hsum_r;

  logic     [     NUM_SLOTS-1:0] active;
  patches_t                      aligned;
  csum_t    [     NUM_SLOTS-1:0] term;

  // grants waiting for the shared read ports
  gsk_fifo #(
      .WIDTH(REQ_BITS),
      .DEPTH(JOBS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_grant),
      .o_ready(queue_ready),
      .i_data (i_req),
      .o_valid(o_lookup_valid),
      .i_ready(i_lookup_accept),
      .o_data (o_lookup),
      .o_count(queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_lookup_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_accept) begin
      read_hseg_r  <= o_lookup.is_hseg;
      read_count_r <= o_lookup.patch_cnt;
      read_len_r   <= o_lookup.len;
      read_hsum_r  <= o_lookup.hsum;
    end
  end

  // slot terms
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      csum_t patch_sum;
      active[k]  = i_desc.slot[k].enable && PATCH_CNT_W'(k) < read_count_r;
      aligned[k] = align_patch(i_patches[k], i_desc.slot[k].width);
      patch_sum  = sum_words64(aligned[k]);
      if (i_desc.slot[k].offset[0]) begin
        patch_sum = swap_bytes(patch_sum);
      end
      if (active[k]) begin
        term[k] = patch_sum;
      end else if (i_desc.slot[k].enable) begin
        term[k] = i_desc.default_sum[k];
      end else begin
        term[k] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_valid_r <= 1'b0;
      o_job_valid  <= 1'b0;
    end else begin
      term_valid_r <= read_valid_r;
      o_job_valid  <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      base_r        <= i_desc.base_sum;
      term_r        <= term;
      term_hseg_r   <= read_hseg_r;
      hsum_r        <= read_hsum_r;
      o_job.is_hseg <= read_hseg_r;
      o_job.len     <= read_len_r;
      o_job.active  <= read_hseg_r ? '0 : active;
      o_job.aligned <= aligned;
      for (int k = 0; k < NUM_SLOTS; k++) begin
        o_job.offset[k] <= i_desc.slot[k].offset;
        o_job.width[k]  <= i_desc.slot[k].width;
      end
    end
  end

  // payload sum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_psum_valid <= 1'b0;
    end else begin
      o_psum_valid <= term_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      if (term_hseg_r) begin
        o_psum <= hsum_r;
      end else begin
        o_psum <= gsk_crc_pkg::csum_add16(
            base_r,
            gsk_crc_pkg::csum_add16(
                gsk_crc_pkg::csum_add16(
                    term_r[0], term_r[1]
                ),
                gsk_crc_pkg::csum_add16(
                    term_r[2], term_r[3]))
        );
      end
    end
  end

`ifndef SYNTHESIS
  grant_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> queue_ready);

  accept_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_accept |-> o_lookup_valid);

  one_psum_per_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_accept |-> ##3 o_psum_valid);

  job_with_psum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |=> o_psum_valid);

  queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count) <= JOBS);
`endif

endmodule

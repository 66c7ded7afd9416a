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
    // the order takes its length from the grant, not from the descriptor
    // verilator lint_off UNUSEDSIGNAL
    input desc_t    i_desc,
    // verilator lint_on UNUSEDSIGNAL

    output logic  o_psum_valid,
    output csum_t o_psum,

    output logic       o_job_valid,
    output patch_job_t o_job
);

  localparam int COUNT_W = $clog2(JOBS + 1);
  localparam int SLOT_WORDS = MAX_SLOT_BYTES / 2;
  localparam int TERM_W = 16 + $clog2(SLOT_WORDS);
  localparam int SUM_W = 16 + $clog2(NUM_SLOTS + 1) + $clog2(SLOT_WORDS);

  logic                                      queue_ready;
  logic     [$clog2(JOBS+1)-1:0]             queue_count;
  logic                                      queue_push;
  logic                                      queue_pop;
  logic     [         JOB_W-1:0]             queue_slot;
  logic                                      queue_valid_r;
  tx_req_t  [          JOBS-1:0]             queue_r;

  logic                                      read_valid_r;
  logic                                      read_hseg_r;
  logic     [   PATCH_CNT_W-1:0]             read_count_r;
  seg_len_t                                  read_len_r;
  csum_t                                     read_hsum_r;

  logic     [     NUM_SLOTS-1:0]             active;
  patches_t                                  aligned;
  logic     [     NUM_SLOTS-1:0][TERM_W-1:0] term;

  logic                                      term_valid_r;
  logic                                      term_hseg_r;
  csum_t                                     term_hsum_r;
  csum_t                                     base_r;
  logic     [     NUM_SLOTS-1:0][TERM_W-1:0] term_r;

  logic                                      sum_valid_r;
  logic                                      sum_hseg_r;
  csum_t                                     sum_hsum_r;
  logic     [         SUM_W-1:0]             sum_r;
  logic     [         SUM_W-1:0]             total;

  // Grants wait for the shared read ports in a shift queue. The oldest is
  // always in entry 0, so the field store read leaves the unit without a read
  // mux in front of the pick between the ports.
  assign queue_ready = queue_count != COUNT_W'(JOBS);
  assign queue_push  = i_grant && queue_ready;
  assign queue_pop   = i_lookup_accept;
  assign queue_slot  = JOB_W'(queue_count - COUNT_W'(queue_pop));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count   <= '0;
      queue_valid_r <= 1'b0;
    end else begin
      queue_count   <= queue_count + COUNT_W'(queue_push) - COUNT_W'(queue_pop);
      queue_valid_r <= queue_count + COUNT_W'(queue_push) - COUNT_W'(queue_pop) != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < JOBS - 1; k++) begin
      if (queue_pop) begin
        queue_r[k] <= queue_r[k+1];
      end
    end
    if (queue_push) begin
      queue_r[queue_slot] <= i_req;
    end
  end

  assign o_lookup_valid = queue_valid_r;
  assign o_lookup = queue_r[0];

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

  // Slot terms and the payload sum leave out the end-around carry, and the
  // total is folded once in the last stage. The fold gives the same sum as a
  // chain of one's-complement adds.
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      logic [TERM_W-1:0] patch_sum;
      active[k]  = i_desc.slot[k].enable && PATCH_CNT_W'(k) < read_count_r;
      aligned[k] = align_patch(i_patches[k], i_desc.slot[k].width);
      patch_sum  = '0;
      for (int w = 0; w < SLOT_WORDS; w++) begin
        csum_t word;
        word = aligned[k][16*w+:16];
        if (i_desc.slot[k].offset[0]) begin
          word = swap_bytes(word);
        end
        patch_sum = patch_sum + TERM_W'(word);
      end
      if (active[k]) begin
        term[k] = patch_sum;
      end else if (i_desc.slot[k].enable) begin
        term[k] = TERM_W'(i_desc.default_sum[k]);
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
      term_hsum_r   <= read_hsum_r;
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

  always_comb begin
    total = SUM_W'(base_r);
    for (int k = 0; k < NUM_SLOTS; k++) begin
      total = total + SUM_W'(term_r[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r  <= 1'b0;
      o_psum_valid <= 1'b0;
    end else begin
      sum_valid_r  <= term_valid_r;
      o_psum_valid <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (term_valid_r) begin
      sum_r      <= total;
      sum_hseg_r <= term_hseg_r;
      sum_hsum_r <= term_hsum_r;
    end
  end

  // payload sum
  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      o_psum <= sum_hseg_r ? sum_hsum_r : gsk_crc_pkg::csum_fold32(32'(sum_r));
    end
  end

`ifndef SYNTHESIS
  grant_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> queue_ready);

  accept_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_accept |-> o_lookup_valid);

  one_psum_per_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lookup_accept |-> ##4 o_psum_valid);

  job_with_psum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> ##2 o_psum_valid);

  lookup_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_valid == (queue_count != '0));

  queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count) <= JOBS);
`endif

endmodule

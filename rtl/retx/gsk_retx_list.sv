module gsk_retx_list
  import gsk_pkg::*;
  import gsk_retx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_retire_valid,
    input logic        i_retire_aborted,
    input seg_retire_t i_retire,

    input logic   i_link_valid,
    input block_t i_link_addr,
    input block_t i_link_data,

    input logic [NUM_SESSIONS-1:0] i_walk_set,
    input seq_t [NUM_SESSIONS-1:0] i_snd_una,
    input logic [NUM_SESSIONS-1:0] i_flush,

    // segments being read, never freed while pinned
    input logic   [NUM_PINS-1:0] i_pin_valid,
    input block_t [NUM_PINS-1:0] i_pin_block,

    // list state of one session and a second link read port for the reader
    input  sess_t  i_query_session,
    output logic   o_query_live,
    output block_t o_query_head,
    output logic   o_query_settled,
    input  logic   i_chain_rd,
    input  block_t i_chain_rd_addr,
    output block_t o_chain_rd_data,

    output logic   o_free_valid,
    output sess_t  o_free_session,
    output block_t o_free_block,

    output logic o_seg_freed
);

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_CHECK,
    WALK_FREE,
    WALK_NEXT
  } walk_state_e;

  localparam int JOB_DEPTH = 4;

  // session lists
  logic [NUM_SESSIONS-1:0] live_r;
  block_t [NUM_SESSIONS-1:0] head_r;
  block_t [NUM_SESSIONS-1:0] tail_first_r;
  block_t [NUM_SESSIONS-1:0] tail_last_r;
  logic [NUM_SESSIONS-1:0] walk_pend_r;

  // walker
  walk_state_e state_r;
  logic abort_job_r;
  sess_t session_r;
  block_t seg_first_r;
  block_t block_r;
  logic block_from_ram_r;
  seg_blocks_t left_r;

  logic commit;
  logic list_kept;

  logic job_push;
  free_job_t job_in;
  logic job_valid;
  logic job_pop;
  free_job_t job;
  logic job_ready;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  logic walk_req_valid;
  logic [NUM_SESSIONS-1:0] walk_grant;
  sess_t walk_grant_idx;
  logic walk_start;
  logic walk_live;

  logic seg_wr;
  seg_entry_t seg_wr_data;
  logic seg_rd;
  block_t seg_rd_addr;
  seg_entry_t seg_rd_data;
  logic covered;
  logic pinned;

  logic link_wr;
  block_t link_wr_addr;
  block_t link_wr_data;
  logic alloc_pend_r;
  block_t alloc_addr_r;
  block_t alloc_data_r;
  logic link_rd;
  block_t link_rd_addr;
  block_t link_ram_data;
  logic link_wr_d_r;
  block_t link_wr_addr_d_r;
  block_t link_wr_data_d_r;
  block_t link_rd_addr_d_r;
  block_t link_rd_data;

  logic next_step;
  logic [NUM_SESSIONS-1:0] head_is_tail;
  logic seg_tail_r;
  logic session_commit;
  logic requeue;

  // retire
  assign commit = i_retire_valid && !i_retire_aborted;
  assign job_push = i_retire_valid && i_retire_aborted;
  assign job_in.session = i_retire.session;
  assign job_in.first_block = i_retire.first_block;
  assign job_in.count = i_retire.taken;

  gsk_fifo #(
      .WIDTH($bits(free_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(job_count)
  );

  // list update
  // A commit in the cycle in which the walker empties the list starts the
  // list again with the new segment as its head.
  assign next_step = state_r == WALK_NEXT;
  assign session_commit = commit && i_retire.session == session_r;
  assign list_kept = live_r[i_retire.session]
      && !(next_step && seg_tail_r && session_r == i_retire.session);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (next_step && seg_tail_r) begin
        live_r[session_r] <= 1'b0;
      end
      if (commit) begin
        live_r[i_retire.session] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_step && !seg_tail_r) begin
      head_r[session_r] <= link_rd_data;
    end
    if (commit) begin
      if (!list_kept) begin
        head_r[i_retire.session] <= i_retire.first_block;
      end
      tail_first_r[i_retire.session] <= i_retire.first_block;
      tail_last_r[i_retire.session]  <= i_retire.last_block;
    end
  end

  // segment table
  assign seg_wr = commit;
  assign seg_wr_data.seq_end = i_retire.seq_end;
  assign seg_wr_data.blocks = i_retire.blocks;

  gsk_ram_1r1w #(
      .DEPTH(NUM_BLOCKS),
      .WIDTH($bits(seg_entry_t))
  ) u_seg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (seg_wr),
      .i_wr_addr(i_retire.first_block),
      .i_wr_data(seg_wr_data),
      .i_rd_en  (seg_rd),
      .i_rd_addr(seg_rd_addr),
      .o_rd_data(seg_rd_data)
  );

  // Commits own the link write port. An allocation that meets a commit waits
  // until a cycle without one. Up to four records can commit back to back,
  // which is still well inside the 16 beats between allocations.
  assign link_wr = (commit && list_kept) || alloc_pend_r || i_link_valid;
  always_comb begin
    if (commit && list_kept) begin
      link_wr_addr = tail_last_r[i_retire.session];
      link_wr_data = i_retire.first_block;
    end else if (alloc_pend_r) begin
      link_wr_addr = alloc_addr_r;
      link_wr_data = alloc_data_r;
    end else begin
      link_wr_addr = i_link_addr;
      link_wr_data = i_link_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_pend_r <= 1'b0;
    end else begin
      alloc_pend_r <= (i_link_valid || alloc_pend_r) && commit && list_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link_valid) begin
      alloc_addr_r <= i_link_addr;
      alloc_data_r <= i_link_data;
    end
  end

  gsk_ram_1r1w #(
      .DEPTH(NUM_BLOCKS),
      .WIDTH(BLOCK_W)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data),
      .i_rd_en  (link_rd),
      .i_rd_addr(link_rd_addr),
      .o_rd_data(link_ram_data)
  );

  // The reader walks committed chains only, whose links were written at
  // least a cycle before, so its copy needs no write bypass.
  gsk_ram_1r1w #(
      .DEPTH(NUM_BLOCKS),
      .WIDTH(BLOCK_W)
  ) u_chain_ram (
      .i_clk    (i_clk),
      .i_wr_en  (link_wr),
      .i_wr_addr(link_wr_addr),
      .i_wr_data(link_wr_data),
      .i_rd_en  (i_chain_rd),
      .i_rd_addr(i_chain_rd_addr),
      .o_rd_data(o_chain_rd_data)
  );

  // The RAM returns old data for a read of the address written in the same
  // cycle, so the walker takes the write data instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_wr_d_r <= 1'b0;
    end else begin
      link_wr_d_r <= link_wr;
    end
  end

  always_ff @(posedge i_clk) begin
    link_wr_addr_d_r <= link_wr_addr;
    link_wr_data_d_r <= link_wr_data;
    if (link_rd) begin
      link_rd_addr_d_r <= link_rd_addr;
    end
  end

  assign link_rd_data = (link_wr_d_r && link_wr_addr_d_r == link_rd_addr_d_r) ? link_wr_data_d_r
      : link_ram_data;

  // pending walks
  gsk_rr_arb #(
      .N(NUM_SESSIONS)
  ) u_walk_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (walk_pend_r),
      .i_accept   (walk_start),
      .o_valid    (walk_req_valid),
      .o_grant    (walk_grant),
      .o_grant_idx(walk_grant_idx)
  );

  assign job_pop = state_r == WALK_IDLE && job_valid;
  assign walk_start = state_r == WALK_IDLE && !job_valid && walk_req_valid;
  assign walk_live = live_r[walk_grant_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_pend_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (walk_start && walk_grant[session]) begin
          walk_pend_r[session] <= 1'b0;
        end
        if (i_walk_set[session] || (commit && i_retire.session == sess_t'(session))
            || (requeue && session_r == sess_t'(session))) begin
          walk_pend_r[session] <= 1'b1;
        end
      end
    end
  end

  // segment check
  assign seg_rd = (walk_start && walk_live) || (next_step && !seg_tail_r);
  assign seg_rd_addr = next_step ? link_rd_data : head_r[walk_grant_idx];

  assign covered = i_flush[session_r] || seq_le(seg_rd_data.seq_end, i_snd_una[session_r]);
  always_comb begin
    pinned = 1'b0;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (i_pin_valid[pin] && i_pin_block[pin] == seg_first_r) begin
        pinned = 1'b1;
      end
    end
  end
  assign requeue = state_r == WALK_CHECK && covered && pinned;

  // The walk ends on a tail mark taken at the check and cleared by any later
  // commit of the session. The first block is back in the ring from the
  // first free and can be committed again for the same session before the
  // walk ends, so it is never compared with the tail after the check.
  always_comb begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      head_is_tail[session] = head_r[session] == tail_first_r[session];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == WALK_CHECK) begin
      seg_tail_r <= head_is_tail[session_r] && !session_commit;
    end else if (session_commit) begin
      seg_tail_r <= 1'b0;
    end
  end

  // block walk
  assign link_rd = state_r == WALK_FREE;
  assign link_rd_addr = block_from_ram_r ? link_rd_data : block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= WALK_IDLE;
    end else begin
      case (state_r)
        WALK_IDLE: begin
          if (job_pop) begin
            state_r <= WALK_FREE;
          end else if (walk_start && walk_live) begin
            state_r <= WALK_CHECK;
          end
        end
        WALK_CHECK: begin
          state_r <= (covered && !pinned) ? WALK_FREE : WALK_IDLE;
        end
        WALK_FREE: begin
          if (left_r == SEG_BLOCKS_W'(1)) begin
            state_r <= abort_job_r ? WALK_IDLE : WALK_NEXT;
          end
        end
        default: begin
          state_r <= seg_tail_r ? WALK_IDLE : WALK_CHECK;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      WALK_IDLE: begin
        abort_job_r      <= job_pop;
        block_from_ram_r <= 1'b0;
        if (job_pop) begin
          session_r <= job.session;
          block_r   <= job.first_block;
          left_r    <= job.count;
        end else begin
          session_r   <= walk_grant_idx;
          seg_first_r <= head_r[walk_grant_idx];
          block_r     <= head_r[walk_grant_idx];
        end
      end
      WALK_CHECK: begin
        left_r <= seg_rd_data.blocks;
      end
      WALK_FREE: begin
        block_from_ram_r <= 1'b1;
        left_r           <= left_r - 1'b1;
      end
      default: begin
        block_from_ram_r <= 1'b0;
        seg_first_r      <= link_rd_data;
        block_r          <= link_rd_data;
      end
    endcase
  end

  // A list is settled for the reader when no walk of it is pending or
  // running, so its head is the oldest segment not yet acknowledged.
  assign o_query_live = live_r[i_query_session];
  assign o_query_head = head_r[i_query_session];
  assign o_query_settled = !walk_pend_r[i_query_session]
      && !(state_r != WALK_IDLE && !abort_job_r && session_r == i_query_session)
      && !(walk_start && walk_grant_idx == i_query_session);

  assign o_free_valid = state_r == WALK_FREE;
  assign o_free_session = session_r;
  assign o_free_block = link_rd_addr;
  assign o_seg_freed = next_step;

`ifndef SYNTHESIS
  job_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    job_push |-> job_ready && int'(job_count) < JOB_DEPTH);

  link_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_pend_r |-> !i_link_valid);

  held_link_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_link_valid || alloc_pend_r) && commit && list_kept |=> alloc_pend_r);

  free_count_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WALK_FREE |-> left_r != '0);

  aborted_segment_owns_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> i_retire.taken != '0);

  checked_segment_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_CHECK |-> live_r[session_r] && head_r[session_r] == seg_first_r);

  walk_check_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_rd |=> state_r == WALK_CHECK);

  walk_tail_mark_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WALK_FREE || next_step) && !abort_job_r && seg_tail_r
    |-> live_r[session_r] && tail_first_r[session_r] == seg_first_r);

  walk_tail_mark_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WALK_CHECK || state_r == WALK_FREE) && session_commit |=> !seg_tail_r);

  walk_stops_at_segment_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WALK_FREE && left_r == SEG_BLOCKS_W'(1) |=> state_r != WALK_FREE);

  cp_pinned_segment_requeued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) requeue);

  cp_commit_while_list_empties :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    commit && next_step && seg_tail_r && session_r == i_retire.session);

  cp_first_block_committed_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == WALK_FREE || next_step) && !abort_job_r && session_commit
    && i_retire.first_block == seg_first_r);

  cp_abort_job_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_push && state_r != WALK_IDLE);
`endif

endmodule

module gsk_retx_ring_inv
  import gsk_pkg::*;
  import gsk_retx_pkg::*;
#(
    // copies of the RAMs from their write ports, for builds whose RAMs are macros
    parameter bit SHADOW = 1'b1,
    parameter int JOB_DEPTH = 4,
    parameter int PREFETCH = 3,
    // longest segment in blocks, less than the product's where the proof limits the length
    parameter int SEG_BLOCKS_MAX = int'(blocks_for_len('1)),
    localparam int RING_COUNT_W = $clog2(NUM_BLOCKS + 1),
    localparam int SLOT_W = $clog2(PREFETCH + 1),
    localparam int JOB_PTR_W = $clog2(JOB_DEPTH),
    localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // block ownership as the pops and frees give it
    input logic    [ NUM_BLOCKS-1:0] i_owned,
    input sess_t   [ NUM_BLOCKS-1:0] i_owner,
    input sess_t   [NUM_RECORDS-1:0] i_record_session,
    input record_t                   i_shadow_grant,
    input record_t                   i_shadow_pay,

    // fill and free count
    input logic        i_init_done,
    input logic        i_init_done_d,
    input block_t      i_init_block,
    input logic        i_ring_push_d,
    input block_cnt_t  i_avail,
    input logic        i_unused_valid,
    input seg_blocks_t i_unused_blocks,

    // free ring
    input logic   [RING_COUNT_W-1:0] i_ring_count,
    input logic                      i_ring_full,
    input logic   [RING_COUNT_W-1:0] i_ring_ram_count,
    input block_t                    i_ring_wr_ptr,
    input block_t                    i_ring_rd_ptr,
    input logic                      i_ring_read_pending,
    input logic   [      SLOT_W-1:0] i_ring_slot_count,
    input block_t [    PREFETCH-1:0] i_ring_slots,
    input block_t                    i_ring_rdata,
    input logic                      i_ring_ram_write,
    input block_t                    i_ring_ram_data,
    input block_t [  NUM_BLOCKS-1:0] i_ring_mem,

    // write side
    input logic        [     RECORD_W:0] i_rec_count,
    input record_t                       i_grant_ptr,
    input record_t                       i_pay_ptr,
    input record_t                       i_done_ptr,
    input record_t                       i_retire_ptr,
    input sess_t       [NUM_RECORDS-1:0] i_rec_session,
    input seg_blocks_t [NUM_RECORDS-1:0] i_rec_blocks,
    input block_t      [NUM_RECORDS-1:0] i_rec_first,
    input block_t      [NUM_RECORDS-1:0] i_rec_last,
    input seg_blocks_t [NUM_RECORDS-1:0] i_rec_taken,
    input logic        [NUM_RECORDS-1:0] i_rec_pay_done,
    input logic        [NUM_RECORDS-1:0] i_rec_done,
    input logic        [NUM_RECORDS-1:0] i_rec_aborted,
    input logic        [NUM_RECORDS-1:0] i_rec_desc_ready,
    input logic        [NUM_RECORDS-1:0] i_rec_desc_done,
    input logic                          i_fresh,
    input logic                          i_desc_row,
    input logic                          i_need_block,
    input logic                          i_row,
    input logic        [ WORD_IDX_W-1:0] i_word,
    input block_t                        i_wr_block,

    // session lists and walker
    input logic        [NUM_SESSIONS-1:0] i_live,
    input block_t      [NUM_SESSIONS-1:0] i_head,
    input block_t      [NUM_SESSIONS-1:0] i_tail_first,
    input block_t      [NUM_SESSIONS-1:0] i_tail_last,
    input logic        [             1:0] i_walk_state,
    input logic                           i_abort_job,
    input sess_t                          i_walk_session,
    input block_t                         i_seg_first,
    input logic                           i_walk_tail,
    input block_t                         i_walk_block,
    input logic                           i_block_from_ram,
    input seg_blocks_t                    i_left,
    input logic                           i_alloc_pend,
    input block_t                         i_alloc_addr,
    input block_t                         i_alloc_data,
    input block_t                         i_link_rd_data,
    input seg_blocks_t                    i_seg_rd_blocks,
    input logic                           i_commit,
    input logic                           i_list_kept,
    input logic                           i_link_wr,
    input block_t                         i_link_wr_addr,
    input block_t                         i_link_wr_data,
    input block_t      [  NUM_BLOCKS-1:0] i_link_mem,
    input logic                           i_seg_wr,
    input block_t                         i_seg_wr_addr,
    input seg_blocks_t                    i_seg_wr_blocks,
    input seg_blocks_t [  NUM_BLOCKS-1:0] i_seg_mem,

    // aborted segments waiting for the walker
    input logic      [JOB_COUNT_W-1:0] i_job_count,
    input logic                        i_job_full,
    input logic                        i_job_nonempty,
    input logic      [  JOB_PTR_W-1:0] i_job_wr_ptr,
    input logic      [  JOB_PTR_W-1:0] i_job_rd_ptr,
    input logic                        i_job_push,
    input free_job_t                   i_job_data,
    input free_job_t [  JOB_DEPTH-1:0] i_job_mem
);

  localparam int CHAIN_MAX = NUM_BLOCKS < SEG_BLOCKS_MAX ? NUM_BLOCKS : SEG_BLOCKS_MAX;
  localparam logic [1:0] WALK_IDLE = 2'd0;
  localparam logic [1:0] WALK_CHECK = 2'd1;
  localparam logic [1:0] WALK_FREE = 2'd2;
  localparam logic [1:0] WALK_NEXT = 2'd3;

  localparam logic [1:0] HELD_RECORD = 2'd0;
  localparam logic [1:0] HELD_LIST = 2'd1;
  localparam logic [1:0] HELD_JOB = 2'd2;
  localparam logic [1:0] HELD_WALK = 2'd3;

  block_t      [NUM_BLOCKS-1:0] ring_mem;
  block_t      [NUM_BLOCKS-1:0] link_mem;
  seg_blocks_t [NUM_BLOCKS-1:0] seg_mem;
  free_job_t   [ JOB_DEPTH-1:0] job_mem;

  if (SHADOW) begin : g_shadow
    block_t      [NUM_BLOCKS-1:0] ring_copy_r;
    block_t      [NUM_BLOCKS-1:0] link_copy_r;
    seg_blocks_t [NUM_BLOCKS-1:0] seg_copy_r;
    free_job_t   [ JOB_DEPTH-1:0] job_copy_r;

    always_ff @(posedge i_clk) begin
      if (i_ring_ram_write) begin
        ring_copy_r[i_ring_wr_ptr] <= i_ring_ram_data;
      end
      if (i_link_wr) begin
        link_copy_r[i_link_wr_addr] <= i_link_wr_data;
      end
      if (i_seg_wr) begin
        seg_copy_r[i_seg_wr_addr] <= i_seg_wr_blocks;
      end
      if (i_job_push) begin
        job_copy_r[i_job_wr_ptr] <= i_job_data;
      end
    end

    assign ring_mem = ring_copy_r;
    assign link_mem = link_copy_r;
    assign seg_mem  = seg_copy_r;
    assign job_mem  = job_copy_r;
  end else begin : g_direct
    assign ring_mem = i_ring_mem;
    assign link_mem = i_link_mem;
    assign seg_mem  = i_seg_mem;
    assign job_mem  = i_job_mem;
  end

  typedef struct packed {
    logic current;
    int position;
    int paid_count;
    int done_count;
    logic [NUM_BLOCKS-1:0] held;
    logic ring_fifo_ok;
    logic job_fifo_ok;
    logic records_ok;
    logic free_count_ok;
    logic fill_ok;
    logic walk_ok;
    logic check_ok;
    logic [NUM_SESSIONS-1:0] list_ok;
    logic [JOB_DEPTH-1:0] job_ok;
    logic pending_ok;
    logic [NUM_BLOCKS-1:0] block_ok;
  } result_t;

  result_t result;

  logic current;
  int position;
  int paid_count;
  int done_count;
  logic [NUM_BLOCKS-1:0] held;
  logic ring_fifo_ok;
  logic job_fifo_ok;
  logic records_ok;
  logic free_count_ok;
  logic fill_ok;
  logic walk_ok;
  logic check_ok;
  logic [NUM_SESSIONS-1:0] list_ok;
  logic [JOB_DEPTH-1:0] job_ok;
  logic pending_ok;
  logic [NUM_BLOCKS-1:0] block_ok;

  // A link written by an allocation can wait a few cycles behind commits.
  function automatic block_t next_of(input block_t block);
    return (i_alloc_pend && i_alloc_addr == block) ? i_alloc_data : link_mem[block];
  endfunction

  function automatic result_t evaluate();
    result_t                             r;
    logic        [  NUM_BLOCKS-1:0]      in_ring;
    logic        [  NUM_BLOCKS-1:0]      ring_twice;
    int                                  paid_count;
    int                                  done_count;
    int                                  reserved;
    logic                                current;
    int                                  position;
    logic                                flags_ordered;
    logic                                paid_taken_ok;
    logic                                current_ok;
    seg_blocks_t [ NUM_RECORDS-1:0]      taken_now;
    logic        [  NUM_BLOCKS-1:0]      held;
    logic        [  NUM_BLOCKS-1:0]      held_twice;
    logic        [  NUM_BLOCKS-1:0]      linked;
    logic        [  NUM_BLOCKS-1:0]      owner_ok;
    logic        [  NUM_BLOCKS-1:0]      fill_mask;
    logic        [  NUM_BLOCKS-1:0][1:0] held_kind;
    logic        [ NUM_RECORDS-1:0]      record_chain_ok;
    logic        [NUM_SESSIONS-1:0]      list_ok;
    logic        [NUM_SESSIONS-1:0]      list_active;
    block_t      [NUM_SESSIONS-1:0]      list_start;
    logic        [   JOB_DEPTH-1:0]      job_ok;
    logic                                walk_ok;
    block_t                              walk_cur;
    block_t                              walk_last;
    block_t                              walk_rest;
    logic                                ring_fifo_ok;
    logic                                job_fifo_ok;
    logic                                records_ok;
    logic                                free_count_ok;
    logic                                fill_ok;
    logic                                check_ok;
    logic                                pending_ok;
    logic        [  NUM_BLOCKS-1:0]      block_ok;
    block_t                              entry;
    block_t                              place;
    logic                                present;
    record_t                             rec;
    logic                                first_row;
    block_t                              cur;
    block_t                              last;
    free_job_t                           job;
    logic        [   JOB_PTR_W-1:0]      job_place;
    seg_blocks_t                         seg_left;
    logic                                is_tail;
    logic                                ended;
    logic                                on_walk;

    // Every index is computed into a variable first, because the formal
    // front end reads an array indexed by a cast expression wrongly.
    in_ring = '0;
    ring_twice = '0;
    for (int i = 0; i < PREFETCH + 1 + NUM_BLOCKS; i++) begin
      place = i_ring_rd_ptr + block_t'(i - PREFETCH - 1);
      if (i < PREFETCH) begin
        present = i < int'(i_ring_slot_count);
        entry   = i_ring_slots[i];
      end else if (i == PREFETCH) begin
        present = i_ring_read_pending;
        entry   = i_ring_rdata;
      end else begin
        if (i - PREFETCH - 1 >= int'(i_ring_ram_count)) begin
          break;
        end
        present = 1'b1;
        entry   = ring_mem[place];
      end
      if (present) begin
        ring_twice[entry] = ring_twice[entry] | in_ring[entry];
        in_ring[entry] = 1'b1;
      end
    end

    // records
    paid_count = 0;
    done_count = 0;
    reserved = 0;
    flags_ordered = 1'b1;
    paid_taken_ok = 1'b1;
    for (int i = 0; i < NUM_RECORDS; i++) begin
      rec = i_retire_ptr + record_t'(i);
      taken_now[i] = '0;
      if (i < int'(i_rec_count)) begin
        if (i_rec_pay_done[rec]) begin
          flags_ordered &= paid_count == i;
          paid_count += 1;
          taken_now[i] = i_rec_taken[rec];
          paid_taken_ok &= i_rec_taken[rec] != '0 && i_rec_taken[rec] <= i_rec_blocks[rec];
          if (i_rec_done[rec] && !i_rec_aborted[rec]) begin
            paid_taken_ok &= i_rec_taken[rec] == i_rec_blocks[rec];
          end
        end else if (paid_count == i && !i_fresh) begin
          taken_now[i] = i_rec_taken[rec];
        end
        if (i_rec_done[rec]) begin
          flags_ordered &= done_count == i;
          done_count += 1;
        end
        // the descriptor row waits for the first payload row
        first_row = i_rec_pay_done[rec] || (paid_count == i && !i_fresh && !i_desc_row);
        flags_ordered &= !(i_rec_desc_ready[rec] && i_rec_desc_done[rec])
            && (i_rec_desc_ready[rec] || i_rec_desc_done[rec]) == first_row;
        reserved += int'(i_rec_blocks[rec]) - int'(taken_now[i]);
      end else begin
        flags_ordered &= !i_rec_desc_ready[rec];
      end
    end

    // payload position of the record being written, descriptor included
    current = paid_count < int'(i_rec_count);
    position = 16 * (int'(i_rec_taken[i_pay_ptr]) - 1) + 8 * int'(i_row) + int'(i_word)
        + 16 * int'(i_need_block);
    if (i_fresh) begin
      current_ok = int'(i_word) == DESC_WORDS && !i_row && !i_need_block && !i_desc_row;
    end else begin
      current_ok = current && i_rec_taken[i_pay_ptr] != '0
          && i_rec_taken[i_pay_ptr] <= i_rec_blocks[i_pay_ptr]
          && i_wr_block == i_rec_last[i_pay_ptr] && position > DESC_WORDS
          && i_desc_row == (position < WORDS_PER_ROW)
          && (!i_need_block || i_rec_taken[i_pay_ptr] < i_rec_blocks[i_pay_ptr]);
    end

    held = '0;
    held_twice = '0;
    held_kind = '0;
    linked = '0;
    owner_ok = '1;

    // blocks taken by the records
    for (int i = 0; i < NUM_RECORDS; i++) begin
      rec = i_retire_ptr + record_t'(i);
      cur = i_rec_first[rec];
      last = cur;
      record_chain_ok[i] = int'(taken_now[i]) <= CHAIN_MAX;
      for (int j = 0; j < CHAIN_MAX; j++) begin
        if (j < int'(taken_now[i])) begin
          held_twice[cur] |= held[cur];
          held[cur] = 1'b1;
          owner_ok[cur] = i_owner[cur] == i_rec_session[rec];
          held_kind[cur] = HELD_RECORD;
          linked[cur] = j + 1 < int'(taken_now[i]);
          last = cur;
          cur = next_of(cur);
        end
      end
      if (taken_now[i] != '0) begin
        record_chain_ok[i] &= last == i_rec_last[rec];
      end
    end

    // aborted segments
    for (int i = 0; i < JOB_DEPTH; i++) begin
      job_place = i_job_rd_ptr + JOB_PTR_W'(i);
      job = job_mem[job_place];
      job_ok[i] = 1'b1;
      if (i < int'(i_job_count)) begin
        job_ok[i] = job.count != '0 && int'(job.count) <= CHAIN_MAX;
        cur = job.first_block;
        for (int j = 0; j < CHAIN_MAX; j++) begin
          if (j < int'(job.count)) begin
            held_twice[cur] |= held[cur];
            held[cur] = 1'b1;
            owner_ok[cur] = i_owner[cur] == job.session;
            held_kind[cur] = HELD_JOB;
            linked[cur] = j + 1 < int'(job.count);
            cur = next_of(cur);
          end
        end
      end
    end

    // blocks the walker is returning
    walk_cur = i_block_from_ram ? i_link_rd_data : i_walk_block;
    walk_ok = 1'b1;
    cur = walk_cur;
    last = cur;
    if (i_walk_state == WALK_FREE) begin
      walk_ok = i_left != '0 && int'(i_left) <= CHAIN_MAX;
      for (int j = 0; j < CHAIN_MAX; j++) begin
        if (j < int'(i_left)) begin
          held_twice[cur] |= held[cur];
          held[cur] = 1'b1;
          owner_ok[cur] = i_owner[cur] == i_walk_session;
          held_kind[cur] = HELD_WALK;
          linked[cur] = j + 1 < int'(i_left);
          last = cur;
          cur = next_of(cur);
        end
      end
    end
    walk_last = last;
    walk_rest = cur;

    // session lists, after the segment that the walker is freeing
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      on_walk = (i_walk_state == WALK_FREE || i_walk_state == WALK_NEXT) && !i_abort_job
          && i_walk_session == sess_t'(s);
      list_ok[s] = 1'b1;
      if (on_walk) begin
        is_tail = i_walk_tail;
        list_ok[s] = i_live[s] && i_head[s] == i_seg_first;
        if (i_walk_state == WALK_FREE && is_tail) begin
          list_ok[s] &= walk_last == i_tail_last[s];
        end
        list_active[s] = !is_tail;
        list_start[s]  = i_walk_state == WALK_FREE ? walk_rest : i_link_rd_data;
      end else begin
        list_active[s] = i_live[s];
        list_start[s]  = i_head[s];
      end

      cur = list_start[s];
      seg_left = '0;
      is_tail = 1'b0;
      ended = !list_active[s];
      for (int j = 0; j < NUM_BLOCKS; j++) begin
        if (ended) begin
          break;
        end
        if (seg_left == '0) begin
          seg_left = seg_mem[cur];
          is_tail  = cur == i_tail_first[s];
          list_ok[s] &= seg_left != '0 && int'(seg_left) <= CHAIN_MAX;
        end
        held_twice[cur] |= held[cur];
        held[cur] = 1'b1;
        owner_ok[cur] = i_owner[cur] == sess_t'(s);
        held_kind[cur] = HELD_LIST;
        seg_left = seg_left - 1'b1;
        linked[cur] = seg_left != '0;
        if (seg_left == '0 && is_tail) begin
          ended = 1'b1;
          list_ok[s] &= cur == i_tail_last[s];
        end
        cur = next_of(cur);
      end
      list_ok[s] &= ended;
    end

    // fifo accounting
    ring_fifo_ok = int'(i_ring_count) == int'(i_ring_ram_count) + int'(i_ring_read_pending)
        + int'(i_ring_slot_count) && int'(i_ring_count) <= NUM_BLOCKS
        && i_ring_full == (int'(i_ring_count) == NUM_BLOCKS)
        && int'(i_ring_slot_count) + int'(i_ring_read_pending) <= PREFETCH
        && (!i_ring_read_pending || i_ring_slot_count != '0)
        && (i_ring_ram_count == '0
            || int'(i_ring_slot_count) + int'(i_ring_read_pending) >= PREFETCH - 1)
        && block_t'(i_ring_wr_ptr - i_ring_rd_ptr) == block_t'(i_ring_ram_count);
    job_fifo_ok = int'(i_job_count) <= JOB_DEPTH
        && i_job_full == (int'(i_job_count) == JOB_DEPTH)
        && i_job_nonempty == (i_job_count != '0)
        && JOB_PTR_W'(i_job_wr_ptr - i_job_rd_ptr) == JOB_PTR_W'(i_job_count);

    // record pointers and the free count
    records_ok = int'(i_rec_count) <= NUM_RECORDS && flags_ordered && paid_taken_ok && current_ok
        && record_t'(int'(i_retire_ptr) + int'(i_rec_count)) == i_grant_ptr
        && record_t'(int'(i_retire_ptr) + paid_count) == i_pay_ptr
        && record_t'(int'(i_retire_ptr) + done_count) == i_done_ptr
        && i_shadow_grant == i_grant_ptr && i_shadow_pay == i_pay_ptr && &record_chain_ok;
    for (int i = 0; i < NUM_RECORDS; i++) begin
      rec = i_retire_ptr + record_t'(i);
      if (i < int'(i_rec_count)) begin
        records_ok &= i_rec_blocks[rec] != '0 && int'(i_rec_blocks[rec]) <= CHAIN_MAX
            && i_record_session[rec] == i_rec_session[rec];
      end
    end
    free_count_ok = int'(i_avail) + int'(i_ring_push_d) + reserved
        + (i_unused_valid ? int'(i_unused_blocks) : 0) == int'(i_ring_count);
    fill_ok = i_init_done || (i_rec_count == '0 && i_live == '0 && i_walk_state == WALK_IDLE
        && i_job_count == '0 && !i_alloc_pend && !i_unused_valid && !i_init_done_d
        && int'(i_ring_count) == int'(i_init_block));

    // The walker checks the list head, and a segment marked as the tail
    // during its walk is still the tail of its session.
    check_ok = (i_walk_state != WALK_CHECK || (!i_abort_job && i_live[i_walk_session]
        && i_head[i_walk_session] == i_seg_first && i_walk_block == i_seg_first
        && !i_block_from_ram && i_seg_rd_blocks == seg_mem[i_seg_first]))
        && (i_walk_state != WALK_FREE || i_abort_job || i_block_from_ram
            || i_walk_block == i_seg_first)
        && (!(i_walk_state == WALK_FREE || i_walk_state == WALK_NEXT) || i_abort_job
            || !i_walk_tail || i_tail_first[i_walk_session] == i_seg_first)
        && (i_walk_state != WALK_NEXT || !i_abort_job);

    // A link held back by commits is written before the walker reads it,
    // and only the walker's own approach finds it at the start of a list.
    pending_ok = !i_alloc_pend || (!i_need_block && held[i_alloc_addr] && linked[i_alloc_addr]
        && (held_kind[i_alloc_addr] == HELD_RECORD || held_kind[i_alloc_addr] == HELD_LIST)
        && !(i_walk_state == WALK_FREE && walk_cur == i_alloc_addr)
        && !(i_walk_state == WALK_CHECK && i_seg_first == i_alloc_addr && i_commit
             && i_list_kept));
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (i_alloc_pend && list_active[s] && list_start[s] == i_alloc_addr) begin
        pending_ok &= i_walk_state != WALK_IDLE && !i_abort_job && i_walk_session == sess_t'(s);
      end
    end

    // every block in exactly one place
    if (!i_init_done) begin
      for (int b = 0; b < NUM_BLOCKS; b++) begin
        fill_mask[b] = b < int'(i_init_block);
      end
      block_ok = ~(in_ring ^ fill_mask) & ~ring_twice & ~held & ~i_owned;
    end else begin
      block_ok = ~ring_twice & ~held_twice & (in_ring ^ held) & ~(i_owned ^ held) & owner_ok;
    end
    r.current = current;
    r.position = position;
    r.paid_count = paid_count;
    r.done_count = done_count;
    r.held = held;
    r.ring_fifo_ok = ring_fifo_ok;
    r.job_fifo_ok = job_fifo_ok;
    r.records_ok = records_ok;
    r.free_count_ok = free_count_ok;
    r.fill_ok = fill_ok;
    r.walk_ok = walk_ok;
    r.check_ok = check_ok;
    r.list_ok = list_ok;
    r.job_ok = job_ok;
    r.pending_ok = pending_ok;
    r.block_ok = block_ok;
    return r;
  endfunction

  // The proof evaluates the state of the current cycle. Simulation does it
  // once a cycle, on the falling edge, when every input has settled.
`ifdef FORMAL
  always_comb result = evaluate();
`else
  always @(negedge i_clk) result = evaluate();
`endif

  assign current = result.current;
  assign position = result.position;
  assign paid_count = result.paid_count;
  assign done_count = result.done_count;
  assign held = result.held;
  assign ring_fifo_ok = result.ring_fifo_ok;
  assign job_fifo_ok = result.job_fifo_ok;
  assign records_ok = result.records_ok;
  assign free_count_ok = result.free_count_ok;
  assign fill_ok = result.fill_ok;
  assign walk_ok = result.walk_ok;
  assign check_ok = result.check_ok;
  assign list_ok = result.list_ok;
  assign job_ok = result.job_ok;
  assign pending_ok = result.pending_ok;
  assign block_ok = result.block_ok;

  // the same checks in the proof and in simulation
`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assert (ring_fifo_ok);
      assert (job_fifo_ok);
      assert (records_ok);
      assert (free_count_ok);
      assert (fill_ok);
      assert (walk_ok && check_ok);
      assert (&list_ok);
      assert (&job_ok);
      assert (pending_ok);
      assert (&block_ok);
    end
  end
`else
  ring_parts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_fifo_ok);

  job_parts_add_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_fifo_ok);

  records_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) records_ok);

  free_count_is_ring_less_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_ok);

  fill_before_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_ok);

  walker_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_ok && check_ok);

  lists_end_at_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &list_ok);

  jobs_hold_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &job_ok);

  held_link_written_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_ok);

  block_in_one_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &block_ok);
`endif

endmodule

module gsk_fifo_ram #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 512,
    parameter bit READY_REG = 1'b0,
    parameter bit IN_REG = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  // Three prefetch slots are the fewest that keep the head valid while the
  // RAM refills them with its one-cycle read latency.
  localparam int PREFETCH = 3;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam int SLOT_W = $clog2(PREFETCH + 1);
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(PREFETCH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("gsk_fifo_ram: DEPTH must be at least 2");
  end

  // the registered push holds one place, so two would not stream a word a cycle
  if (IN_REG && DEPTH < 3) begin : g_bad_in_reg_depth
    $error("gsk_fifo_ram: IN_REG needs a DEPTH of at least 3");
  end

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  // only the gated ready reads the full flag
  // verilator lint_off UNUSEDSIGNAL
  logic full_r;
  // verilator lint_on UNUSEDSIGNAL
  logic push;
  logic pop;
  logic core_push;
  logic [WIDTH-1:0] core_data;
  logic in_flight;

  logic [COUNT_W-1:0] ram_count_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic ram_write;
  logic ram_read;
  logic read_pending_r;
  logic [WIDTH-1:0] ram_rdata;

  logic [PREFETCH-1:0][WIDTH-1:0] slot_data_r;
  logic [PREFETCH-1:0][WIDTH-1:0] slot_data_nxt;
  logic [SLOT_W-1:0] slot_count_r;
  logic [SLOT_W-1:0] slot_count_nxt;
  logic [SLOT_W-1:0] slot_kept;
  logic bypass;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  // A full fifo refuses a push even in a cycle that pops. Ready is gated by
  // the reset input itself, so nothing is taken while the fifo is in reset.
  // With READY_REG the ready is a register instead, low in reset and in the
  // first cycle after it, for a fifo whose ready leaves the unit.
  if (READY_REG) begin : g_ready_reg
    logic ready_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= 1'b0;
      end else begin
        ready_r <= count_nxt != FULL_COUNT;
      end
    end

    assign o_ready = ready_r;
  end else begin : g_ready_gated
    assign o_ready = i_rst_n && !full_r;
  end
  assign o_valid = slot_count_r != '0;
  assign o_data = slot_data_r[0];
  assign o_count = count_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign count_nxt = count_r + COUNT_W'(push) - COUNT_W'(pop);

  // With IN_REG a push waits one cycle in a register before it reaches the
  // slots or the RAM, so the RAM write pins are driven from flops and not
  // from the unit's inputs. It is counted from the cycle it is taken, so
  // ready and the count see the same depth, and only the head shows it a
  // cycle later.
  if (IN_REG) begin : g_in_reg
    logic in_valid_r;
    logic [WIDTH-1:0] in_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        in_valid_r <= 1'b0;
      end else begin
        in_valid_r <= push;
      end
    end

    always_ff @(posedge i_clk) begin
      in_data_r <= i_data;
    end

    assign core_push = in_valid_r;
    assign core_data = in_data_r;
    assign in_flight = in_valid_r;
  end else begin : g_in_direct
    assign core_push = push;
    assign core_data = i_data;
    assign in_flight = 1'b0;
  end

  // A push skips the RAM while the RAM holds nothing, even with a read in
  // flight, so the RAM is only used once the slots are nearly full.
  assign slot_kept = slot_count_r - SLOT_W'(pop);
  assign bypass = core_push && ram_count_r == '0 && (slot_kept + SLOT_W'(read_pending_r)) < SLOT_LIMIT;
  assign ram_write = core_push && !bypass;
  assign ram_read = ram_count_r != '0 && (slot_count_r + SLOT_W'(read_pending_r)) < SLOT_LIMIT;

  // slots, read data lands ahead of a bypassed push
  always_comb begin
    slot_data_nxt = slot_data_r;
    if (pop) begin
      for (int slot = 0; slot < PREFETCH - 1; slot++) begin
        slot_data_nxt[slot] = slot_data_r[slot+1];
      end
    end
    if (read_pending_r) begin
      slot_data_nxt[slot_kept] = ram_rdata;
    end
    if (bypass) begin
      slot_data_nxt[slot_kept+SLOT_W'(read_pending_r)] = core_data;
    end
    slot_count_nxt = slot_kept + SLOT_W'(read_pending_r) + SLOT_W'(bypass);
  end

  always_ff @(posedge i_clk) begin
    slot_data_r <= slot_data_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      full_r <= 1'b0;
      ram_count_r <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      read_pending_r <= 1'b0;
      slot_count_r <= '0;
    end else begin
      count_r <= count_nxt;
      full_r <= count_nxt == FULL_COUNT;
      ram_count_r <= ram_count_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      if (ram_write) begin
        wr_ptr_r <= next_ptr(wr_ptr_r);
      end
      if (ram_read) begin
        rd_ptr_r <= next_ptr(rd_ptr_r);
      end
      read_pending_r <= ram_read;
      slot_count_r   <= slot_count_nxt;
    end
  end

  gsk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_wr_en(ram_write),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(core_data),
      .i_rd_en(ram_read),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(ram_rdata)
  );

`ifndef SYNTHESIS
  if (READY_REG) begin : g_ready_check
    ready_only_when_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |-> count_r < FULL_COUNT);

    ready_when_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && count_r < FULL_COUNT |-> o_ready);

    ready_low_after_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_rst_n) |-> !o_ready);
  end else begin : g_gated_check
    ready_only_when_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready == (i_rst_n && count_r < FULL_COUNT));
  end

  valid_when_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid == (count_r != COUNT_W'(in_flight)));

  no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL_COUNT);

  no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  count_is_sum_of_parts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) == int'(ram_count_r) + int'(read_pending_r) + int'(slot_count_r) + int'(in_flight));

  slots_never_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(slot_count_r) <= PREFETCH);

  ram_used_only_behind_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_count_r != '0 |-> int'(slot_count_r) + int'(read_pending_r) >= PREFETCH - 1);

  // a registered push still finds its RAM word free, and no read takes a word in its write cycle
  ram_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |-> int'(ram_count_r) < DEPTH);

  no_read_of_word_being_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_read && ram_write |-> rd_ptr_r != wr_ptr_r);

  head_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule

module gsk_retx_timer
  import gsk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_install_valid,
    input sess_t        i_install_session,
    input logic  [15:0] i_rto_init,
    input logic  [15:0] i_rto_max,
    input logic  [ 3:0] i_retry_limit,

    input logic  i_una_valid,
    input sess_t i_una_session,

    input seq_t [NUM_SESSIONS-1:0] i_snd_una,
    input seq_t [NUM_SESSIONS-1:0] i_tail_end,
    input logic [NUM_SESSIONS-1:0] i_active,
    input logic [NUM_SESSIONS-1:0] i_wnd_blocked,

    output logic  o_expire_valid,
    output sess_t o_expire,
    output logic  o_probe_valid,
    output sess_t o_probe,
    output logic  o_halt_valid,
    output sess_t o_halt,

    output logic o_init_done
);

  // A session is visited once every NUM_SESSIONS cycles, so a timer counts
  // visits to a tick of 1,024 cycles whatever the number of sessions.
  localparam int TICK_CYCLES = 1024;
  localparam int VISITS_PER_TICK = TICK_CYCLES / NUM_SESSIONS;
  localparam int TICK_SHIFT = $clog2(VISITS_PER_TICK);
  localparam int COUNT_W = 16 + TICK_SHIFT;

  if (NUM_SESSIONS > TICK_CYCLES || VISITS_PER_TICK != 2 ** TICK_SHIFT) begin : g_size_check
    $error("gsk_retx_timer: NUM_SESSIONS must be a power of two up to %0d", TICK_CYCLES);
  end

  typedef struct packed {
    logic               running;
    logic               persist;
    logic [COUNT_W-1:0] count;
    logic [15:0]        rto;
    logic [3:0]         retries;
  } timer_t;

  typedef struct packed {
    logic [15:0] rto_init;
    logic [15:0] rto_max;
    logic [3:0]  retry_limit;
  } timer_cfg_t;

  // A timer is loaded at the first visit after its event and expires at the
  // visit that finds a count of one, so one visit is added to keep the
  // expiry at least the full number of ticks after the event.
  function automatic logic [COUNT_W-1:0] visits(input logic [15:0] ticks);
    return (COUNT_W'(ticks) << TICK_SHIFT) + 1'b1;
  endfunction

  logic init_done_r;
  sess_t visit_r;
  logic [NUM_SESSIONS-1:0] una_flag_r;
  logic [NUM_SESSIONS-1:0] install_flag_r;

  // visit, first cycle
  logic step_valid_r;
  sess_t step_session_r;
  logic step_una_r;
  logic step_install_r;
  logic step_active_r;
  logic step_blocked_r;
  seq_t step_snd_una_r;
  seq_t step_tail_end_r;

  // visit, second cycle
  timer_t state;
  timer_cfg_t cfg;
  timer_cfg_t cfg_in;
  timer_t state_nxt;
  logic outstanding;
  logic [16:0] rto_twice;
  logic [15:0] rto_backoff;
  logic due;
  logic expire;
  logic probe;
  logic halt;

  // sweep and event flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= '0;
      init_done_r <= 1'b0;
    end else begin
      visit_r <= visit_r + 1'b1;
      if (step_valid_r && step_session_r == sess_t'(NUM_SESSIONS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      una_flag_r <= '0;
      install_flag_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        if (init_done_r && visit_r == sess_t'(session)) begin
          una_flag_r[session] <= 1'b0;
          install_flag_r[session] <= 1'b0;
        end
        if (i_una_valid && i_una_session == sess_t'(session)) begin
          una_flag_r[session] <= 1'b1;
        end
        if (i_install_valid && i_install_session == sess_t'(session)) begin
          install_flag_r[session] <= 1'b1;
          una_flag_r[session] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
    end else begin
      step_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    step_session_r  <= visit_r;
    step_una_r      <= una_flag_r[visit_r];
    step_install_r  <= install_flag_r[visit_r];
    step_active_r   <= i_active[visit_r];
    step_blocked_r  <= i_wnd_blocked[visit_r];
    step_snd_una_r  <= i_snd_una[visit_r];
    step_tail_end_r <= i_tail_end[visit_r];
  end

  // timer state and settings
  assign cfg_in.rto_init = i_rto_init;
  assign cfg_in.rto_max = i_rto_max;
  assign cfg_in.retry_limit = i_retry_limit;

  gsk_ram_1r1w #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH($bits(timer_cfg_t))
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_install_valid),
      .i_wr_addr(i_install_session),
      .i_wr_data(cfg_in),
      .i_rd_en  (1'b1),
      .i_rd_addr(visit_r),
      .o_rd_data(cfg)
  );

  gsk_ram_1r1w #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH($bits(timer_t))
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_wr_en  (step_valid_r),
      .i_wr_addr(step_session_r),
      .i_wr_data(init_done_r ? state_nxt : '0),
      .i_rd_en  (1'b1),
      .i_rd_addr(visit_r),
      .o_rd_data(state)
  );

  // timer step
  assign outstanding = seq_lt(step_snd_una_r, step_tail_end_r);
  assign rto_twice = {state.rto, 1'b0};
  assign due = state.running && state.count == COUNT_W'(1);

  always_comb begin
    timer_t next;
    logic [15:0] rto;
    logic [3:0] retries;

    next    = state;
    rto     = state.rto;
    retries = state.retries;
    expire  = 1'b0;
    probe   = 1'b0;
    halt    = 1'b0;

    if (step_install_r) begin
      next.running = 1'b0;
      next.persist = 1'b0;
      rto          = cfg.rto_init;
      retries      = '0;
    end
    if (step_una_r) begin
      rto     = cfg.rto_init;
      retries = '0;
    end
    rto_backoff = (rto_twice > {1'b0, cfg.rto_max}) ? cfg.rto_max : rto_twice[15:0];

    if (step_active_r && outstanding) begin
      if (!next.running || next.persist || step_una_r) begin
        next.running = 1'b1;
        next.persist = 1'b0;
        rto          = cfg.rto_init;
        next.count   = visits(cfg.rto_init);
      end else if (due && retries == cfg.retry_limit) begin
        next.running = 1'b0;
        halt         = 1'b1;
      end else if (due) begin
        expire     = 1'b1;
        retries    = retries + 1'b1;
        rto        = rto_backoff;
        next.count = visits(rto_backoff);
      end else begin
        next.count = next.count - 1'b1;
      end
    end else if (step_active_r && step_blocked_r) begin
      if (!next.running || !next.persist) begin
        next.running = 1'b1;
        next.persist = 1'b1;
        next.count   = visits(rto);
      end else if (due) begin
        probe      = 1'b1;
        rto        = rto_backoff;
        next.count = visits(rto_backoff);
      end else begin
        next.count = next.count - 1'b1;
      end
    end else begin
      next.running = 1'b0;
    end

    next.rto     = rto;
    next.retries = retries;
    state_nxt    = next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_expire_valid <= 1'b0;
      o_probe_valid  <= 1'b0;
      o_halt_valid   <= 1'b0;
    end else begin
      o_expire_valid <= step_valid_r && init_done_r && expire;
      o_probe_valid  <= step_valid_r && init_done_r && probe;
      o_halt_valid   <= step_valid_r && init_done_r && halt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_expire <= step_session_r;
    o_probe  <= step_session_r;
    o_halt   <= step_session_r;
  end

  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  visit_follows_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |=> step_session_r == $past(
      step_session_r
  ) + 1'b1);

  one_outcome_per_visit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_expire_valid, o_probe_valid, o_halt_valid}
  ));

  running_timer_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid_r && init_done_r && state_nxt.running && cfg.rto_init != '0
    |-> state_nxt.count != '0);

  retries_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid_r && init_done_r && !step_install_r |-> state.retries <= cfg.retry_limit
    || !state.running);
`endif

endmodule

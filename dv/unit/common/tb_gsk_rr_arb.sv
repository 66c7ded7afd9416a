module tb_gsk_rr_arb;

  localparam int NUM_CASES = 6;
  localparam int CASE_N[NUM_CASES] = '{2, 3, 5, 16, 33, 64};
  localparam int NUM_CYCLES = 30000;
  localparam int WATCHDOG_CYCLES = NUM_CYCLES + 1000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   seed = 1;
  event end_of_test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (NUM_CYCLES) begin
      @(posedge clk);
      if ($urandom_range(2999, 0) == 0) begin
        rst_n <= 1'b0;
        repeat ($urandom_range(2, 1)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    @(posedge clk);
    ->end_of_test;
    #1;
    $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  for (genvar case_index = 0; case_index < NUM_CASES; case_index++) begin : g_case
    localparam int N = CASE_N[case_index];
    localparam int IDX_W = $clog2(N);

    logic [N-1:0] req;
    logic accept;
    logic valid;
    logic [N-1:0] grant;
    logic [IDX_W-1:0] grant_idx;

    int next_first;
    int expected;
    int grants[N];
    int accepts;
    int density;

    gsk_rr_arb #(
        .N(N)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_req(req),
        .i_accept(accept),
        .o_valid(valid),
        .o_grant(grant),
        .o_grant_idx(grant_idx)
    );

    // model: the first requester at or after next_first, wrapping
    function automatic int model_grant(input logic [N-1:0] request, input int first);
      for (int offset = 0; offset < N; offset++) begin
        if (request[(first+offset)%N]) begin
          return (first + offset) % N;
        end
      end
      return -1;
    endfunction

    initial begin
      req = '0;
      accept = 1'b0;
      next_first = 0;
      accepts = 0;
      density = 50;
      foreach (grants[index]) grants[index] = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          next_first = 0;
        end else begin
          expected = model_grant(req, next_first);
          if (valid != (expected >= 0)) begin
            $fatal(1, "N=%0d: o_valid %0b for req %h", N, valid, req);
          end
          if (expected >= 0) begin
            if (grant != N'(1) << expected || int'(grant_idx) != expected) begin
              $fatal(1, "N=%0d: grant %h idx %0d for req %h from %0d, expected %0d", N, grant,
                     grant_idx, req, next_first, expected);
            end
            if (accept) begin
              next_first = (expected + 1) % N;
              grants[expected]++;
              accepts++;
            end
          end else if (grant != '0) begin
            $fatal(1, "N=%0d: grant %h without requests", N, grant);
          end
        end

        // request density changes now and then, from one requester to all
        if ($urandom_range(499, 0) == 0) begin
          density = $urandom_range(100, 0);
        end
        for (int index = 0; index < N; index++) begin
          req[index] <= $urandom_range(99, 0) < density;
        end
        accept <= $urandom_range(99, 0) < 70;
      end
    end

    always @(end_of_test) begin
      if (accepts < NUM_CYCLES / 4) begin
        $fatal(1, "N=%0d: only %0d grants accepted", N, accepts);
      end
      foreach (grants[index]) begin
        if (grants[index] == 0) begin
          $fatal(1, "N=%0d: requester %0d never granted", N, index);
        end
      end
      $display("N=%0d: %0d grants accepted", N, accepts);
    end
  end

  // with every requester on and every grant accepted, grants go in index order
  logic [15:0] full_req;
  logic full_valid;
  logic [15:0] full_grant;
  logic [3:0] full_idx;
  int full_expected;

  gsk_rr_arb #(
      .N(16)
  ) u_full (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req(full_req),
      .i_accept(1'b1),
      .o_valid(full_valid),
      .o_grant(full_grant),
      .o_grant_idx(full_idx)
  );

  assign full_req = '1;

  initial begin
    full_expected = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        full_expected = 0;
      end else begin
        if (!full_valid || int'(full_idx) != full_expected || full_grant != 16'(1) << full_expected)
        begin
          $fatal(1, "rotation: idx %0d, expected %0d", full_idx, full_expected);
        end
        full_expected = (full_expected + 1) % 16;
      end
    end
  end

endmodule

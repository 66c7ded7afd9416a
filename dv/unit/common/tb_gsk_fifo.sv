module tb_gsk_fifo;

  localparam int WIDTH = 16;
  localparam int NUM_CASES = 14;
  localparam int CASE_DEPTH[NUM_CASES] = '{2, 3, 5, 8, 16, 2, 3, 4, 7, 100, 512, 3, 5, 512};
  localparam bit CASE_RAM[NUM_CASES] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  // a registered push reaches the head one cycle later
  localparam bit CASE_IN_REG[NUM_CASES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1};
  localparam int PHASE_CYCLES = 1500;
  localparam int NUM_PHASES = 24;
  localparam int WATCHDOG_CYCLES = PHASE_CYCLES * NUM_PHASES + 1000;

  // traffic shapes, in percent: push chance, pop chance
  localparam int PHASE_PUSH[8] = '{50, 90, 20, 100, 100, 70, 10, 100};
  localparam int PHASE_POP[8] = '{50, 20, 90, 100, 0, 70, 100, 30};

  logic clk;
  logic rst_n;
  int   cycle;
  int   seed = 1;
  int   phase;
  event end_of_test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset, phases and watchdog
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    cycle = 0;
    phase = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (phase = 0; phase < NUM_PHASES; phase++) begin
      repeat (PHASE_CYCLES) begin
        @(posedge clk);
        // a reset in mid-traffic now and then
        if (phase % 5 == 4 && $urandom_range(999, 0) == 0) begin
          rst_n <= 1'b0;
          repeat ($urandom_range(3, 1)) @(posedge clk);
          rst_n <= 1'b1;
        end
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
    localparam int DEPTH = CASE_DEPTH[case_index];
    localparam int COUNT_W = $clog2(DEPTH + 1);

    logic in_valid;
    logic in_ready;
    logic [WIDTH-1:0] in_data;
    logic out_valid;
    logic out_ready;
    logic [WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;

    logic [WIDTH-1:0] model[$];
    int pushes;
    int pops;
    int stream_cycles;
    int stream_pops;
    bit after_reset;
    int last_push;

    if (CASE_RAM[case_index]) begin : g_ram
      gsk_fifo_ram #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .IN_REG(CASE_IN_REG[case_index])
      ) u_dut (
          .i_clk  (clk),
          .i_rst_n(rst_n),
          .i_valid(in_valid),
          .o_ready(in_ready),
          .i_data (in_data),
          .o_valid(out_valid),
          .i_ready(out_ready),
          .o_data (out_data),
          .o_count(count)
      );
    end else begin : g_flop
      gsk_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .i_clk  (clk),
          .i_rst_n(rst_n),
          .i_valid(in_valid),
          .o_ready(in_ready),
          .i_data (in_data),
          .o_valid(out_valid),
          .i_ready(out_ready),
          .o_data (out_data),
          .o_count(count)
      );
    end

    initial begin
      in_valid = 1'b0;
      out_ready = 1'b0;
      in_data = '0;
      pushes = 0;
      pops = 0;
      stream_cycles = 0;
      stream_pops = 0;
      after_reset = 1'b0;
      last_push = 0;
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          if (in_ready) begin
            $fatal(1, "case %0d: ready while in reset", case_index);
          end
          model.delete();
          after_reset = 1'b1;
          last_push   = 0;
          in_valid  <= 1'b1;
          in_data   <= WIDTH'($urandom);
          out_ready <= 1'b0;
        end else begin
          // outputs against the model
          if (int'(count) != model.size()) begin
            $fatal(1, "case %0d: count %0d, model holds %0d", case_index, count, model.size());
          end
          if (out_valid != (model.size() - (CASE_IN_REG[case_index] ? last_push : 0) != 0)) begin
            $fatal(1, "case %0d: o_valid %0b with %0d entries, %0d taken last cycle", case_index,
                   out_valid, model.size(), last_push);
          end
          if (in_ready != (model.size() < DEPTH)) begin
            $fatal(1, "case %0d: o_ready %0b with %0d entries", case_index, in_ready, model.size());
          end
          if (out_valid && out_data !== model[0]) begin
            $fatal(1, "case %0d: head %h, expected %h", case_index, out_data, model[0]);
          end
          if (after_reset && !(in_ready && !out_valid)) begin
            $fatal(1, "case %0d: not empty and ready in the first cycle after reset", case_index);
          end
          after_reset = 1'b0;

          // transfers of this cycle
          if (out_valid && out_ready) begin
            void'(model.pop_front());
            pops++;
          end
          last_push = 0;
          if (in_valid && in_ready) begin
            model.push_back(in_data);
            pushes++;
            last_push = 1;
          end

          // full rate on both sides must move a word every cycle
          if (PHASE_PUSH[phase%8] == 100 && PHASE_POP[phase%8] == 100 && model.size() > 0) begin
            stream_cycles++;
            if (out_valid && out_ready) begin
              stream_pops++;
            end
          end

          // next stimulus
          in_valid  <= $urandom_range(99, 0) < PHASE_PUSH[phase%8];
          in_data   <= WIDTH'($urandom);
          out_ready <= $urandom_range(99, 0) < PHASE_POP[phase%8];
        end
      end
    end

    always @(end_of_test) begin
      if (pushes == 0 || pops == 0) begin
        $fatal(1, "case %0d: no traffic", case_index);
      end
      if (stream_pops < stream_cycles - 8 * NUM_PHASES) begin
        $fatal(1, "case %0d: %0d pops in %0d streaming cycles", case_index, stream_pops,
               stream_cycles);
      end
      $display("case %0d depth %0d %s%s: %0d pushes, %0d pops, %0d of %0d streaming cycles moved",
               case_index, DEPTH, CASE_RAM[case_index] ? "ram" : "flop",
               CASE_IN_REG[case_index] ? " in_reg" : "", pushes, pops, stream_pops, stream_cycles);
    end
  end

endmodule

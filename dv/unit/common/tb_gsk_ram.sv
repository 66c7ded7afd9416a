module tb_gsk_ram;

  localparam int NUM_SP = 10;
  localparam int SP_DEPTH[NUM_SP] = '{256, 2048, 4096, 2048, 64, 64, 2048, 16, 100, 3000};
  localparam int SP_WIDTH[NUM_SP] = '{128, 273, 256, 11, 100, 256, 128, 8, 20, 50};
  localparam bit SP_HOLD[NUM_SP] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
  localparam int NUM_DUAL = 7;
  localparam int DUAL_DEPTH[NUM_DUAL] = '{64, 512, 32, 64, 16, 100, 2048};
  localparam int DUAL_WIDTH[NUM_DUAL] = '{256, 64, 200, 64, 8, 20, 11};
  localparam bit DUAL_HOLD[NUM_DUAL] = '{0, 1, 0, 1, 0, 1, 1};
  localparam int NUM_CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = NUM_CYCLES + 1000;
  localparam int HOT_ADDRESSES = 8;
  localparam int FLOP_MAX_BITS = 4096;

  // read data is held between reads by flop arrays and by macros with HOLD
  function automatic bit holds_read_data(int depth, int width, bit hold);
`ifdef GSK_MACROS
    return hold || depth * width <= FLOP_MAX_BITS;
`else
    return 1'b1;
`endif
  endfunction

  logic clk;
  int   cycle;
  int   seed = 1;
  bit   running;
  event end_of_test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle   = 0;
    running = 1'b1;
    repeat (NUM_CYCLES) @(posedge clk);
    running = 1'b0;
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

  // single port
  for (genvar case_index = 0; case_index < NUM_SP; case_index++) begin : g_sp
    localparam int DEPTH = SP_DEPTH[case_index];
    localparam int WIDTH = SP_WIDTH[case_index];
    localparam bit HOLD = SP_HOLD[case_index];
    localparam bit HELD = holds_read_data(DEPTH, WIDTH, HOLD);
    localparam int ADDR_W = $clog2(DEPTH);

    logic enable;
    logic write;
    logic [ADDR_W-1:0] address;
    logic [WIDTH-1:0] write_data;
    logic [WIDTH-1:0] read_data;

    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;
    int hot[HOT_ADDRESSES];
    int reads_checked;
    int holds_checked;
    bit read_before;

    gsk_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .HOLD (HOLD)
    ) u_dut (
        .i_clk(clk),
        .i_en(enable),
        .i_we(write),
        .i_addr(address),
        .i_wdata(write_data),
        .o_rdata(read_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      logic [31:0] chunk;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (bit_index % 32 == 0) begin
          chunk = $urandom;
        end
        word[bit_index] = chunk[bit_index%32];
      end
      return word;
    endfunction

    function automatic logic [ADDR_W-1:0] pick_address();
      if ($urandom_range(1, 0) == 0) begin
        return ADDR_W'(hot[$urandom_range(HOT_ADDRESSES-1, 0)]);
      end
      return ADDR_W'($urandom_range(DEPTH - 1, 0));
    endfunction

    initial begin
      enable = 1'b0;
      write = 1'b0;
      address = '0;
      write_data = '0;
      expected_known = 1'b0;
      read_before = 1'b0;
      reads_checked = 0;
      holds_checked = 0;
      foreach (written[index]) written[index] = 1'b0;
      foreach (hot[index]) hot[index] = $urandom_range(DEPTH - 1, 0);
      forever begin
        @(posedge clk);
        if (expected_known) begin
          if (read_data !== expected) begin
            $fatal(1, "sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
          end
          if (read_before) begin
            reads_checked++;
          end else begin
            holds_checked++;
          end
        end
        read_before = enable && !write;

        if (enable && !write) begin
          expected = model[address];
          expected_known = written[address];
        end else if (!HELD) begin
          expected_known = 1'b0;
        end
        if (enable && write) begin
          model[address]   = write_data;
          written[address] = 1'b1;
        end

        enable <= running && $urandom_range(99, 0) < 70;
        write <= $urandom_range(99, 0) < 50;
        address <= pick_address();
        write_data <= random_word();
      end
    end

    always @(end_of_test) begin
      if (reads_checked < NUM_CYCLES / 20 || (HELD && holds_checked < NUM_CYCLES / 20)) begin
        $fatal(1, "sp %0dx%0d: only %0d reads and %0d holds checked", DEPTH, WIDTH, reads_checked,
               holds_checked);
      end
      $display("sp %0dx%0d hold %0d: %0d reads, %0d holds checked", DEPTH, WIDTH, HOLD,
               reads_checked, holds_checked);
    end
  end

  // one read port, one write port
  for (genvar case_index = 0; case_index < NUM_DUAL; case_index++) begin : g_dual
    localparam int DEPTH = DUAL_DEPTH[case_index];
    localparam int WIDTH = DUAL_WIDTH[case_index];
    localparam bit HOLD = DUAL_HOLD[case_index];
    localparam bit HELD = holds_read_data(DEPTH, WIDTH, HOLD);
    localparam int ADDR_W = $clog2(DEPTH);

    logic write_enable;
    logic [ADDR_W-1:0] write_address;
    logic [WIDTH-1:0] write_data;
    logic read_enable;
    logic [ADDR_W-1:0] read_address;
    logic [WIDTH-1:0] read_data;

    logic [WIDTH-1:0] model[DEPTH];
    bit written[DEPTH];
    logic [WIDTH-1:0] expected;
    bit expected_known;
    int hot[HOT_ADDRESSES];
    int reads_checked;
    int holds_checked;
    int collisions_checked;
    bit read_before;

    gsk_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .HOLD (HOLD)
    ) u_dut (
        .i_clk(clk),
        .i_wr_en(write_enable),
        .i_wr_addr(write_address),
        .i_wr_data(write_data),
        .i_rd_en(read_enable),
        .i_rd_addr(read_address),
        .o_rd_data(read_data)
    );

    function automatic logic [WIDTH-1:0] random_word();
      logic [WIDTH-1:0] word;
      logic [31:0] chunk;
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (bit_index % 32 == 0) begin
          chunk = $urandom;
        end
        word[bit_index] = chunk[bit_index%32];
      end
      return word;
    endfunction

    function automatic logic [ADDR_W-1:0] pick_address();
      if ($urandom_range(1, 0) == 0) begin
        return ADDR_W'(hot[$urandom_range(HOT_ADDRESSES-1, 0)]);
      end
      return ADDR_W'($urandom_range(DEPTH - 1, 0));
    endfunction

    initial begin
      write_enable = 1'b0;
      read_enable = 1'b0;
      write_address = '0;
      read_address = '0;
      write_data = '0;
      expected_known = 1'b0;
      reads_checked = 0;
      holds_checked = 0;
      collisions_checked = 0;
      read_before = 1'b0;
      foreach (written[index]) written[index] = 1'b0;
      foreach (hot[index]) hot[index] = $urandom_range(DEPTH - 1, 0);
      forever begin
        @(posedge clk);
        if (expected_known && read_data !== expected) begin
          $fatal(1, "1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data, expected);
        end
        if (expected_known && !read_before) begin
          holds_checked++;
        end
        read_before = read_enable;

        // a read of the row written in the same cycle sees the old row
        if (read_enable) begin
          expected = model[read_address];
          expected_known = written[read_address];
          if (expected_known) begin
            reads_checked++;
            if (write_enable && write_address == read_address) begin
              collisions_checked++;
            end
          end
        end else if (!HELD) begin
          expected_known = 1'b0;
        end
        if (write_enable) begin
          model[write_address]   = write_data;
          written[write_address] = 1'b1;
        end

        write_enable <= running && $urandom_range(99, 0) < 60;
        write_address <= pick_address();
        write_data <= random_word();
        read_enable <= running && $urandom_range(99, 0) < 60;
        read_address <= pick_address();
        if ($urandom_range(99, 0) < 20) begin
          read_address  <= ADDR_W'(hot[0]);
          write_address <= ADDR_W'(hot[0]);
        end
      end
    end

    always @(end_of_test) begin
      if (reads_checked < NUM_CYCLES / 20 || collisions_checked < 10 ||
          (HELD && holds_checked < NUM_CYCLES / 20)) begin
        $fatal(1, "1r1w %0dx%0d: only %0d reads, %0d holds and %0d collisions checked", DEPTH,
               WIDTH, reads_checked, holds_checked, collisions_checked);
      end
      $display("1r1w %0dx%0d hold %0d: %0d reads, %0d holds, %0d same-row collisions checked",
               DEPTH, WIDTH, HOLD, reads_checked, holds_checked, collisions_checked);
    end
  end

endmodule

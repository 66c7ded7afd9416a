module gsk_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64,
    // hold matters only where the array maps to macros
    // verilator lint_off UNUSEDPARAM
    parameter bit HOLD  = 1'b0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

`ifdef GSK_MACROS
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;

  // register file shapes, outline area in um2 from the platform LEF
  localparam int NUM_SHAPES = 3;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{64, 128, 32};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{64, 64, 46};
  localparam int SHAPE_AREA[NUM_SHAPES] = '{234, 281, 102};

  // Each macro is charged 400 um2 beyond its outline for halo, straps and
  // pin access, so narrow arrays do not split into many small macros.
  localparam int MACRO_OVERHEAD = 400;
  localparam int MAX_MACROS = 64;

  // least area over every tiling, -1 when none fits
  function automatic int pick_shape();
    int best;
    int best_cost;
    int tiles;
    int cost;
    best = -1;
    best_cost = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      tiles = ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
          ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
      cost = tiles * (SHAPE_AREA[shape] + MACRO_OVERHEAD);
      if (tiles <= MAX_MACROS && (best < 0 || cost < best_cost)) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (DEPTH < 2) begin : g_bad_depth
    $error("gsk_ram_1r1w: DEPTH must be at least 2");
  end

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
      end
    end
  end

`ifdef GSK_MACROS
  if (USE_MACROS) begin : g_macros
    localparam int SHAPE = pick_shape();

    if (SHAPE < 0) begin : g_unsupported
      $error("gsk_ram_1r1w: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end else begin : g_tiles
      localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
      localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
      localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int PAD_WIDTH = WIDTH_TILES * MACRO_WIDTH;
      localparam int BANK_W = DEPTH_TILES > 1 ? $clog2(DEPTH_TILES) : 1;

      logic [MACRO_ADDR_W-1:0] write_addr;
      logic [MACRO_ADDR_W-1:0] read_addr;
      logic [BANK_W-1:0] write_bank;
      logic [BANK_W-1:0] read_bank;
      logic [BANK_W-1:0] read_bank_r;
      logic [PAD_WIDTH-1:0] wdata_pad;
      // verilator lint_off UNUSEDSIGNAL
      // the columns above WIDTH in the last macro of a row are tied off
      logic [DEPTH_TILES-1:0][PAD_WIDTH-1:0] rdata_row;
      // verilator lint_on UNUSEDSIGNAL

      assign write_addr = MACRO_ADDR_W'(i_wr_addr);
      assign read_addr  = MACRO_ADDR_W'(i_rd_addr);

      if (DEPTH_TILES > 1) begin : g_bank
        assign write_bank = i_wr_addr[ADDR_W-1-:BANK_W];
        assign read_bank  = i_rd_addr[ADDR_W-1-:BANK_W];
      end else begin : g_one_bank
        assign write_bank = '0;
        assign read_bank  = '0;
      end
      assign wdata_pad = PAD_WIDTH'(i_wr_data);

      logic [WIDTH-1:0] macro_rdata;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          read_bank_r <= read_bank;
        end
      end

      assign macro_rdata = rdata_row[read_bank_r][WIDTH-1:0];

      // The macros drive rdata_out only in the cycle after a read, so the
      // read data is caught in a register when a unit needs it held.
      if (HOLD) begin : g_hold
        logic read_r;
        logic [WIDTH-1:0] held_r;

        always_ff @(posedge i_clk) begin
          read_r <= i_rd_en;
          if (read_r) begin
            held_r <= macro_rdata;
          end
        end

        assign o_rd_data = read_r ? macro_rdata : held_r;
      end else begin : g_no_hold
        assign o_rd_data = macro_rdata;
      end

      for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
        logic write_select;
        logic read_select;

        assign write_select = i_wr_en && (DEPTH_TILES == 1 || write_bank == BANK_W'(unsigned'(row)));
        assign read_select = i_rd_en && (DEPTH_TILES == 1 || read_bank == BANK_W'(unsigned'(row)));

        for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] wdata;
          logic [MACRO_WIDTH-1:0] rdata;

          assign wdata = wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

          case (SHAPE)
            0: begin : g_macro
              fakeregfile_64x64 u_macro (
                  .rclk(i_clk),
                  .wclk(i_clk),
                  .ren_in(read_select),
                  .wen_in(write_select),
                  .raddr_in(read_addr),
                  .waddr_in(write_addr),
                  .wdata_in(wdata),
                  .wmask_in('1),
                  .rdata_out(rdata)
              );
            end
            1: begin : g_macro
              fakeregfile_128x64 u_macro (
                  .rclk(i_clk),
                  .wclk(i_clk),
                  .ren_in(read_select),
                  .wen_in(write_select),
                  .raddr_in(read_addr),
                  .waddr_in(write_addr),
                  .wdata_in(wdata),
                  .wmask_in('1),
                  .rdata_out(rdata)
              );
            end
            default:
            begin : g_macro
              fakeregfile_32x46 u_macro (
                  .rclk(i_clk),
                  .wclk(i_clk),
                  .ren_in(read_select),
                  .wen_in(write_select),
                  .raddr_in(read_addr),
                  .waddr_in(write_addr),
                  .wdata_in(wdata),
                  .wmask_in('1),
                  .rdata_out(rdata)
              );
            end
          endcase
        end
      end
    end
  end
`endif

endmodule

module gsk_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 128,
    // hold matters only where the array maps to macros
    // verilator lint_off UNUSEDPARAM
    parameter bit HOLD  = 1'b0
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef GSK_MACROS
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > FLOP_MAX_BITS;

  // macro shapes, outline area in um2 from the platform LEF
  localparam int NUM_SHAPES = 9;
  localparam int SHAPE_DEPTH[NUM_SHAPES] = '{2048, 256, 64, 128, 256, 256, 256, 256, 512};
  localparam int SHAPE_WIDTH[NUM_SHAPES] = '{39, 256, 256, 64, 32, 34, 128, 64, 8};
  localparam int SHAPE_AREA[NUM_SHAPES] = '{3387, 2793, 1556, 361, 351, 375, 1404, 702, 176};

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
    $error("gsk_ram_sp: DEPTH must be at least 2");
  end

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end
  end

`ifdef GSK_MACROS
  if (USE_MACROS) begin : g_macros
    localparam int SHAPE = pick_shape();

    if (SHAPE < 0) begin : g_unsupported
      $error("gsk_ram_sp: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end else begin : g_tiles
      localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
      localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
      localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam int DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam int WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam int PAD_WIDTH = WIDTH_TILES * MACRO_WIDTH;
      localparam int BANK_W = DEPTH_TILES > 1 ? $clog2(DEPTH_TILES) : 1;

      logic [MACRO_ADDR_W-1:0] macro_addr;
      logic [BANK_W-1:0] bank;
      logic [BANK_W-1:0] read_bank_r;
      logic [PAD_WIDTH-1:0] wdata_pad;
      // verilator lint_off UNUSEDSIGNAL
      // the columns above WIDTH in the last macro of a row are tied off
      logic [DEPTH_TILES-1:0][PAD_WIDTH-1:0] rdata_row;
      // verilator lint_on UNUSEDSIGNAL

      assign macro_addr = MACRO_ADDR_W'(i_addr);

      if (DEPTH_TILES > 1) begin : g_bank
        assign bank = i_addr[ADDR_W-1-:BANK_W];
      end else begin : g_one_bank
        assign bank = '0;
      end
      assign wdata_pad = PAD_WIDTH'(i_wdata);

      logic [WIDTH-1:0] macro_rdata;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_bank_r <= bank;
        end
      end

      assign macro_rdata = rdata_row[read_bank_r][WIDTH-1:0];

      // The macros drive rd_out only in the cycle after a read, so the read
      // data is caught in a register when a unit needs it held.
      if (HOLD) begin : g_hold
        logic read_r;
        logic [WIDTH-1:0] held_r;

        always_ff @(posedge i_clk) begin
          read_r <= i_en && !i_we;
          if (read_r) begin
            held_r <= macro_rdata;
          end
        end

        assign o_rdata = read_r ? macro_rdata : held_r;
      end else begin : g_no_hold
        assign o_rdata = macro_rdata;
      end

      for (genvar row = 0; row < DEPTH_TILES; row++) begin : g_row
        logic select;

        assign select = i_en && (DEPTH_TILES == 1 || bank == BANK_W'(unsigned'(row)));

        for (genvar column = 0; column < WIDTH_TILES; column++) begin : g_column
          logic [MACRO_WIDTH-1:0] wdata;
          logic [MACRO_WIDTH-1:0] rdata;

          assign wdata = wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH];
          assign rdata_row[row][column*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

          case (SHAPE)
            0: begin : g_macro
              fakeram7_2048x39 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            1: begin : g_macro
              fakeram7_256x256 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            2: begin : g_macro
              fakeram7_64x256 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            3: begin : g_macro
              fakeram7_128x64 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            4: begin : g_macro
              fakeram7_256x32 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            5: begin : g_macro
              fakeram7_256x34 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            6: begin : g_macro
              fakeram_256x128 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            7: begin : g_macro
              fakeram_256x64 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
            default:
            begin : g_macro
              fakeram_512x8 u_macro (
                  .clk(i_clk),
                  .ce_in(select),
                  .we_in(i_we),
                  .addr_in(macro_addr),
                  .wd_in(wdata),
                  .rd_out(rdata)
              );
            end
          endcase
        end
      end
    end
  end
`endif

endmodule

module gsk_dedup_bloom
  import gsk_pkg::*;
  import gsk_dedup_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // lookup, read in the compare cycle, result in the next
    input  logic          i_lkp_valid,
    input  bloom_hashes_t i_lkp_hash,
    input  trig_id_t      i_lkp_id,
    input  set_t          i_cur_set,
    input  set_t          i_prev_set,
    output logic          o_lkp_hit,

    // insert into the set sampled at commit
    input  logic       i_ins_valid,
    output logic       o_ins_ready,
    input  bloom_ins_t i_ins,
    output logic       o_landed,
    output entry_t     o_landed_entry,

    // background clear of the standby set
    input  logic i_clear_start,
    input  set_t i_clear_set,
    output logic o_clear_done,
    output logic o_sweep_done
);

  typedef enum logic [1:0] {
    INS_IDLE  = 2'd0,
    INS_READ  = 2'd1,
    INS_MERGE = 2'd2,
    INS_WRITE = 2'd3
  } ins_state_e;

  typedef logic [BLOOM_ROW_BITS-1:0] row_t;

  logic          [ BLOOM_SETS-1:0][BLOOM_PARTS-1:0]            ram_en;
  logic          [ BLOOM_SETS-1:0][BLOOM_PARTS-1:0]            ram_we;
  logic          [ BLOOM_SETS-1:0][BLOOM_PARTS-1:0][ROW_W-1:0] ram_addr;
  row_t          [ BLOOM_SETS-1:0][BLOOM_PARTS-1:0]            ram_wdata;
  row_t          [ BLOOM_SETS-1:0][BLOOM_PARTS-1:0]            ram_rdata;

  logic          [ BLOOM_SETS-1:0]                             lkp_use;

  ins_state_e                                                  ins_state_r;
  bloom_ins_t                                                  ins_r;
  bloom_hashes_t                                               ins_hash_r;
  row_t          [BLOOM_PARTS-1:0]                             ins_merged;
  row_t          [BLOOM_PARTS-1:0]                             ins_hold_r;
  logic                                                        ins_blocked;
  row_t          [BLOOM_PARTS-1:0]                             ins_rows;
  row_t          [BLOOM_PARTS-1:0]                             cur_rows;
  row_t          [BLOOM_PARTS-1:0]                             prev_rows;
  logic                                                        ins_rd;
  logic                                                        ins_wr;
  logic                                                        ins_window;

  logic                                                        clear_busy_r;
  logic                                                        sweep_r;
  logic                                                        sweep_done_r;
  set_t                                                        clear_set_r;
  logic          [      ROW_W-1:0]                             clear_row_r;

  logic                                                        res_valid_r;
  set_t                                                        res_cur_r;
  set_t                                                        res_prev_r;
  logic          [BLOOM_PARTS-1:0][      BIT_W-1:0]            res_bit_r;
  logic          [BLOOM_PARTS-1:0]                             res_byp_cur_r;
  logic          [BLOOM_PARTS-1:0]                             res_byp_prev_r;
  logic          [BLOOM_PARTS-1:0]                             cur_bits;
  logic          [BLOOM_PARTS-1:0]                             prev_bits;

  // arrays
  for (genvar set = 0; set < BLOOM_SETS; set++) begin : g_set
    for (genvar part = 0; part < BLOOM_PARTS; part++) begin : g_part
      gsk_ram_sp #(
          .DEPTH(BLOOM_ROWS),
          .WIDTH(BLOOM_ROW_BITS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en[set][part]),
          .i_we   (ram_we[set][part]),
          .i_addr (ram_addr[set][part]),
          .i_wdata(ram_wdata[set][part]),
          .o_rdata(ram_rdata[set][part])
      );
    end
  end

  // port use, lookups first
  always_comb begin
    for (int set = 0; set < BLOOM_SETS; set++) begin
      lkp_use[set] = i_lkp_valid && (set_t'(set) == i_cur_set || set_t'(set) == i_prev_set);
    end
  end

  // Sets are picked by compare rather than by index, because set_t can also
  // name a fourth set that does not exist.
  always_comb begin
    ins_blocked = 1'b0;
    ins_rows = '0;
    cur_rows = '0;
    prev_rows = '0;
    for (int set = 0; set < BLOOM_SETS; set++) begin
      if (set_t'(set) == ins_r.set) begin
        ins_blocked = lkp_use[set];
        ins_rows = ram_rdata[set];
      end
      if (set_t'(set) == res_cur_r) begin
        cur_rows = ram_rdata[set];
      end
      if (set_t'(set) == res_prev_r) begin
        prev_rows = ram_rdata[set];
      end
    end
  end

  assign ins_rd = ins_state_r == INS_READ && !ins_blocked;
  assign ins_wr = (ins_state_r == INS_MERGE || ins_state_r == INS_WRITE) && !ins_blocked;
  assign ins_window = ins_state_r == INS_MERGE || ins_state_r == INS_WRITE;

  always_comb begin
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      ins_merged[part] = ins_rows[part];
      ins_merged[part][hash_bit(ins_hash_r[part])] = 1'b1;
    end
  end

  always_comb begin
    ram_en = '0;
    ram_we = '0;
    ram_addr = '0;
    ram_wdata = '0;
    for (int set = 0; set < BLOOM_SETS; set++) begin
      for (int part = 0; part < BLOOM_PARTS; part++) begin
        if (lkp_use[set]) begin
          ram_en[set][part]   = 1'b1;
          ram_addr[set][part] = hash_row(i_lkp_hash[part]);
        end else if (set_t'(set) == ins_r.set && (ins_rd || ins_wr)) begin
          ram_en[set][part] = 1'b1;
          ram_we[set][part] = ins_wr;
          ram_addr[set][part] = hash_row(ins_hash_r[part]);
          ram_wdata[set][part] = ins_state_r == INS_MERGE ? ins_merged[part] : ins_hold_r[part];
        end else if (clear_busy_r && (sweep_r || set_t'(set) == clear_set_r)) begin
          ram_en[set][part]   = 1'b1;
          ram_we[set][part]   = 1'b1;
          ram_addr[set][part] = clear_row_r;
        end
      end
    end
  end

  // insert read-modify-write
  assign o_ins_ready = ins_state_r == INS_IDLE && sweep_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ins_state_r <= INS_IDLE;
    end else begin
      case (ins_state_r)
        INS_IDLE: begin
          if (i_ins_valid && o_ins_ready) begin
            ins_state_r <= INS_READ;
          end
        end
        INS_READ: begin
          if (ins_rd) begin
            ins_state_r <= INS_MERGE;
          end
        end
        INS_MERGE: begin
          ins_state_r <= ins_wr ? INS_IDLE : INS_WRITE;
        end
        default: begin
          if (ins_wr) begin
            ins_state_r <= INS_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ins_valid && o_ins_ready) begin
      ins_r <= i_ins;
      ins_hash_r <= bloom_hashes(i_ins.id);
    end
    if (ins_state_r == INS_MERGE) begin
      ins_hold_r <= ins_merged;
    end
  end

  assign o_landed = ins_wr;
  assign o_landed_entry = ins_r.entry;

  // background clear and the sweep after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      sweep_r <= 1'b1;
      sweep_done_r <= 1'b0;
      clear_set_r <= '0;
      clear_row_r <= '0;
    end else if (clear_busy_r) begin
      clear_row_r <= clear_row_r + 1'b1;
      if (&clear_row_r) begin
        clear_busy_r <= 1'b0;
        sweep_r <= 1'b0;
        sweep_done_r <= 1'b1;
      end
    end else if (i_clear_start) begin
      clear_busy_r <= 1'b1;
      clear_set_r  <= i_clear_set;
      clear_row_r  <= '0;
    end
  end

  assign o_clear_done = clear_busy_r && !sweep_r && (&clear_row_r);
  assign o_sweep_done = sweep_done_r;

  // Lookups that read a row while an insert holds it between its read and
  // its write see the insert's bit through this bypass.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= i_lkp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    res_cur_r  <= i_cur_set;
    res_prev_r <= i_prev_set;
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      res_bit_r[part] <= hash_bit(i_lkp_hash[part]);
      res_byp_cur_r[part] <= ins_window && ins_r.set == i_cur_set &&
          i_lkp_hash[part] == ins_hash_r[part];
      res_byp_prev_r[part] <= ins_window && ins_r.set == i_prev_set &&
          i_lkp_hash[part] == ins_hash_r[part];
    end
  end

  // result
  always_comb begin
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      cur_bits[part]  = cur_rows[part][res_bit_r[part]] || res_byp_cur_r[part];
      prev_bits[part] = prev_rows[part][res_bit_r[part]] || res_byp_prev_r[part];
    end
  end

  assign o_lkp_hit = res_valid_r && ((&cur_bits) || (&prev_bits));

`ifndef SYNTHESIS
  logic lkp_in_window_r;
  logic lkp_same_id_r;

  always_ff @(posedge i_clk) begin
    lkp_in_window_r <= i_lkp_valid && ins_window &&
        (ins_r.set == i_cur_set || ins_r.set == i_prev_set);
    lkp_same_id_r <= i_lkp_id == ins_r.id;
  end

  lookup_sets_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_valid |-> i_cur_set != i_prev_set);

  no_lookup_before_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkp_valid |-> sweep_done_r);

  insert_never_with_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ins_rd || ins_wr) |-> !ins_blocked);

  clear_never_on_live_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_busy_r && !sweep_r |-> !lkp_use[clear_set_r] &&
        !((ins_rd || ins_wr) && ins_r.set == clear_set_r));

  clear_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_start |-> !clear_busy_r);

  // an insert caught in its read-modify-write window is seen by a lookup of its own id
  rmw_window_visible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    res_valid_r && lkp_in_window_r && lkp_same_id_r |-> o_lkp_hit);

  insert_completes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ins_state_r == INS_READ |-> ##[1:8] o_landed);
`endif

endmodule

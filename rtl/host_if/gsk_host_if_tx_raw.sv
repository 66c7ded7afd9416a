module gsk_host_if_tx_raw
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                          i_wr_en,
    input  logic     [HTX_RAW_ADDR_W-1:0] i_wr_addr,
    input  logic     [              31:0] i_wr_data,
    input  logic                          i_stage,
    input  seg_len_t                      i_len,
    output logic                          o_empty,

    output logic     o_raw_tx_valid,
    output seg_len_t o_raw_tx_len,
    input  logic     i_grant_valid,
    input  grant_t   i_grant,
    output logic     o_raw_pay_valid,
    input  logic     i_raw_pay_ready,
    output beat_t    o_raw_pay
);

  localparam int PREFETCH = 3;
  localparam int COUNT_W = $clog2(PREFETCH + 1);

  typedef enum logic [1:0] {
    RAW_EMPTY,
    RAW_OFFER,
    RAW_STREAM
  } raw_state_e;

  raw_state_e                    state_r;
  seg_len_t                      len_r;
  logic       [HTX_RAW_ADDR_W:0] words;
  logic       [HTX_RAW_ADDR_W:0] read_r;
  logic       [HTX_RAW_ADDR_W:0] sent_r;
  logic                          pending_r;
  logic                          ram_read;
  logic       [            31:0] ram_data;
  beat_t                         fetch_beat;
  logic                          fifo_room;
  logic                          fifo_valid;
  logic                          fifo_pop;
  logic       [     COUNT_W-1:0] fifo_count;
  logic                          granted;
  logic                          last_out;

  assign words = (HTX_RAW_ADDR_W + 1)'((len_r + SEG_LEN_W'(3)) >> 2);
  assign granted = i_grant_valid && i_grant.class_id == CLS_RAW;

  // prefetch starts at staging, so the first beats wait in the fifo for the grant
  assign ram_read = state_r != RAW_EMPTY && read_r < words &&
      (int'(fifo_count) + int'(pending_r)) < PREFETCH;

  gsk_ram_1r1w #(
      .DEPTH(HTX_RAW_WORDS),
      .WIDTH(32)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_wr_data(i_wr_data),
      .i_rd_en  (ram_read),
      .i_rd_addr(HTX_RAW_ADDR_W'(read_r)),
      .o_rd_data(ram_data)
  );

  // read_r has already moved past the word in flight
  assign fetch_beat.data = ram_data;
  assign fetch_beat.last = read_r == words;
  assign fetch_beat.keep = (read_r == words) ? last_keep(len_r[1:0]) : 4'hf;

  // the head of the prefetch queue is a register, so o_raw_pay leaves from flops
  gsk_host_if_queue #(
      .WIDTH($bits(beat_t)),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pending_r),
      .o_ready(fifo_room),
      .i_data (fetch_beat),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (o_raw_pay),
      .o_count(fifo_count)
  );

  assign o_raw_pay_valid = state_r == RAW_STREAM && fifo_valid;
  assign fifo_pop = o_raw_pay_valid && i_raw_pay_ready;
  assign last_out = fifo_pop && o_raw_pay.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= RAW_EMPTY;
      read_r    <= '0;
      sent_r    <= '0;
      pending_r <= 1'b0;
    end else begin
      pending_r <= ram_read;
      if (ram_read) begin
        read_r <= read_r + 1'b1;
      end
      if (fifo_pop) begin
        sent_r <= sent_r + 1'b1;
      end
      case (state_r)
        RAW_EMPTY: begin
          if (i_stage) begin
            state_r <= RAW_OFFER;
            read_r  <= '0;
            sent_r  <= '0;
          end
        end
        RAW_OFFER: begin
          if (granted) begin
            state_r <= RAW_STREAM;
          end
        end
        default: begin
          if (last_out) begin
            state_r <= RAW_EMPTY;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stage) begin
      len_r <= i_len;
    end
  end

  assign o_empty = state_r == RAW_EMPTY;
  assign o_raw_tx_valid = state_r == RAW_OFFER;
  assign o_raw_tx_len = len_r;

`ifndef SYNTHESIS
  offer_held_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_raw_tx_valid && !granted |=> o_raw_tx_valid && $stable(
      o_raw_tx_len
  ));

  stage_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stage |-> o_empty);

  write_only_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> o_empty);

  beat_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_raw_pay_valid && !i_raw_pay_ready |=> o_raw_pay_valid && $stable(
      o_raw_pay
  ));

  fetched_word_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> fifo_room);

  prefetch_never_overflows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(fifo_count) + int'(pending_r) <= PREFETCH);

  every_word_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != RAW_EMPTY |-> sent_r <= read_r && read_r <= words);
`endif

endmodule

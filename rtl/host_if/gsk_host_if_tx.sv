module gsk_host_if_tx
  import gsk_pkg::*;
  import gsk_host_if_pkg::*;
  import gsk_crc_pkg::lanes_to_network;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_init_done,

    input  logic        i_htx_tvalid,
    output logic        o_htx_tready,
    input  logic [31:0] i_htx_tdata,
    input  logic [ 3:0] i_htx_tkeep,
    input  logic        i_htx_tlast,

    input logic [NUM_SESSIONS-1:0]       i_sess_active,
    input logic [NUM_SESSIONS-1:0]       i_sess_port,
    input logic [NUM_SESSIONS-1:0][15:0] i_sess_mss,

    output logic                                        o_hseg_valid,
    input  logic                                        i_hseg_ready,
    output hseg_t                                       o_hseg,
    input  logic                                        i_hseg_free_valid,
    input  hseg_free_t                                  i_hseg_free,
    input  logic       [NUM_PORTS-1:0]                  i_hseg_rd_valid,
    input  logic       [NUM_PORTS-1:0][HSEG_SLOT_W-1:0] i_hseg_rd_slot,
    input  logic       [NUM_PORTS-1:0][HSEG_WORD_W-1:0] i_hseg_rd_addr,
    output logic       [NUM_PORTS-1:0][           31:0] o_hseg_rd_data,

    output logic     [NUM_PORTS-1:0] o_raw_tx_valid,
    output seg_len_t [NUM_PORTS-1:0] o_raw_tx_len,
    input  logic     [NUM_PORTS-1:0] i_grant_valid,
    input  grant_t   [NUM_PORTS-1:0] i_grant,
    output logic     [NUM_PORTS-1:0] o_raw_pay_valid,
    input  logic     [NUM_PORTS-1:0] i_raw_pay_ready,
    output beat_t    [NUM_PORTS-1:0] o_raw_pay,

    output logic o_rec_ok,
    output logic o_bad_type,
    output logic o_bad_length,
    output logic o_bad_keep,
    output logic o_bad_session
);

  localparam int BYTE_W = 17;

  typedef enum logic [2:0] {
    TX_HDR,
    TX_DECIDE,
    TX_BODY,
    TX_SUM,
    TX_FOLD,
    TX_COMMIT
  } tx_state_e;

  tx_state_e                                                   state_r;
  rec_type_e                                                   type_r;
  logic      [                            7:0]                 source_r;
  logic      [                           15:0]                 length_r;
  logic                                                        ended_r;
  logic                                                        keep_bad_r;
  logic                                                        store_r;
  logic                                                        is_raw_r;
  logic                                                        port_r;
  logic      [                HSEG_SLOT_W-1:0]                 slot_r;
  logic      [                     BYTE_W-1:0]                 bytes_r;
  logic      [                 REC_WORD_W-1:0]                 index_r;
  logic      [                  SUM_ACC_W-1:0]                 acc_high_r;
  logic      [                  SUM_ACC_W-1:0]                 acc_low_r;
  logic      [                    SUM_ACC_W:0]                 sum_r;
  logic      [                           16:0]                 fold_r;
  logic      [                  NUM_PORTS-1:0][HSEG_SLOTS-1:0] slot_free_r;
  logic                                                        bad_type_r;
  logic                                                        bad_length_r;

  // header decode
  logic                                                        beat;
  logic                                                        type_raw;
  logic                                                        type_pay;
  sess_t                                                       session;
  logic                                                        session_ok;
  logic                                                        dest_port;
  logic      [                           15:0]                 max_len;
  logic      [                           15:0]                 min_len;
  logic                                                        bad_type;
  logic                                                        bad_length;
  logic                                                        store;
  logic                                                        room;
  logic      [                HSEG_SLOT_W-1:0]                 free_slot;

  // body
  logic      [                            2:0]                 beat_bytes;
  logic                                                        beat_keep_bad;
  logic      [                           31:0]                 masked;
  logic      [                           31:0]                 network;
  logic      [                 REC_WORD_W-1:0]                 expect_words;
  logic                                                        write;

  // commit
  logic                                                        final_length_bad;
  logic                                                        final_session_bad;
  logic                                                        commit_ok;
  logic                                                        stage_raw;
  logic                                                        staged_push;
  hseg_t                                                       staged_in;
  logic      [                  NUM_PORTS-1:0]                 raw_empty;
  logic                                                        staged_room;
  logic      [$clog2(HSEG_STAGED_DEPTH+1)-1:0]                 staged_count;
  logic      [                           15:0]                 psum;

  assign beat = i_htx_tvalid && o_htx_tready;
  assign o_htx_tready = i_init_done && (state_r == TX_HDR || state_r == TX_BODY);

  assign type_raw = type_r == REC_RAW_PORT && source_r < 8'(NUM_PORTS);
  assign type_pay = type_r == REC_PAYLOAD;
  assign session = sess_t'(source_r);
  assign session_ok = type_pay && source_r < 8'(NUM_SESSIONS) && i_sess_active[session];
  assign dest_port = type_raw ? source_r[0] : i_sess_port[session];
  assign min_len = type_raw ? 16'(HTX_RAW_MIN) : 16'd1;
  assign max_len = type_raw ? 16'(HTX_RAW_MAX) : (session_ok ? i_sess_mss[session] : 16'(MSS_MAX));
  assign bad_type = !type_raw && !type_pay;
  assign bad_length = length_r < min_len || length_r > max_len;
  assign store = !ended_r && !bad_type && !bad_length && (type_raw || session_ok);

  always_comb begin
    free_slot = '0;
    for (int s = HSEG_SLOTS - 1; s >= 0; s--) begin
      if (slot_free_r[dest_port][s]) begin
        free_slot = HSEG_SLOT_W'(unsigned'(s));
      end
    end
  end

  assign room = type_raw ? raw_empty[dest_port] : |slot_free_r[dest_port];

  // body checks
  always_comb begin
    case (i_htx_tkeep)
      4'h1: beat_bytes = 3'd1;
      4'h3: beat_bytes = 3'd2;
      4'h7: beat_bytes = 3'd3;
      default: beat_bytes = 3'd4;
    endcase
  end

  assign beat_keep_bad = i_htx_tlast ? !(i_htx_tkeep inside {4'h1, 4'h3, 4'h7, 4'hf}) :
      i_htx_tkeep != 4'hf;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      masked[8*lane+:8] = i_htx_tkeep[lane] ? i_htx_tdata[8*lane+:8] : 8'd0;
    end
  end

  assign network = lanes_to_network(masked);
  assign expect_words = body_words(length_r);
  assign write = state_r == TX_BODY && beat && store_r && index_r < expect_words;

  // commit checks
  assign final_length_bad = bad_length_r || bytes_r != BYTE_W'(length_r);
  assign final_session_bad = !is_raw_r && !session_ok;
  assign commit_ok = state_r == TX_COMMIT && store_r && !final_length_bad && !keep_bad_r &&
      !final_session_bad;
  assign stage_raw = commit_ok && is_raw_r;
  assign staged_push = commit_ok && !is_raw_r;
  assign psum = fold_r[15:0] + 16'(fold_r[16]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= TX_HDR;
      ended_r      <= 1'b0;
      keep_bad_r   <= 1'b0;
      store_r      <= 1'b0;
      is_raw_r     <= 1'b0;
      bad_type_r   <= 1'b0;
      bad_length_r <= 1'b0;
      bytes_r      <= '0;
      index_r      <= '0;
      acc_high_r   <= '0;
      acc_low_r    <= '0;
    end else begin
      case (state_r)
        TX_HDR: begin
          if (beat) begin
            state_r    <= TX_DECIDE;
            ended_r    <= i_htx_tlast;
            keep_bad_r <= i_htx_tkeep != 4'hf;
            bytes_r    <= '0;
            index_r    <= '0;
            acc_high_r <= '0;
            acc_low_r  <= '0;
          end
        end

        TX_DECIDE: begin
          bad_type_r   <= bad_type;
          bad_length_r <= bad_length;
          is_raw_r     <= type_raw;
          if (!store || room) begin
            store_r <= store;
            state_r <= ended_r ? TX_SUM : TX_BODY;
          end
        end

        TX_BODY: begin
          if (beat) begin
            if (beat_keep_bad) begin
              keep_bad_r <= 1'b1;
            end
            if (!bytes_r[BYTE_W-1]) begin
              bytes_r <= bytes_r + BYTE_W'(i_htx_tlast ? beat_bytes : 3'd4);
            end
            if (index_r != '1) begin
              index_r <= index_r + 1'b1;
            end
            acc_high_r <= acc_high_r + SUM_ACC_W'(network[31:16]);
            acc_low_r  <= acc_low_r + SUM_ACC_W'(network[15:0]);
            if (i_htx_tlast) begin
              state_r <= TX_SUM;
            end
          end
        end

        TX_SUM: begin
          state_r <= TX_FOLD;
        end

        TX_FOLD: begin
          state_r <= TX_COMMIT;
        end

        default: begin
          state_r <= TX_HDR;
        end
      endcase
    end
  end

  // datapath registers without reset
  always_ff @(posedge i_clk) begin
    if (state_r == TX_HDR && beat) begin
      type_r   <= rec_type_e'(i_htx_tdata[31:28]);
      source_r <= i_htx_tdata[23:16];
      length_r <= i_htx_tdata[15:0];
    end
    if (state_r == TX_DECIDE) begin
      port_r <= dest_port;
      slot_r <= free_slot;
    end
    sum_r  <= {1'b0, acc_high_r} + {1'b0, acc_low_r};
    fold_r <= 17'(sum_r[15:0]) + 17'(sum_r[SUM_ACC_W:16]);
  end

  // slots, taken at the header and given back by the scheduler or a refusal
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_free_r <= '1;
    end else begin
      if (state_r == TX_DECIDE && store && room && !type_raw) begin
        slot_free_r[dest_port][free_slot] <= 1'b0;
      end
      if (state_r == TX_COMMIT && store_r && !is_raw_r && !commit_ok) begin
        slot_free_r[port_r][slot_r] <= 1'b1;
      end
      if (i_hseg_free_valid) begin
        slot_free_r[i_hseg_free.port][i_hseg_free.slot] <= 1'b1;
      end
    end
  end

  // refusal reasons, first match counts
  always_comb begin
    o_rec_ok      = commit_ok;
    o_bad_type    = 1'b0;
    o_bad_length  = 1'b0;
    o_bad_keep    = 1'b0;
    o_bad_session = 1'b0;
    if (state_r == TX_COMMIT && !commit_ok) begin
      if (bad_type_r) begin
        o_bad_type = 1'b1;
      end else if (final_length_bad) begin
        o_bad_length = 1'b1;
      end else if (keep_bad_r) begin
        o_bad_keep = 1'b1;
      end else begin
        o_bad_session = 1'b1;
      end
    end
  end

  // staged session payload, in stream order
  assign staged_in.port = port_r;
  assign staged_in.session = session;
  assign staged_in.slot = slot_r;
  assign staged_in.len = seg_len_t'(length_r);
  assign staged_in.psum = psum;

  gsk_host_if_queue #(
      .WIDTH($bits(hseg_t)),
      .DEPTH(HSEG_STAGED_DEPTH)
  ) u_staged (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(staged_push),
      .o_ready(staged_room),
      .i_data (staged_in),
      .o_valid(o_hseg_valid),
      .i_ready(i_hseg_ready),
      .o_data (o_hseg),
      .o_count(staged_count)
  );

  // Body words reach the slot and raw stores a cycle after the beat, so the
  // macro write pins are driven from flops and not from the host stream.
  // The record commits three cycles after its last beat, so its last word
  // is written before the scheduler or the MAC can ask for it.
  logic                   wr_valid_r;
  logic                   wr_raw_r;
  logic                   wr_port_r;
  logic [HSEG_SLOT_W-1:0] wr_slot_r;
  logic [HSEG_WORD_W-1:0] wr_addr_r;
  logic [           31:0] wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= write;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_raw_r  <= is_raw_r;
    wr_port_r <= port_r;
    wr_slot_r <= slot_r;
    wr_addr_r <= HSEG_WORD_W'(index_r);
    wr_data_r <= i_htx_tdata;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic slot_write;
    logic raw_write;

    assign slot_write = wr_valid_r && !wr_raw_r && wr_port_r == 1'(p);
    assign raw_write  = wr_valid_r && wr_raw_r && wr_port_r == 1'(p);

    gsk_ram_1r1w #(
        .DEPTH(HSEG_SLOTS * HSEG_WORDS),
        .WIDTH(32)
    ) u_slots (
        .i_clk    (i_clk),
        .i_wr_en  (slot_write),
        .i_wr_addr({wr_slot_r, wr_addr_r}),
        .i_wr_data(wr_data_r),
        .i_rd_en  (i_hseg_rd_valid[p]),
        .i_rd_addr({i_hseg_rd_slot[p], i_hseg_rd_addr[p]}),
        .o_rd_data(o_hseg_rd_data[p])
    );

    gsk_host_if_tx_raw u_raw (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_wr_en        (raw_write),
        .i_wr_addr      (wr_addr_r),
        .i_wr_data      (wr_data_r),
        .i_stage        (stage_raw && port_r == 1'(p)),
        .i_len          (seg_len_t'(length_r)),
        .o_empty        (raw_empty[p]),
        .o_raw_tx_valid (o_raw_tx_valid[p]),
        .o_raw_tx_len   (o_raw_tx_len[p]),
        .i_grant_valid  (i_grant_valid[p]),
        .i_grant        (i_grant[p]),
        .o_raw_pay_valid(o_raw_pay_valid[p]),
        .i_raw_pay_ready(i_raw_pay_ready[p]),
        .o_raw_pay      (o_raw_pay[p])
    );
  end

`ifndef SYNTHESIS
  hseg_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hseg_valid && !i_hseg_ready |=> o_hseg_valid && $stable(
      o_hseg
  ));

  freed_slot_was_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hseg_free_valid |-> !slot_free_r[i_hseg_free.port][i_hseg_free.slot]);

  slot_taken_only_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == TX_DECIDE && store && room && !type_raw |-> slot_free_r[dest_port][free_slot]);

  staged_fifo_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) staged_push |-> staged_room);

  staged_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(staged_count) <= NUM_PORTS * HSEG_SLOTS);

  not_ready_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_htx_tready);

  raw_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write && is_raw_r |-> int'(index_r) < HTX_RAW_WORDS);

  write_done_before_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == TX_COMMIT |-> !wr_valid_r);

  slot_written_while_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r && !wr_raw_r |-> !slot_free_r[wr_port_r][wr_slot_r]);

  one_refusal_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_rec_ok, o_bad_type, o_bad_length, o_bad_keep, o_bad_session}
  ));
`endif

endmodule

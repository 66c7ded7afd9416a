module tb_gsk_xgmii_rx;

  localparam int MAX_BYTES = 1522;
  localparam int LATENCY = 2;
  localparam int NUM_FRAMES = 1500;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  localparam int ERR_PREAMBLE = 0;
  localparam int ERR_CHAR = 1;
  localparam int ERR_CONTROL = 2;
  localparam int ERR_LONG = 3;

  localparam logic [7:0] CHAR_IDLE = 8'h07;
  localparam logic [7:0] CHAR_START = 8'hFB;
  localparam logic [7:0] CHAR_TERM = 8'hFD;
  localparam logic [7:0] CHAR_ERROR = 8'hFE;
  localparam logic [7:0] CHAR_SEQ = 8'h9C;
  localparam logic [31:0] WORD_IDLE = {4{CHAR_IDLE}};

  // control characters other than start, terminate and error
  localparam logic [7:0] OTHER_CONTROL[5] = '{8'h07, 8'h9C, 8'h1C, 8'h3C, 8'hF7};

  typedef enum int {
    END_TERM,
    END_SFD_TERM,
    END_RESTART,
    END_RUNAWAY,
    END_RESET
  } end_kind_e;

  typedef struct {
    byte unsigned bytes[$];
    logic [3:0] kinds;
    bit fcs_ok;
    bit killed;
    int sof_cycle;
  } expected_frame_t;

  logic clk;
  logic rst_n;
  logic [31:0] rxd;
  logic [3:0] rxc;

  logic valid;
  logic sof;
  logic eof;
  logic [31:0] data;
  logic [3:0] keep;
  logic [15:0] byte_cnt;
  logic fcs_ok;
  logic err;
  logic [3:0] err_kind;
  logic seq_os;
  logic in_frame;

  logic [31:0] drive_data[$];
  logic [3:0] drive_ctrl[$];
  bit drive_reset[$];
  bit frame_expect[int];
  expected_frame_t expected[$];

  int seed = 1;
  bit line_open;
  end_kind_e previous_end;
  int expected_seq;
  int seen_seq;
  int frames_checked;
  int end_counts[5];
  int kind_counts[4];
  int fcs_good_count;
  int empty_eof_count;

  gsk_xgmii_rx #(
      .MAX_BYTES(MAX_BYTES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_rxd(rxd),
      .i_rxc(rxc),
      .o_valid(valid),
      .o_sof(sof),
      .o_eof(eof),
      .o_data(data),
      .o_keep(keep),
      .o_byte_cnt(byte_cnt),
      .o_fcs_ok(fcs_ok),
      .o_err(err),
      .o_err_kind(err_kind),
      .o_seq_os(seq_os),
      .o_in_frame(in_frame)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference fcs, bit-serial on the reflected polynomial
  function automatic logic [31:0] ref_crc(input byte unsigned bytes[$], input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < count; index++) begin
      crc = crc ^ 32'(bytes[index]);
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic bit ref_fcs_ok(input byte unsigned bytes[$]);
    int count;
    logic [31:0] received;
    count = bytes.size();
    if (count < 4) begin
      return 1'b0;
    end
    received = {bytes[count-1], bytes[count-2], bytes[count-3], bytes[count-4]};
    return ref_crc(bytes, count - 4) == received;
  endfunction

  // stimulus
  function automatic void put(input logic [31:0] word, input logic [3:0] ctrl);
    drive_data.push_back(word);
    drive_ctrl.push_back(ctrl);
    drive_reset.push_back(1'b0);
  endfunction

  // a sequence set while a runaway frame is discarded must not be flagged
  function automatic void put_gap(input int words, input bit discarding = 1'b0);
    repeat (words) begin
      if (!line_open || discarding) begin
        frame_expect[drive_data.size()] = 1'b0;
      end
      if ((!line_open || discarding) && $urandom_range(9, 0) == 0) begin
        put({8'h01, 8'h00, 8'h00, CHAR_SEQ}, 4'b0001);
        expected_seq += int'(!discarding);
      end else if ($urandom_range(19, 0) == 0) begin
        // not a sequence set, as its other lanes are control
        put({{3{CHAR_IDLE}}, CHAR_SEQ}, 4'hF);
      end else begin
        put(WORD_IDLE, 4'hF);
      end
    end
  endfunction

  function automatic void mark(input int first, input int last, input bit value);
    for (int index = first; index <= last; index++) frame_expect[index] = value;
  endfunction

  function automatic logic [7:0] other_than(input logic [7:0] value);
    logic [7:0] result;
    do result = 8'($urandom); while (result == value);
    return result;
  endfunction

  function automatic int pick_length(input end_kind_e end_kind);
    int roll;
    roll = $urandom_range(99, 0);
    case (end_kind)
      END_RUNAWAY: return $urandom_range(MAX_BYTES + 300, MAX_BYTES + 1);
      END_RESTART, END_RESET: return $urandom_range(400, 8);
      default: begin
        if (roll < 8) return $urandom_range(7, 0);
        if (roll < 50) return $urandom_range(128, 60);
        if (roll < 85) return $urandom_range(MAX_BYTES, 129);
        if (roll < 93) return $urandom_range(MAX_BYTES + 5, MAX_BYTES - 4);
        return $urandom_range(MAX_BYTES + 700, MAX_BYTES + 1);
      end
    endcase
  endfunction

  function automatic void gen_frame(input end_kind_e end_kind);
    expected_frame_t frame;
    byte unsigned frame_bytes[$];
    bit frame_control[$];
    int length;
    int delivered;
    int cut_words;
    int reset_word;
    int lane;
    int byte_index;
    int num_words;
    int data_start;
    int start_index;
    int end_index;
    bit restart_in_sfd;
    bit resume_after_reset;
    logic [31:0] word;
    logic [3:0] ctrl;
    logic [31:0] fcs;

    frame.kinds = '0;
    frame.killed = end_kind == END_RESET;
    length = pick_length(end_kind);

    // a reset needs the previous frame out of the pipeline
    if (end_kind == END_RESET) begin
      put_gap(4);
    end

    // frame bytes after the SFD, fcs included
    for (int index = 0; index < length - 4; index++) frame_bytes.push_back(8'($urandom));
    if (length >= 4) begin
      fcs = ref_crc(frame_bytes, frame_bytes.size());
      for (int index = 0; index < 4; index++) frame_bytes.push_back(fcs[8*index+:8]);
      if ($urandom_range(99, 0) < 12) begin
        frame_bytes[$urandom_range(length-1, 0)] ^= 8'(1 << $urandom_range(7, 0));
      end
    end else begin
      for (int index = 0; index < length; index++) frame_bytes.push_back(8'($urandom));
    end
    for (int index = 0; index < length; index++) frame_control.push_back(1'b0);

    // control characters in the data, never where a reset leaves the tail unframed
    if (length > 0 && end_kind != END_RESET) begin
      if ($urandom_range(99, 0) < 7) begin
        byte_index = $urandom_range(length - 1, 0);
        frame_bytes[byte_index] = CHAR_ERROR;
        frame_control[byte_index] = 1'b1;
      end
      if ($urandom_range(99, 0) < 7) begin
        byte_index = $urandom_range(length - 1, 0);
        frame_bytes[byte_index] = OTHER_CONTROL[$urandom_range(4, 0)];
        frame_control[byte_index] = 1'b1;
      end
    end

    // start word
    word = {24'h55_5555, CHAR_START};
    ctrl = 4'b0001;
    if ($urandom_range(99, 0) < 6) begin
      lane = $urandom_range(3, 1);
      case ($urandom_range(
          2, 0
      ))
        0: word[8*lane+:8] = other_than(8'h55);
        1: begin
          word[8*lane+:8] = CHAR_IDLE;
          ctrl[lane] = 1'b1;
        end
        default: ctrl[lane] = 1'b1;
      endcase
      frame.kinds[ERR_PREAMBLE] = 1'b1;
    end
    start_index = drive_data.size();
    put(word, ctrl);
    line_open = 1'b1;

    // restart in place of the SFD
    restart_in_sfd = end_kind == END_RESTART && $urandom_range(4, 0) == 0;
    if (restart_in_sfd) begin
      frame.kinds[ERR_CONTROL] = 1'b1;
      frame.sof_cycle = drive_data.size();
      frame.fcs_ok = 1'b0;
      mark(start_index, start_index, 1'b1);
      expected.push_back(frame);
      return;
    end

    // SFD word, or a terminate inside it
    word = 32'hD555_5555;
    ctrl = 4'b0000;
    if (end_kind == END_SFD_TERM) begin
      lane = $urandom_range(3, 0);
      word[8*lane+:8] = CHAR_TERM;
      ctrl[lane] = 1'b1;
      for (int upper = lane + 1; upper < 4; upper++) begin
        word[8*upper+:8] = CHAR_IDLE;
        ctrl[upper] = 1'b1;
      end
      frame.kinds[ERR_PREAMBLE] = 1'b1;
      frame.sof_cycle = drive_data.size();
      frame.fcs_ok = 1'b0;
      put(word, ctrl);
      line_open = 1'b0;
      mark(start_index, start_index + 1, 1'b1);
      expected.push_back(frame);
      return;
    end
    if ($urandom_range(99, 0) < 6) begin
      lane = $urandom_range(3, 0);
      case ($urandom_range(
          4, 0
      ))
        0: begin
          word[8*lane+:8] = CHAR_ERROR;
          ctrl[lane] = 1'b1;
          frame.kinds[ERR_CHAR] = 1'b1;
        end
        1: begin
          word[8*lane+:8] = OTHER_CONTROL[$urandom_range(4, 0)];
          ctrl[lane] = 1'b1;
          frame.kinds[ERR_CONTROL] = 1'b1;
        end
        2: begin
          // right value, but flagged as control
          ctrl[lane] = 1'b1;
          frame.kinds[ERR_CONTROL] = 1'b1;
        end
        default: word[8*lane+:8] = other_than(word[8*lane+:8]);
      endcase
      frame.kinds[ERR_PREAMBLE] = 1'b1;
    end
    put(word, ctrl);
    data_start = drive_data.size();
    frame.sof_cycle = data_start;

    // data words
    case (end_kind)
      END_RESTART: begin
        cut_words = $urandom_range(length / 4, 0);
        num_words = cut_words;
      end
      END_RUNAWAY: num_words = (length + 3) / 4;
      default: num_words = length / 4 + 1;
    endcase
    for (int word_index = 0; word_index < num_words; word_index++) begin
      word = '0;
      ctrl = '0;
      for (lane = 0; lane < 4; lane++) begin
        byte_index = 4 * word_index + lane;
        if (byte_index < length) begin
          word[8*lane+:8] = frame_bytes[byte_index];
          ctrl[lane] = frame_control[byte_index];
        end else if (end_kind == END_RUNAWAY) begin
          word[8*lane+:8] = 8'($urandom);
        end else if (byte_index == length) begin
          word[8*lane+:8] = CHAR_TERM;
          ctrl[lane] = 1'b1;
        end else begin
          // what follows a terminate is ignored
          word[8*lane+:8] = ($urandom_range(3, 0) == 0) ? CHAR_ERROR : CHAR_IDLE;
          ctrl[lane] = 1'b1;
        end
      end
      put(word, ctrl);
    end

    // what the receiver delivers
    case (end_kind)
      END_RESTART: begin
        delivered = 4 * cut_words;
        frame.kinds[ERR_CONTROL] = 1'b1;
      end
      default: begin
        if (4 * (MAX_BYTES / 4 + 1) <= (end_kind == END_RUNAWAY ? 4 * num_words : length)) begin
          delivered = 4 * (MAX_BYTES / 4 + 1);
        end else begin
          delivered = length;
        end
      end
    endcase
    for (int index = 0; index < delivered; index++) begin
      frame.bytes.push_back(
          index < length ? frame_bytes[index] : 8'(drive_data[data_start+index/4] >>
                                                               (8 * (index % 4))));
      if (index < length && frame_control[index]) begin
        if (frame_bytes[index] == CHAR_ERROR) frame.kinds[ERR_CHAR] = 1'b1;
        else frame.kinds[ERR_CONTROL] = 1'b1;
      end
    end
    if (delivered > MAX_BYTES) begin
      frame.kinds[ERR_LONG] = 1'b1;
    end
    frame.fcs_ok = ref_fcs_ok(frame.bytes);

    // o_in_frame from the start word to the word that ends the frame
    case (end_kind)
      END_RESTART: mark(start_index, data_start + cut_words - 1, 1'b1);
      END_TERM, END_RUNAWAY: begin
        end_index = data_start + (delivered > MAX_BYTES ? MAX_BYTES / 4 : length / 4);
        mark(start_index, end_index, 1'b1);
        mark(end_index + 1, data_start + num_words - 1, 1'b0);
      end
      default: ;
    endcase

    if (end_kind == END_RESET) begin
      reset_word = $urandom_range(length / 4, 0);
      while (drive_data.size() < data_start + reset_word + 2) put(WORD_IDLE, 4'hF);
      drive_reset[data_start+reset_word] = 1'b1;
      drive_reset[data_start+reset_word+1] = 1'b1;
      resume_after_reset = $urandom_range(1, 0) == 0;
      if (!resume_after_reset && data_start + reset_word + 2 < drive_data.size()) begin
        // the first cycle after reset carries the next start
        while (drive_data.size() > data_start + reset_word + 2) begin
          void'(drive_data.pop_back());
          void'(drive_ctrl.pop_back());
          void'(drive_reset.pop_back());
        end
      end
      line_open = 1'b0;
    end else if (end_kind == END_TERM) begin
      line_open = 1'b0;
    end

    expected.push_back(frame);
  endfunction

  function automatic void generate_stimulus();
    end_kind_e end_kind;
    int roll;
    repeat (4) put(WORD_IDLE, 4'hF);
    put_gap(4);
    for (int index = 0; index < NUM_FRAMES; index++) begin
      roll = $urandom_range(99, 0);
      if (roll < 72) end_kind = END_TERM;
      else if (roll < 77) end_kind = END_SFD_TERM;
      else if (roll < 87) end_kind = END_RESTART;
      else if (roll < 92) end_kind = END_RUNAWAY;
      else end_kind = END_RESET;
      // a reset needs a closed frame ahead of it, and the run starts and ends clean
      if ((previous_end == END_RESTART && end_kind == END_RESET) || index == 0 ||
          index == NUM_FRAMES - 1) begin
        end_kind = END_TERM;
      end
      end_counts[end_kind]++;
      gen_frame(end_kind);
      previous_end = end_kind;
      case (end_kind)
        END_RESTART: ;
        END_RESET: begin
          if (!drive_reset[drive_data.size()-1]) put_gap($urandom_range(3, 0));
        end
        END_RUNAWAY: put_gap($urandom_range(20, 0), 1'b1);
        default: begin
          roll = $urandom_range(99, 0);
          put_gap(roll < 20 ? 0 : roll < 80 ? $urandom_range(3, 1) : $urandom_range(20, 4));
        end
      endcase
    end
    put_gap(4);
    line_open = 1'b1;
    put_gap(16);
  endfunction

  // monitor
  int byte_index;
  bit in_progress;
  bit reset_seen;

  task automatic check_outputs(input int output_cycle);
    expected_frame_t frame;
    if (seq_os) begin
      seen_seq++;
    end
    if (frame_expect.exists(
            output_cycle - LATENCY
        ) && in_frame !== frame_expect[output_cycle-LATENCY]) begin
      $fatal(1, "cycle %0d: o_in_frame %b, expected %b", output_cycle, in_frame,
             frame_expect[output_cycle-LATENCY]);
    end
    if (valid) begin
      if (expected.size() == 0) begin
        $fatal(1, "cycle %0d: output word with no frame expected", output_cycle);
      end
      frame = expected[0];
      if (!in_frame) begin
        $fatal(1, "cycle %0d: o_valid outside o_in_frame", output_cycle);
      end
      if (sof) begin
        if (in_progress) begin
          $fatal(1, "cycle %0d: sof inside a frame", output_cycle);
        end
        if (output_cycle != frame.sof_cycle + LATENCY) begin
          $fatal(1, "cycle %0d: sof for the word driven in cycle %0d, latency %0d expected",
                 output_cycle, frame.sof_cycle, LATENCY);
        end
        in_progress = 1'b1;
        byte_index  = 0;
      end else if (!in_progress) begin
        $fatal(1, "cycle %0d: word without sof", output_cycle);
      end
      for (int lane = 0; lane < 4; lane++) begin
        if (keep[lane]) begin
          if (byte_index >= frame.bytes.size()) begin
            $fatal(1, "cycle %0d: byte %0d beyond the %0d expected", output_cycle, byte_index,
                   frame.bytes.size());
          end
          if (data[8*lane+:8] !== frame.bytes[byte_index]) begin
            $fatal(1, "cycle %0d: byte %0d is %h, expected %h", output_cycle, byte_index,
                   data[8*lane+:8], frame.bytes[byte_index]);
          end
          byte_index++;
        end
      end
      if (eof) begin
        if (frame.killed) begin
          $fatal(1, "cycle %0d: eof of a frame cut by reset", output_cycle);
        end
        if (byte_index != frame.bytes.size() || int'(byte_cnt) != frame.bytes.size()) begin
          $fatal(1, "cycle %0d: eof after %0d bytes, count %0d, expected %0d", output_cycle,
                 byte_index, byte_cnt, frame.bytes.size());
        end
        if (err_kind !== frame.kinds || err !== (frame.kinds != '0)) begin
          $fatal(1, "cycle %0d: error kinds %b (err %b), expected %b", output_cycle, err_kind, err,
                 frame.kinds);
        end
        if (fcs_ok !== frame.fcs_ok) begin
          $fatal(1, "cycle %0d: fcs_ok %b, expected %b", output_cycle, fcs_ok, frame.fcs_ok);
        end
        for (int kind = 0; kind < 4; kind++) kind_counts[kind] += int'(frame.kinds[kind]);
        fcs_good_count += int'(frame.fcs_ok);
        empty_eof_count += int'(keep == '0);
        void'(expected.pop_front());
        in_progress = 1'b0;
        frames_checked++;
      end else if (keep != 4'hF || fcs_ok || err || err_kind != '0) begin
        $fatal(1, "cycle %0d: partial word or flags without eof", output_cycle);
      end
    end
  endtask

  initial begin
    int edge_count;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    line_open = 1'b0;
    previous_end = END_TERM;
    expected_seq = 0;
    seen_seq = 0;
    frames_checked = 0;
    fcs_good_count = 0;
    empty_eof_count = 0;
    foreach (end_counts[index]) end_counts[index] = 0;
    foreach (kind_counts[index]) kind_counts[index] = 0;
    generate_stimulus();
    for (int index = 0; index < 4; index++) drive_reset[index] = 1'b1;

    rst_n = 1'b0;
    rxd = WORD_IDLE;
    rxc = 4'hF;
    byte_index = 0;
    in_progress = 1'b0;
    reset_seen = 1'b0;
    edge_count = 0;
    while (edge_count < drive_data.size() + 8) begin
      @(posedge clk);
      if (edge_count > 0) begin
        check_outputs(edge_count - 1);
      end
      // a reset drops the frame it cut, whatever part of it came out
      if (!rst_n && !reset_seen) begin
        if (expected.size() > 0 && expected[0].killed) begin
          void'(expected.pop_front());
        end
        in_progress = 1'b0;
      end
      reset_seen = !rst_n;
      if (edge_count < drive_data.size()) begin
        rxd   <= drive_data[edge_count];
        rxc   <= drive_ctrl[edge_count];
        rst_n <= !drive_reset[edge_count];
      end else begin
        rxd   <= WORD_IDLE;
        rxc   <= 4'hF;
        rst_n <= 1'b1;
      end
      edge_count++;
      if (edge_count > WATCHDOG_CYCLES) begin
        $fatal(1, "watchdog: no finish after %0d cycles", edge_count);
      end
    end

    if (expected.size() != 0) begin
      $fatal(1, "%0d frames never came out", expected.size());
    end
    if (seen_seq != expected_seq) begin
      $fatal(1, "%0d sequence ordered sets flagged, %0d sent", seen_seq, expected_seq);
    end
    foreach (end_counts[index]) begin
      if (end_counts[index] == 0) begin
        $fatal(1, "frame ending %0d never generated", index);
      end
    end
    foreach (kind_counts[index]) begin
      if (kind_counts[index] == 0) begin
        $fatal(1, "error kind %0d never seen", index);
      end
    end
    if (fcs_good_count == 0 || empty_eof_count == 0 || expected_seq == 0) begin
      $fatal(1, "weak run: %0d good fcs, %0d empty eof words, %0d sequence sets", fcs_good_count,
             empty_eof_count, expected_seq);
    end
    $display("frames checked %0d (ends: term %0d, sfd %0d, restart %0d, runaway %0d, reset %0d)",
             frames_checked, end_counts[END_TERM], end_counts[END_SFD_TERM],
             end_counts[END_RESTART], end_counts[END_RUNAWAY], end_counts[END_RESET]);
    $display("error kinds: preamble %0d, char %0d, control %0d, long %0d; good fcs %0d",
             kind_counts[ERR_PREAMBLE], kind_counts[ERR_CHAR], kind_counts[ERR_CONTROL],
             kind_counts[ERR_LONG], fcs_good_count);
    $display("sequence sets %0d, empty eof words %0d, cycles %0d", seen_seq, empty_eof_count,
             edge_count);
    $display("PASS");
    $finish;
  end

endmodule

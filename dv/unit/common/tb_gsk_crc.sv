module tb_gsk_crc;
  import gsk_crc_pkg::*;

  localparam int NUM_STREAMS = 400;
  localparam int WATCHDOG_CYCLES = 200_000;

  logic clk;
  int   cycle;
  int   seed = 1;
  int   checks = 0;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // reference, MSB-first register on the unreflected polynomial
  function automatic logic [31:0] ref_update(input logic [31:0] register, input logic [7:0] value);
    logic top;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      top = register[31] ^ value[bit_index];
      register = {register[30:0], 1'b0} ^ (top ? 32'h04C1_1DB7 : 32'h0);
    end
    return register;
  endfunction

  function automatic logic [31:0] reverse32(input logic [31:0] value);
    logic [31:0] result;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = value[31-bit_index];
    end
    return result;
  endfunction

  function automatic logic [31:0] ref_crc(input byte unsigned data[$]);
    logic [31:0] register;
    register = 32'hFFFF_FFFF;
    foreach (data[index]) register = ref_update(register, data[index]);
    return ~reverse32(register);
  endfunction

  // independent one's-complement reference, sums modulo 0xFFFF
  function automatic logic [15:0] ref_csum(input longint unsigned total);
    longint unsigned residue;
    residue = total % 65535;
    if (residue == 0 && total != 0) begin
      return 16'hFFFF;
    end
    return 16'(residue);
  endfunction

  task automatic check32(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "%s: got %08h, expected %08h", what, got, want);
    end
  endtask

  task automatic check16(input string what, input logic [15:0] got, input logic [15:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "%s: got %04h, expected %04h", what, got, want);
    end
  endtask

  function automatic crc32_t run_bytes(input byte unsigned data[$]);
    crc32_t crc;
    crc = CRC32_INIT;
    foreach (data[index]) crc = crc32_byte(crc, data[index]);
    return crc;
  endfunction

  // random split into words of 1 to 4 lanes, unused lanes hold noise
  function automatic crc32_t run_words(input byte unsigned data[$]);
    crc32_t crc;
    logic [31:0] word;
    int position;
    int take;
    crc = CRC32_INIT;
    position = 0;
    while (position < data.size()) begin
      take = $urandom_range(4, 1);
      if (take > data.size() - position) begin
        take = data.size() - position;
      end
      word = $urandom;
      for (int lane = 0; lane < take; lane++) begin
        word[8*lane+:8] = data[position+lane];
      end
      crc = crc32_word(crc, word, 3'(take));
      position += take;
    end
    return crc;
  endfunction

  function automatic void string_bytes(input string text, ref byte unsigned data[$]);
    data.delete();
    for (int index = 0; index < text.len(); index++) data.push_back(text[index]);
  endfunction

  task automatic known_vectors();
    byte unsigned data[$];

    string_bytes("123456789", data);
    check32("ref 123456789", ref_crc(data), 32'hCBF4_3926);
    check32("bytes 123456789", ~run_bytes(data), 32'hCBF4_3926);
    check32("words 123456789", ~run_words(data), 32'hCBF4_3926);

    string_bytes("The quick brown fox jumps over the lazy dog", data);
    check32("ref fox", ref_crc(data), 32'h414F_A339);
    check32("words fox", ~run_words(data), 32'h414F_A339);

    data.delete();
    check32("empty", ~run_bytes(data), 32'h0000_0000);

    check32("zero bytes leave crc", crc32_word(32'h1234_5678, 32'hDEAD_BEEF, 3'd0), 32'h1234_5678);
  endtask

  task automatic random_streams();
    byte unsigned data[$];
    byte unsigned framed[$];
    logic [31:0] fcs;
    crc32_t running;
    int length;

    for (int stream = 0; stream < NUM_STREAMS; stream++) begin
      @(posedge clk);
      length = (stream < 40) ? stream : $urandom_range(1600, 1);
      data.delete();
      repeat (length) data.push_back(8'($urandom));

      check32("bytes vs reference", ~run_bytes(data), ref_crc(data));
      check32("words vs reference", ~run_words(data), ref_crc(data));

      // frame plus its own fcs leaves the residue
      running = run_words(data);
      fcs = crc32_fcs(running);
      check32("fcs value", fcs, ref_crc(data));
      framed = data;
      for (int lane = 0; lane < 4; lane++) framed.push_back(fcs[8*lane+:8]);
      running = run_words(framed);
      check32("residue", running, CRC32_RESIDUE);
      checks++;
      if (!crc32_check(running)) begin
        $fatal(1, "crc32_check refused a good frame");
      end

      framed[$urandom_range(framed.size()-1, 0)] ^= 8'(1 << $urandom_range(7, 0));
      checks++;
      if (crc32_check(run_bytes(framed))) begin
        $fatal(1, "crc32_check passed a frame with a flipped bit");
      end
    end
  endtask

  task automatic checksums();
    logic [15:0] a;
    logic [15:0] b;
    logic [31:0] word_a;
    logic [31:0] word_b;
    logic [31:0] sum32;
    longint unsigned total;
    logic [31:0] header[5];

    check16("add16 corner", csum_add16(16'hFFFF, 16'hFFFF), 16'hFFFF);
    check16("add16 carry", csum_add16(16'hFFFF, 16'h0001), 16'h0001);
    check16("add16 zero", csum_add16(16'h0000, 16'h0000), 16'h0000);
    check16("fold32 max", csum_fold32(32'hFFFF_FFFF), 16'hFFFF);

    for (int trial = 0; trial < 20000; trial++) begin
      a = 16'($urandom);
      b = 16'($urandom);
      check16("add16", csum_add16(a, b), ref_csum(longint'(a) + longint'(b)));

      word_a = $urandom;
      check16("fold32", csum_fold32(word_a), ref_csum(
              longint'(word_a[31:16]) + longint'(word_a[15:0])));

      word_b = $urandom;
      sum32 = csum_add32(word_a, word_b);
      total = longint'(word_a[31:16]) + longint'(word_a[15:0]) + longint'(word_b[31:16]) +
          longint'(word_b[15:0]);
      check16("add32 then fold", csum_fold32(sum32), ref_csum(total));
    end

    // IPv4 header 4500 0073 0000 4000 4011 xxxx c0a8 0001 c0a8 00c7, in lane order
    header = '{32'h7300_0045, 32'h0040_0000, 32'h0000_1140, 32'h0100_A8C0, 32'hC700_A8C0};
    check32("lanes to network", lanes_to_network(header[0]), 32'h4500_0073);
    sum32 = '0;
    foreach (header[index]) sum32 = csum_add32(sum32, lanes_to_network(header[index]));
    check16("ipv4 header checksum", ~csum_fold32(sum32), 16'hB861);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    known_vectors();
    random_streams();
    checksums();
    $display("tb_gsk_crc: %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule

module tb_gsk_hash;
  import gsk_pkg::*;

  localparam int MT_N = 624;
  localparam int MT_M = 397;
  localparam int unsigned SEED = 32'h6B5E_2026;
  localparam int BLOOM_BITS = 15;
  localparam int EXACT_BITS = 11;
  localparam int RANDOM_IDS = 20_000;

  int unsigned mt[MT_N];
  int mt_index;

  logic [63:0] bloom_rows[BLOOM_PARTS][BLOOM_BITS];
  logic [63:0] exact_rows[EXACT_BANKS][EXACT_BITS];

  int seed = 1;
  int checks;

  // mersenne twister as seeded by python's random.Random with an integer
  function automatic void mt_init_genrand(input int unsigned value);
    mt[0] = value;
    for (int i = 1; i < MT_N; i++) begin
      mt[i] = 32'd1812433253 * (mt[i-1] ^ (mt[i-1] >> 30)) + i;
    end
    mt_index = MT_N;
  endfunction

  function automatic void mt_init_key(input int unsigned key);
    int i;
    i = 1;
    mt_init_genrand(32'd19650218);
    for (int k = MT_N; k > 0; k--) begin
      mt[i] = (mt[i] ^ ((mt[i-1] ^ (mt[i-1] >> 30)) * 32'd1664525)) + key;
      i++;
      if (i >= MT_N) begin
        mt[0] = mt[MT_N-1];
        i = 1;
      end
    end
    for (int k = MT_N - 1; k > 0; k--) begin
      mt[i] = (mt[i] ^ ((mt[i-1] ^ (mt[i-1] >> 30)) * 32'd1566083941)) - i;
      i++;
      if (i >= MT_N) begin
        mt[0] = mt[MT_N-1];
        i = 1;
      end
    end
    mt[0] = 32'h8000_0000;
  endfunction

  function automatic int unsigned mt_next();
    int unsigned value;
    if (mt_index >= MT_N) begin
      for (int k = 0; k < MT_N; k++) begin
        value = (mt[k] & 32'h8000_0000) | (mt[(k+1)%MT_N] & 32'h7fff_ffff);
        mt[k] = mt[(k+MT_M)%MT_N] ^ (value >> 1) ^ (value[0] ? 32'h9908_b0df : 32'h0);
      end
      mt_index = 0;
    end
    value = mt[mt_index];
    mt_index++;
    value ^= value >> 11;
    value ^= (value << 7) & 32'h9d2c_5680;
    value ^= (value << 15) & 32'hefc6_0000;
    value ^= value >> 18;
    return value;
  endfunction

  // getrandbits(64) takes the low word first
  function automatic logic [63:0] mt_bits64();
    logic [31:0] low;
    low = mt_next();
    return {mt_next(), low};
  endfunction

  // the hash summed over the set bits of the id, one column of the matrix each
  function automatic logic [BLOOM_BITS-1:0] spec_bloom(input logic [63:0] id, input int part);
    logic [BLOOM_BITS-1:0] hash;
    hash = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (id[bit_index]) begin
        for (int row = 0; row < BLOOM_BITS; row++) begin
          hash[row] ^= bloom_rows[part][row][bit_index];
        end
      end
    end
    return hash;
  endfunction

  function automatic logic [EXACT_BITS-1:0] spec_exact(input logic [63:0] id, input int bank);
    logic [EXACT_BITS-1:0] hash;
    hash = '0;
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      if (id[bit_index]) begin
        for (int row = 0; row < EXACT_BITS; row++) begin
          hash[row] ^= exact_rows[bank][row][bit_index];
        end
      end
    end
    return hash;
  endfunction

  task automatic check_id(input logic [63:0] id);
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      logic [BLOOM_BITS-1:0] expected;
      logic [BLOOM_BITS-1:0] actual;
      expected = spec_bloom(id, part);
      actual   = gsk_hash_pkg::bloom_hash(id, part);
      if (actual != expected) begin
        $fatal(1, "bloom hash %0d of id %h is %h, the definition gives %h", part, id, actual,
               expected);
      end
      if (gsk_dedup_pkg::hash_row(
              actual
          ) != expected[14:7] || gsk_dedup_pkg::hash_bit(
              actual
          ) != expected[6:0]) begin
        $fatal(1, "bloom hash %0d of id %h: row %0d bit %0d, the definition gives row %0d bit %0d",
               part, id, gsk_dedup_pkg::hash_row(actual), gsk_dedup_pkg::hash_bit(actual),
               expected[14:7], expected[6:0]);
      end
      checks++;
    end
    for (int bank = 0; bank < EXACT_BANKS; bank++) begin
      logic [EXACT_BITS-1:0] expected;
      logic [EXACT_BITS-1:0] actual;
      expected = spec_exact(id, bank);
      actual   = gsk_hash_pkg::exact_hash(id, bank);
      if (actual != expected) begin
        $fatal(1, "exact hash of bank %0d of id %h is %h, the definition gives %h", bank, id,
               actual, expected);
      end
      checks++;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // matrices in the order they are drawn
    mt_init_key(SEED);
    for (int part = 0; part < BLOOM_PARTS; part++) begin
      for (int row = 0; row < BLOOM_BITS; row++) begin
        bloom_rows[part][row] = mt_bits64();
      end
    end
    for (int bank = 0; bank < EXACT_BANKS; bank++) begin
      for (int row = 0; row < EXACT_BITS; row++) begin
        exact_rows[bank][row] = mt_bits64();
      end
    end

    // single bits and their neighbours, then random ids
    check_id('0);
    check_id('1);
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      check_id(64'd1 << bit_index);
      check_id(~(64'd1 << bit_index));
    end
    for (int index = 0; index < RANDOM_IDS; index++) begin
      check_id({$urandom(), $urandom()});
    end

    if (checks != 6 * (2 + 128 + RANDOM_IDS)) begin
      $fatal(1, "%0d hash checks run", checks);
    end
    $display("%0d hash checks", checks);
    $display("PASS");
    $finish;
  end

endmodule

package gsk_crc_pkg;

  // Lane k of a data word (bits 8k+7:8k) carries the k-th byte on the wire,
  // and lane 0 is sent first. One's-complement sums work on network 16-bit
  // words, whose high byte is the earlier byte.

  typedef logic [31:0] crc32_t;
  typedef logic [31:0][63:0] crc32_matrix_t;

  localparam crc32_t CRC32_POLY = 32'hEDB8_8320;

  // Only importers read the start value, and a build whose top imports
  // nothing from here still compiles the package.
  // verilator lint_off UNUSEDPARAM
  localparam crc32_t CRC32_INIT = 32'hFFFF_FFFF;
  // verilator lint_on UNUSEDPARAM

  // running crc after a frame and its own fcs, before the final complement
  localparam crc32_t CRC32_RESIDUE = 32'hDEBB_20E3;

  // matrix construction, elaboration only
  function automatic crc32_t crc32_shift(input crc32_t crc, input logic [31:0] data,
                                         input int num_bits);
    crc32_t state;
    logic   feedback;
    state = crc;
    for (int bit_index = 0; bit_index < num_bits; bit_index++) begin
      feedback = state[0] ^ data[bit_index];
      state = (state >> 1) ^ (feedback ? CRC32_POLY : '0);
    end
    return state;
  endfunction

  function automatic crc32_matrix_t crc32_matrix(input int num_bytes);
    crc32_matrix_t matrix;
    logic [63:0] unit;
    crc32_t response;
    for (int column = 0; column < 64; column++) begin
      unit = 64'd1 << column;
      response = crc32_shift(unit[31:0], unit[63:32], 8 * num_bytes);
      for (int row = 0; row < 32; row++) begin
        matrix[row][column] = response[row];
      end
    end
    return matrix;
  endfunction

  localparam crc32_matrix_t CRC32_MATRIX_1 = crc32_matrix(1);
  localparam crc32_matrix_t CRC32_MATRIX_2 = crc32_matrix(2);
  localparam crc32_matrix_t CRC32_MATRIX_3 = crc32_matrix(3);
  localparam crc32_matrix_t CRC32_MATRIX_4 = crc32_matrix(4);

  // matrix times {data, crc}
  function automatic crc32_t crc32_apply(input crc32_matrix_t matrix, input crc32_t crc,
                                         input logic [31:0] data);
    crc32_t result;
    for (int row = 0; row < 32; row++) begin
      result[row] = ^(matrix[row] &{data, crc});
    end
    return result;
  endfunction

  function automatic crc32_t crc32_byte(input crc32_t crc, input logic [7:0] data);
    return crc32_apply(CRC32_MATRIX_1, crc, {24'd0, data});
  endfunction

  // lanes at or above num_bytes are ignored, zero bytes leave crc unchanged
  function automatic crc32_t crc32_word(input crc32_t crc, input logic [31:0] data,
                                        input logic [2:0] num_bytes);
    case (num_bytes)
      3'd1: return crc32_apply(CRC32_MATRIX_1, crc, data);
      3'd2: return crc32_apply(CRC32_MATRIX_2, crc, data);
      3'd3: return crc32_apply(CRC32_MATRIX_3, crc, data);
      3'd4: return crc32_apply(CRC32_MATRIX_4, crc, data);
      default: return crc;
    endcase
  endfunction

  // fcs bytes in lane order, lane 0 is sent first
  function automatic logic [31:0] crc32_fcs(input crc32_t crc);
    return ~crc;
  endfunction

  function automatic logic crc32_check(input crc32_t crc);
    return crc == CRC32_RESIDUE;
  endfunction

  // one's-complement sums
  function automatic logic [15:0] csum_add16(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + 16'(sum[16]);
  endfunction

  // a 32-bit end-around sum folds to the same 16-bit sum as its halves
  function automatic logic [31:0] csum_add32(input logic [31:0] a, input logic [31:0] b);
    logic [32:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[31:0] + 32'(sum[32]);
  endfunction

  function automatic logic [15:0] csum_fold32(input logic [31:0] value);
    return csum_add16(value[31:16], value[15:0]);
  endfunction

  // lane-order word to two network 16-bit words, first word high
  function automatic logic [31:0] lanes_to_network(input logic [31:0] data);
    return {data[7:0], data[15:8], data[23:16], data[31:24]};
  endfunction

endpackage

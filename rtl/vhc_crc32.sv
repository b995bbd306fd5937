// CRC-32 step over one beat

module vhc_crc32 #(
    localparam int unsigned CRC_W = 32
) (
    input  logic [CRC_W-1:0] crc_in,
    input  logic [CRC_W-1:0] beat_data,
    output logic [CRC_W-1:0] crc_out
);

  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_matrix_t;

  // Derive the 32-shift state matrix, one column per state bit
  function automatic crc_matrix_t build_matrix();
    crc_matrix_t matrix;
    logic [CRC_W-1:0] shifted;
    matrix = '0;
    for (int column = 0; column < CRC_W; column++) begin
      shifted = '0;
      shifted[column] = 1'b1;
      for (int step = 0; step < CRC_W; step++) begin
        shifted = shifted[0] ? (shifted >> 1) ^ POLY_REFLECTED : shifted >> 1;
      end
      for (int row = 0; row < CRC_W; row++) begin
        matrix[row][column] = shifted[row];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t MATRIX = build_matrix();

  logic [CRC_W-1:0] state;

  // Fold the beat into the state, least significant bit first
  assign state = crc_in ^ beat_data;

  // Reduce each output bit as one balanced XOR tree
  for (genvar row = 0; row < CRC_W; row++) begin : g_row
    assign crc_out[row] = ^(state & MATRIX[row]);
  end

endmodule

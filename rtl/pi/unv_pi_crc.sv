// T10-DIF CRC-16 matrices for one 32-byte beat and for advancing a CRC past a beat.
module unv_pi_crc
  import unv_pkg::*;
(
    input  logic [HDATA_W-1:0] beat_data,
    output logic [       15:0] beat_crc,      // CRC of the beat alone, initial value zero
    input  logic [       15:0] prior_crc,
    output logic [       15:0] prior_shifted  // prior CRC carried past one beat
);

  localparam logic [15:0] Poly = 16'h8BB7;

  // x to the power n, modulo the generator polynomial
  function automatic logic [15:0] x_power(int unsigned power);
    logic [15:0] value;
    value = 16'h0001;
    for (int unsigned step = 0; step < power; step++) begin
      value = value[15] ? ((value << 1) ^ Poly) : (value << 1);
    end
    return value;
  endfunction

  // Bytes go in lane order and each byte most significant bit first, so bus bit
  // 8*b + k is message bit 8*b + 7 - k.
  function automatic logic [15:0][HDATA_W-1:0] beat_matrix();
    logic [15:0][HDATA_W-1:0] matrix;
    logic [15:0] column;
    int unsigned position;
    matrix = '0;
    for (int unsigned index = 0; index < HDATA_W; index++) begin
      position = (index & ~32'd7) + 7 - (index & 32'd7);
      column   = x_power(HDATA_W - 1 - position + 16);
      for (int unsigned row = 0; row < 16; row++) begin
        matrix[row][index] = column[row];
      end
    end
    return matrix;
  endfunction

  function automatic logic [15:0][15:0] shift_matrix();
    logic [15:0][15:0] matrix;
    logic [15:0] column;
    matrix = '0;
    for (int unsigned index = 0; index < 16; index++) begin
      column = x_power(HDATA_W + index);
      for (int unsigned row = 0; row < 16; row++) begin
        matrix[row][index] = column[row];
      end
    end
    return matrix;
  endfunction

  localparam logic [15:0][HDATA_W-1:0] BeatMatrix = beat_matrix();
  localparam logic [15:0][15:0] ShiftMatrix = shift_matrix();

  always_comb begin
    for (int row = 0; row < 16; row++) begin
      beat_crc[row]      = ^(beat_data & BeatMatrix[row]);
      prior_shifted[row] = ^(prior_crc & ShiftMatrix[row]);
    end
  end

endmodule

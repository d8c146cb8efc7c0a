// Hsiao (72,64) SECDED decoder with single-bit correction.
module rh_secded_dec
  import rh_ram_pkg::*;
(
    input  logic [ECC_CODE_W-1:0] codeword,
    output logic [ECC_DATA_W-1:0] data,
    output logic                  corrected,     // one bit was wrong, data is good
    output logic                  uncorrectable  // two or more bits wrong
);

  logic [ ECC_DATA_W-1:0] data_in;
  logic [ECC_CHECK_W-1:0] check_in;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [ ECC_DATA_W-1:0] flip;
  logic                   check_bit_error;

  assign data_in  = codeword[ECC_DATA_W-1:0];
  assign check_in = codeword[ECC_CODE_W-1:ECC_DATA_W];

  // SYNDROME
  always_comb begin
    for (int unsigned row = 0; row < ECC_CHECK_W; row++) begin
      syndrome[row] = check_in[row] ^ (^(data_in & SECDED_ROW[row]));
    end
  end

  // LOCATE
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      flip[bit_index] = (syndrome == SECDED_COLUMN[bit_index]);
    end
  end

  assign check_bit_error = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  // CORRECT
  assign data            = data_in ^ flip;
  assign corrected       = (|flip) || check_bit_error;
  assign uncorrectable   = (syndrome != '0) && !corrected;

endmodule

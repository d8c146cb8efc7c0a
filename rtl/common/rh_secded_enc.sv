// Hsiao (72,64) SECDED encoder.
module rh_secded_enc
  import rh_ram_pkg::*;
(
    input  logic [ECC_DATA_W-1:0] data,
    output logic [ECC_CODE_W-1:0] codeword  // check bits in 71:64
);

  logic [ECC_CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < ECC_CHECK_W; row++) begin
      check[row] = ^(data & SECDED_ROW[row]);
    end
  end

  assign codeword = {check, data};

endmodule

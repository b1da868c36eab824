// gib_secded_enc: (72,64) Hsiao SECDED encoder.
//
// Function: check = H x data over GF(2) with the parity-check matrix gib_secded_pkg::H_COL;
//   codeword = {check, data} (data in bits 63:0, check bits in 71:64).
// Latency: combinational (eight 26-input XOR trees).
// Handshakes: none.
module gib_secded_enc (
    // Data word
    input  logic [63:0] data,
    // Code
    output logic [ 7:0] check,
    output logic [71:0] codeword
);

  always_comb begin
    check = gib_secded_pkg::check_of(data);
  end

  assign codeword = {check, data};

endmodule

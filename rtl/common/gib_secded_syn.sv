// gib_secded_syn: syndrome stage of the (72,64) Hsiao SECDED decoder.
//
// Function: syndrome = check bits recomputed from codeword[63:0] XOR the stored check bits
//   codeword[71:64]. Zero: no error; odd weight: single-bit error (if it matches a column);
//   even, non-zero: uncorrectable (double-bit error or poison).
// Latency: combinational. A register may follow it, before gib_secded_cor.
// Handshakes: none.
module gib_secded_syn (
    // Stored code word {check, data}
    input  logic [71:0] codeword,
    // Syndrome
    output logic [ 7:0] syndrome
);

  localparam int unsigned DataW = gib_secded_pkg::DATA_W;
  localparam int unsigned CheckW = gib_secded_pkg::CHECK_W;

  logic [CheckW-1:0] check_recomputed;

  always_comb begin
    check_recomputed = gib_secded_pkg::check_of(codeword[DataW-1:0]);
  end

  assign syndrome = check_recomputed ^ codeword[DataW+:CheckW];

endmodule

// gib_secded_cor: correction stage of the (72,64) Hsiao SECDED decoder.
//
// Function: compares the syndrome with the 72 columns of the parity-check matrix. A match is a
//   single-bit error at that position: a data bit is flipped back, a check-bit error leaves
//   the data as stored; single_err is set and err_bit gives the position (0-63 data, 64-71
//   check). A non-zero syndrome that matches no column (even weight, e.g. two flipped bits or
//   the poison mask, or an unused odd pattern) is uncorrectable: double_err, data as stored,
//   err_bit zero. Columns are distinct, so at most one comparator matches (one-hot).
// Latency: combinational (72 8-bit comparators, one-hot OR encode).
// Handshakes: none.
module gib_secded_cor (
    // Stored code word {check, data} and its syndrome
    input  logic [71:0] codeword,
    input  logic [ 7:0] syndrome,
    // Result
    output logic [63:0] data,
    output logic        single_err,
    output logic        double_err,
    output logic [ 6:0] err_bit
);

  localparam int unsigned DataW = gib_secded_pkg::DATA_W;
  localparam int unsigned CheckW = gib_secded_pkg::CHECK_W;
  localparam int unsigned CodeW = gib_secded_pkg::CODE_W;
  localparam int unsigned ErrBitW = gib_secded_pkg::ERR_BIT_W;

  logic [CodeW-1:0] col_match;  // one-hot (or zero): syndrome equals column i
  logic [ErrBitW-1:0] match_idx;
  logic unused_check;  // the stored check bits are not needed: a check-bit error is reported only

  assign unused_check = ^codeword[CodeW-1:DataW];

  always_comb begin
    for (int unsigned i = 0; i < DataW; i++) begin
      col_match[i] = (syndrome == gib_secded_pkg::H_COL[i]);
    end
    for (int unsigned j = 0; j < CheckW; j++) begin
      col_match[DataW+j] = (syndrome == (CheckW'(1'b1) << j));
    end
  end

  // One-hot to index: OR of the indices of the matching columns
  always_comb begin
    match_idx = '0;
    for (int unsigned i = 0; i < CodeW; i++) begin
      match_idx |= col_match[i] ? ErrBitW'(i) : '0;
    end
  end

  assign data       = codeword[DataW-1:0] ^ col_match[DataW-1:0];
  assign single_err = |col_match;
  assign double_err = (syndrome != '0) && !single_err;
  assign err_bit    = match_idx;

endmodule

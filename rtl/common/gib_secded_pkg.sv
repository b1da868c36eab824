// gib_secded_pkg: parity-check matrix of the (72,64) Hsiao SECDED code.
//
// Function: H_COL[i] is the 8-bit column of the parity-check matrix for data bit i; check bit j
//   has the unit column (1 << j). Construction: the 56 weight-3 columns in lexicographic order
//   (data 0-55), then the eight rotations of 8'h1f (data 56-63, weight 5). Every row of the
//   data part has weight 21 + 5 = 26 (27 with its check bit), so the eight parity trees are
//   equal in depth. All 72 columns are distinct and of odd weight, so a single-bit error has
//   an odd syndrome equal to its column and a double-bit error an even, non-zero syndrome.
// Latency, handshakes: none (definitions only).
package gib_secded_pkg;

  localparam int unsigned DATA_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned CODE_W = DATA_W + CHECK_W;
  localparam int unsigned ERR_BIT_W = 7;

  localparam logic [CHECK_W-1:0] H_COL[DATA_W] = '{
      8'h07,
      8'h0b,
      8'h13,
      8'h23,  // data 0-3
      8'h43,
      8'h83,
      8'h0d,
      8'h15,  // data 4-7
      8'h25,
      8'h45,
      8'h85,
      8'h19,  // data 8-11
      8'h29,
      8'h49,
      8'h89,
      8'h31,  // data 12-15
      8'h51,
      8'h91,
      8'h61,
      8'ha1,  // data 16-19
      8'hc1,
      8'h0e,
      8'h16,
      8'h26,  // data 20-23
      8'h46,
      8'h86,
      8'h1a,
      8'h2a,  // data 24-27
      8'h4a,
      8'h8a,
      8'h32,
      8'h52,  // data 28-31
      8'h92,
      8'h62,
      8'ha2,
      8'hc2,  // data 32-35
      8'h1c,
      8'h2c,
      8'h4c,
      8'h8c,  // data 36-39
      8'h34,
      8'h54,
      8'h94,
      8'h64,  // data 40-43
      8'ha4,
      8'hc4,
      8'h38,
      8'h58,  // data 44-47
      8'h98,
      8'h68,
      8'ha8,
      8'hc8,  // data 48-51
      8'h70,
      8'hb0,
      8'hd0,
      8'he0,  // data 52-55
      8'h1f,
      8'h3e,
      8'h7c,
      8'hf8,  // data 56-59
      8'hf1,
      8'he3,
      8'hc7,
      8'h8f  // data 60-63
  };

  // Check bits of a data word: check[r] is the XOR of the data bits whose column has bit r set
  function automatic logic [CHECK_W-1:0] check_of(logic [DATA_W-1:0] data);
    logic [CHECK_W-1:0] chk;
    chk = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      chk ^= data[i] ? H_COL[i] : '0;
    end
    return chk;
  endfunction

endpackage

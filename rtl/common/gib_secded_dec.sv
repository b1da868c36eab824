// gib_secded_dec: (72,64) Hsiao SECDED decoder, syndrome stage then correction stage.
//
// Function: gib_secded_syn computes the syndrome, gib_secded_cor corrects a single-bit error
//   and flags an uncorrectable pattern. A poisoned word (gib_pkg::ECC_POISON_MASK XORed into
//   its check bits) has an even, non-zero syndrome and always decodes as double_err.
// Latency: PIPELINE=0: combinational, out_valid = in_valid, clk and rst_n unused.
//   PIPELINE=1: one register stage (code word and syndrome, loaded while in_valid) between the
//   two stages; out_valid and the results one cycle after in_valid; out_valid is reset by
//   rst_n, the datapath registers load with enable only.
// Handshakes: valid only, no backpressure.
module gib_secded_dec #(
    parameter bit PIPELINE = 0
) (
    // Clock and reset (PIPELINE=1 only)
    input  logic        clk,
    input  logic        rst_n,
    // Input code word
    input  logic        in_valid,
    input  logic [71:0] codeword,
    // Decoded word
    output logic        out_valid,
    output logic [63:0] data,
    output logic [ 7:0] syndrome,
    output logic        single_err,
    output logic        double_err,
    output logic [ 6:0] err_bit
);

  localparam int unsigned CodeW = gib_secded_pkg::CODE_W;
  localparam int unsigned CheckW = gib_secded_pkg::CHECK_W;

  logic [CheckW-1:0] syn_comb;  // syndrome stage output
  logic [ CodeW-1:0] cor_codeword;  // correction stage inputs
  logic [CheckW-1:0] cor_syndrome;

  gib_secded_syn u_syn (
      .codeword(codeword),
      .syndrome(syn_comb)
  );

  if (PIPELINE) begin : g_pipe
    logic              valid_q;
    logic [ CodeW-1:0] codeword_q;
    logic [CheckW-1:0] syndrome_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid) begin
        codeword_q <= codeword;
        syndrome_q <= syn_comb;
      end
    end

    assign out_valid    = valid_q;
    assign cor_codeword = codeword_q;
    assign cor_syndrome = syndrome_q;
  end else begin : g_comb
    logic unused_clk;
    assign unused_clk   = clk ^ rst_n;
    assign out_valid    = in_valid;
    assign cor_codeword = codeword;
    assign cor_syndrome = syn_comb;
  end

  assign syndrome = cor_syndrome;

  gib_secded_cor u_cor (
      .codeword  (cor_codeword),
      .syndrome  (cor_syndrome),
      .data      (data),
      .single_err(single_err),
      .double_err(double_err),
      .err_bit   (err_bit)
  );

endmodule

// gib_reg_slice: forward register slice.
//
// Function: out_valid and out_data are registers; in_ready = !out_valid || out_ready, so
//   in_ready has a combinational path from out_ready (use gib_skid_buffer to break it).
// Latency: one cycle; full throughput.
// Handshakes: valid/ready on both sides.
module gib_reg_slice #(
    parameter int unsigned WIDTH = 8
) (
    // Clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // Input side
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    // Output side
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  // Parameter checks at elaboration
  if (WIDTH < 1) begin : g_width_check
    $error("gib_reg_slice: WIDTH must be at least 1");
  end

  logic             valid_q;
  logic [WIDTH-1:0] data_q;
  logic             load;

  assign in_ready = !valid_q || out_ready;
  assign load     = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (load) begin
      valid_q <= 1'b1;
    end else if (out_ready) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) data_q <= in_data;
  end

  assign out_valid = valid_q;
  assign out_data  = data_q;

endmodule

// gib_skid_buffer: register slice registered in both directions (two entries: main and skid).
//
// Function: out_valid/out_data come from the main register; in_ready is a register, so there is
//   no combinational path from out_ready to in_ready. A word that arrives while the main
//   register is held (out_valid && !out_ready) goes to the skid register, and in_ready falls
//   from the next cycle until the skid register empties into the main register.
// Latency: one cycle; full throughput under continuous flow.
// Handshakes: valid/ready on both sides.
module gib_skid_buffer #(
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
    $error("gib_skid_buffer: WIDTH must be at least 1");
  end

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;
  logic             push;
  logic             pop;
  logic             main_load_in;
  logic             main_load_skid;
  logic             skid_load;
  logic             main_valid_d;
  logic             skid_valid_d;

  assign push           = in_valid && in_ready_q;
  assign pop            = main_valid_q && out_ready;

  // in_ready_q is only high while the skid register is empty, so a push never meets a full
  // skid register. The main register takes the skid word first, then the input word.
  assign main_load_skid = skid_valid_q && pop;
  assign main_load_in   = push && (!main_valid_q || pop);
  assign skid_load      = push && main_valid_q && !pop;

  always_comb begin
    main_valid_d = main_valid_q;
    if (main_load_skid || main_load_in) begin
      main_valid_d = 1'b1;
    end else if (pop) begin
      main_valid_d = 1'b0;
    end
  end

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (skid_load) begin
      skid_valid_d = 1'b1;
    end else if (main_load_skid) begin
      skid_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      main_valid_q <= main_valid_d;
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (main_load_skid) begin
      main_data_q <= skid_data_q;
    end else if (main_load_in) begin
      main_data_q <= in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) skid_data_q <= in_data;
  end

  assign in_ready  = in_ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule

// gib_pulse_sync: single-cycle pulse crossing between asynchronous clock domains.
//
// Function: each src_pulse toggles a source flop; the toggle crosses through a two-flop
//   synchronizer into dst_clk, and an edge detector turns each level change into one
//   one-cycle dst_pulse. Two source pulses closer than the synchronizer can follow would merge
//   into one toggle pair and be lost: source pulses must be at least three dst_clk cycles plus
//   two src_clk cycles apart (checked by gib_pulse_sync_chk).
// Latency: dst_pulse two to three dst_clk edges after the src_clk edge that took src_pulse.
// Handshakes: none (no acknowledge; the spacing rule is the sender's obligation).
module gib_pulse_sync (
    // Source domain
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    // Destination domain
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  logic src_toggle_q;  // changes once per source pulse
  logic dst_toggle_sync;  // src_toggle_q synchronized into dst_clk
  logic dst_toggle_q;  // previous synchronized value, for the edge detector

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse) begin
      src_toggle_q <= !src_toggle_q;
    end
  end

  gib_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_toggle (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_toggle_q),
      .q    (dst_toggle_sync)
  );

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_sync;
    end
  end

  assign dst_pulse = dst_toggle_sync ^ dst_toggle_q;

endmodule

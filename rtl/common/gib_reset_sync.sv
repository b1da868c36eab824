// gib_reset_sync: reset synchronizer, asynchronous assertion, synchronous release.
//
// Function: rst_n_sync goes low as soon as rst_n_async goes low (no clock needed) and goes high
//   on the second clk rising edge with rst_n_async high, so that the release meets the
//   recovery and removal times of every flop in the clk domain. This is the only cell with an
//   asynchronous reset; every other flop uses rst_n_sync as a synchronous reset.
// Latency: assertion immediate; release after two clk edges.
// Handshakes: none.
module gib_reset_sync (
    // Destination clock
    input  logic clk,
    // Reset request (asynchronous, active low)
    input  logic rst_n_async,
    // Synchronized reset (active low)
    output logic rst_n_sync
);

  (* async_reg = "true" *)logic rst_meta_q;  // first stage: may go metastable on release
  (* async_reg = "true" *)logic rst_sync_q;  // second stage: drives the domain's reset tree

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_sync = rst_sync_q;

endmodule

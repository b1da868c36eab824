// gib_pulse_sync_chk: spacing rule and output form of gib_pulse_sync, bound to every instance.
//
// Checks: two source pulses are at least three dst_clk periods plus two src_clk periods
//   apart (periods measured from the last two edges of each clock), so that each toggle is
//   seen by the destination's synchronizer and edge detector before the next; each dst_pulse
//   lasts one dst_clk cycle.
module gib_pulse_sync_chk (
    // Source domain
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    // Destination domain
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_pulse
);

  realtime src_edge_time;
  realtime src_period;
  realtime dst_edge_time;
  realtime dst_period;
  realtime last_pulse_time;
  logic    have_pulse;

  initial begin
    src_edge_time = 0.0;
    src_period    = 0.0;
    dst_edge_time = 0.0;
    dst_period    = 0.0;
  end

  always @(posedge src_clk) begin
    src_period    <= $realtime - src_edge_time;
    src_edge_time <= $realtime;
  end

  always @(posedge dst_clk) begin
    dst_period    <= $realtime - dst_edge_time;
    dst_edge_time <= $realtime;
  end

  always @(posedge src_clk) begin
    if (!src_rst_n) begin
      have_pulse <= 1'b0;
    end else if (src_pulse) begin
      have_pulse      <= 1'b1;
      last_pulse_time <= $realtime;
    end
  end

  function automatic bit spacing_ok(realtime now, realtime last);
    return (now - last) >= (3.0 * dst_period + 2.0 * src_period);
  endfunction

  a_pulse_spacing :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_pulse && have_pulse |-> spacing_ok(
      $realtime, last_pulse_time
  ))
  else $error("gib_pulse_sync_chk: source pulses closer than 3 dst + 2 src clock periods");

  a_dst_pulse_single :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_pulse |=> !dst_pulse)
  else $error("gib_pulse_sync_chk: dst_pulse longer than one cycle");

endmodule

bind gib_pulse_sync gib_pulse_sync_chk u_gib_pulse_sync_chk (.*);

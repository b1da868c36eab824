// gib_handshake_sync: multi-bit word crossing by four-phase request/acknowledge.
//
// Function: a word taken at the source (src_valid && src_ready) is captured into src_data_q
//   and src_req_q rises. The request crosses into dst_clk through a two-flop synchronizer; on
//   its rising edge the destination copies src_data_q (stable for the whole request, so the
//   copy is coherent) into dst_data_q and raises dst_valid. When the word is taken at the
//   destination, dst_ack_q rises; it crosses back into src_clk, where it clears src_req_q.
//   The destination drops dst_ack_q once it sees the request low, and src_ready returns when
//   the source sees the acknowledge low: the source register never changes while the
//   destination may be reading it. Every word appears exactly once at dst, in order.
// Latency: about 2-3 dst_clk cycles to dst_valid; src_ready again about 2 dst_clk plus 4-6
//   src_clk cycles after the destination takes the word.
// Handshakes: valid/ready on both sides; src_ready depends only on state.
module gib_handshake_sync #(
    parameter int unsigned WIDTH = 32
) (
    // Source domain
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    // Destination domain
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    input  logic             dst_ready,
    output logic [WIDTH-1:0] dst_data
);

  if (WIDTH < 1) begin : g_width_check
    $error("gib_handshake_sync: WIDTH must be at least 1");
  end

  // Source domain state
  logic             src_req_q;  // request level toward the destination
  logic             src_ack_sync;  // dst_ack_q synchronized into src_clk
  logic [WIDTH-1:0] src_data_q;  // word in flight, stable while src_ready is low
  logic             src_take;

  // Destination domain state
  logic             dst_req_sync;  // src_req_q synchronized into dst_clk
  logic             dst_ack_q;  // acknowledge level toward the source
  logic             dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic             dst_load;  // new request seen: copy the source register
  logic             dst_take;

  // ---------------------------------------------------------------------------------------
  // Source side
  // ---------------------------------------------------------------------------------------
  assign src_ready = !src_req_q && !src_ack_sync;
  assign src_take  = src_valid && src_ready;

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_take) begin
      src_req_q <= 1'b1;
    end else if (src_ack_sync) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_take) begin
      src_data_q <= src_data;
    end
  end

  gib_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Destination side
  // ---------------------------------------------------------------------------------------
  gib_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync_req (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_sync)
  );

  assign dst_load = dst_req_sync && !dst_ack_q && !dst_valid_q;
  assign dst_take = dst_valid_q && dst_ready;

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_valid_q <= 1'b0;
    end else if (dst_load) begin
      dst_valid_q <= 1'b1;
    end else if (dst_take) begin
      dst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      dst_ack_q <= 1'b0;
    end else if (dst_take) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req_sync) begin
      dst_ack_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_load) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule

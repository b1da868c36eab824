// gib_skid_buffer_chk: protocol checker of gib_skid_buffer, bound to every instance.
//
// Checks, against a two-entry reference queue kept here: the buffer never holds more than two
//   words (in_ready low when two are held), out_valid whenever a word is held, out_data equal
//   to the oldest held word (order and data kept), and valid and data stable until taken on
//   both interfaces.
// Latency, handshakes: observes only.
module gib_skid_buffer_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  localparam int unsigned ENTRIES = 2;

  logic                          push;
  logic                          pop;
  logic [        1:0]            ref_count_q;
  logic [ENTRIES-1:0][WIDTH-1:0] ref_data_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Reference queue: entry 0 is the oldest word.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count_q <= '0;
    end else begin
      ref_count_q <= ref_count_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) ref_data_q[0] <= ref_data_q[1];
    if (push) begin
      if (ref_count_q == 2'd0 || (ref_count_q == 2'd1 && pop)) begin
        ref_data_q[0] <= in_data;
      end else begin
        ref_data_q[1] <= in_data;
      end
    end
  end

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) ref_count_q <= 2'(ENTRIES))
  else $error("gib_skid_buffer_chk: more than two words held");

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_count_q == 2'(ENTRIES)) |-> !in_ready)
  else $error("gib_skid_buffer_chk: in_ready high with both entries held");

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (ref_count_q != '0))
  else $error("gib_skid_buffer_chk: out_valid does not match the words held");

  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_data == ref_data_q[0]))
  else $error("gib_skid_buffer_chk: out_data is not the oldest word held");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )))
  else $error("gib_skid_buffer_chk: source dropped or changed in_* before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )))
  else $error("gib_skid_buffer_chk: out_* dropped or changed before it was taken");

endmodule

bind gib_skid_buffer gib_skid_buffer_chk #(.WIDTH(WIDTH)) u_gib_skid_buffer_chk (.*);

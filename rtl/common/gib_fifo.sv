// gib_fifo: synchronous FIFO in flops, any depth >= 1.
//
// Function: in_ready = !full and out_valid = !empty, both from state only. FALL_THROUGH = 0: a
//   pushed entry is visible at out_* the cycle after the push. FALL_THROUGH = 1: when empty,
//   out_valid = in_valid and out_data = in_data in the same cycle, and a pop in that cycle takes
//   the word without storing it. When full, a push in the same cycle as a pop is refused
//   (in_ready does not depend on out_ready).
// Latency: one cycle (FALL_THROUGH = 0), zero when empty (FALL_THROUGH = 1).
// Handshakes: valid/ready on both sides; count/full/empty are registered state.
module gib_fifo #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 0,
    localparam int unsigned COUNT_W      = unsigned'($clog2(DEPTH + 1)),
    localparam int unsigned PTR_W        = unsigned'((DEPTH > 1) ? $clog2(DEPTH) : 1)
) (
    // Clock and reset
    input  logic               clk,
    input  logic               rst_n,
    // Input (push) side
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    // Output (pop) side
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    // Occupancy
    output logic [COUNT_W-1:0] count,
    output logic               full,
    output logic               empty
);

  // Parameter checks at elaboration
  if (WIDTH < 1) begin : g_width_check
    $error("gib_fifo: WIDTH must be at least 1");
  end
  if (DEPTH < 1) begin : g_depth_check
    $error("gib_fifo: DEPTH must be at least 1");
  end

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [PTR_W-1:0] PTR_ONE = 1;
  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;

  logic [  DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [  PTR_W-1:0]            wr_ptr_q;
  logic [  PTR_W-1:0]            rd_ptr_q;
  logic [COUNT_W-1:0]            count_q;
  logic                          push;
  logic                          pop;
  logic                          bypass;
  logic                          store;
  logic                          unload;

  assign full     = (count_q == COUNT_W'(DEPTH));
  assign empty    = (count_q == '0);
  assign count    = count_q;
  assign in_ready = !full;

  // Output side: storage head, or the input word when empty in fall-through mode.
  always_comb begin
    out_valid = !empty;
    out_data  = mem_q[rd_ptr_q];
    if (FALL_THROUGH && empty) begin
      out_valid = in_valid;
      out_data  = in_data;
    end
  end

  // A fall-through pop of an empty FIFO takes the input word directly: nothing is stored.
  assign push   = in_valid && in_ready;
  assign pop    = out_valid && out_ready;
  assign bypass = FALL_THROUGH && empty && push && pop;
  assign store  = push && !bypass;
  assign unload = pop && !bypass;

  // Storage: datapath flops, written only on a store.
  always_ff @(posedge clk) begin
    if (store) mem_q[wr_ptr_q] <= in_data;
  end

  // Pointers wrap at DEPTH - 1 (DEPTH need not be a power of two).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (store) wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + PTR_ONE;
      if (unload) rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + PTR_ONE;
      if (store && !unload) count_q <= count_q + COUNT_ONE;
      if (unload && !store) count_q <= count_q - COUNT_ONE;
    end
  end

endmodule

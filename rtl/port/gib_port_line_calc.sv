// gib_port_line_calc: geometry of the current line of a burst (read splitter and W collector).
//
// Function: from the page offset of the line's first beat, the beats left in the burst and the
//   burst geometry, gives the beats that fall in this line, the byte range accessed in the line,
//   the aligned offset of the first beat, the offset bits that advance from beat to beat and the
//   page offset of the next line's first beat. INCR: up to the line end. WRAP with a container
//   inside one line: the whole burst in this line. WRAP with a container of one line or more:
//   line by line, the line after the container's last line is its first. FIXED: one beat per
//   line request (each beat sees, or lands after, the earlier beats in order).
// Latency: combinational (a 7-bit subtract, a shift and a 9-bit compare).
// Handshakes: none.
module gib_port_line_calc (
    // Current position
    input  logic                [gib_port_pkg::PAGE_OFF_W-1:0] off12,
    input  logic                [   gib_port_pkg::BEATS_W-1:0] beats_left,
    input  gib_port_pkg::geom_t                                geom,
    // This line
    output logic                [   gib_port_pkg::BEATS_W-1:0] nbeats,
    output logic                [     gib_pkg::LINE_OFF_W-1:0] byte_first,
    output logic                [     gib_pkg::LINE_OFF_W-1:0] byte_last,
    output logic                [     gib_pkg::LINE_OFF_W-1:0] start_off,
    output logic                [     gib_pkg::LINE_OFF_W-1:0] inline_mask,
    output logic                                               last_line,
    // Next line
    output logic                [gib_port_pkg::PAGE_OFF_W-1:0] next_off12
);

  localparam int unsigned OFF_W = gib_pkg::LINE_OFF_W;
  localparam logic [gib_port_pkg::WRAP_MASK_W-1:0] LINE_MASK_LIMIT = 8'd64;  // LINE_BYTES
  localparam int unsigned LIDX_W = gib_port_pkg::PAGE_OFF_W - OFF_W;  // line index in the page

  logic [ OFF_W-1:0] off;
  logic [ OFF_W-1:0] size_mask;
  logic [ OFF_W-1:0] aligned;
  logic [   OFF_W:0] room_bytes;
  logic [   OFF_W:0] room_beats;
  logic [   OFF_W:0] used_bytes;
  logic [LIDX_W-1:0] line_idx;
  logic [LIDX_W-1:0] line_inc;
  logic [LIDX_W-1:0] wrap_lmask;
  logic              inline_wrap;

  assign off         = off12[OFF_W-1:0];
  assign size_mask   = OFF_W'((7'd1 << geom.size) - 7'd1);
  assign aligned     = off & ~size_mask;
  assign inline_wrap = geom.wrap && (geom.wrap_mask < LINE_MASK_LIMIT);
  assign room_bytes  = (OFF_W + 1)'(gib_pkg::LINE_BYTES) - {1'b0, aligned};
  assign room_beats  = room_bytes >> geom.size;
  assign line_idx    = off12[gib_port_pkg::PAGE_OFF_W-1:OFF_W];
  assign line_inc    = line_idx + LIDX_W'(1'b1);
  assign wrap_lmask  = LIDX_W'(geom.wrap_mask >> OFF_W);

  // Beats in this line
  always_comb begin
    if (geom.fixed) begin
      nbeats = gib_port_pkg::BEATS_W'(1'b1);
    end else if (inline_wrap) begin
      nbeats = beats_left;
    end else if (gib_port_pkg::BEATS_W'(room_beats) < beats_left) begin
      nbeats = gib_port_pkg::BEATS_W'(room_beats);
    end else begin
      nbeats = beats_left;
    end
  end

  assign last_line  = (nbeats == beats_left);
  assign used_bytes = (OFF_W + 1)'(nbeats << geom.size);

  // Byte range and beat stepping
  always_comb begin
    start_off   = aligned;
    inline_mask = '1;
    byte_first  = off;
    byte_last   = OFF_W'({1'b0, aligned} + used_bytes - (OFF_W + 1)'(1'b1));
    if (geom.fixed) begin
      byte_last = aligned | size_mask;
    end else if (inline_wrap) begin
      inline_mask = geom.wrap_mask[OFF_W-1:0];
      byte_first  = aligned & ~geom.wrap_mask[OFF_W-1:0];
      byte_last   = byte_first | geom.wrap_mask[OFF_W-1:0];
    end
  end

  // Next line: the following line, or for WRAP the container's first line after its last
  always_comb begin
    next_off12 = {line_inc, OFF_W'(0)};
    if (geom.fixed) begin
      next_off12 = off12;
    end else if (geom.wrap) begin
      next_off12 = {(line_idx & ~wrap_lmask) | (line_inc & wrap_lmask), OFF_W'(0)};
    end
  end

endmodule

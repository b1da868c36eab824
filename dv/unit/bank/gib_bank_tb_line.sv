// gib_bank_tb_line: reference state of one line: its image after each request in line order.
//
// Function: the line's order is the order in which its requests reached the bank. snap[p] is the
//   image after request p (for a read, the image it must see); is_full[p] marks a full-line
//   write. The writeback bounds: done_lo is the highest position of a write whose done has been
//   received (it was performed before any later eviction), wb_lo the lowest prefix the next
//   writeback may carry (writebacks of one line carry growing prefixes), wb_hi_last the highest
//   prefix the last writeback matched. fills[] holds the cycles of fills of the line; t_arr[p]
//   is the arrival cycle of request p and t_done[p] the cycle of its write done (-1 before).
// Latency, handshakes: none (data only).
class gib_bank_tb_line;
  logic [33:0] la;
  logic [511:0] init;  // memory contents before the test
  logic [511:0] cur;  // image after the latest request
  logic [511:0] snap[$];
  bit is_full[$];
  bit is_write[$];
  int last_write;  // position of the latest performed write, -1 none
  int done_lo;
  int wb_lo;
  int wb_hi_last;  // -2: never written back
  int n_wb;
  longint fills[$];
  longint t_arr[$];
  longint t_done[$];

  function new(logic [33:0] a, logic [511:0] image);
    la         = a;
    init       = image;
    cur        = image;
    last_write = -1;
    done_lo    = -1;
    wb_lo      = -1;
    wb_hi_last = -2;
    n_wb       = 0;
  endfunction

  function int n_pos();
    return snap.size();
  endfunction

  // Image after position p (p = -1: before any request)
  function logic [511:0] at(int p);
    if (p < 0) return init;
    return snap[p];
  endfunction

  // A request arrives at the bank; returns its position
  function int arrive(bit wr, bit full, logic [63:0] strb, logic [511:0] data, longint t);
    if (wr) begin
      for (int b = 0; b < 64; b++) if (strb[b]) cur[b*8+:8] = data[b*8+:8];
      last_write = snap.size();
    end
    snap.push_back(cur);
    is_full.push_back(full && wr);
    is_write.push_back(wr);
    t_arr.push_back(t);
    t_done.push_back(-1);
    return snap.size() - 1;
  endfunction

  // The line may be dirty in the cache: a performed write after the prefix of its last writeback
  function bit maybe_dirty();
    return last_write > wb_hi_last && last_write >= 0;
  endfunction
endclass

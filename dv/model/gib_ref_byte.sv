// gib_ref_byte: the values one byte of memory may hold, as seen through the cache.
//
// Function: a list of candidate writes (value, cycle the write started, cycle of its B or
//   PENDING, write number, transient flag for a value a later beat of the same burst
//   overwrites) and the set of every value the byte has ever been allowed to hold (hist, a
//   256-bit mask by value), used to check memory contents after a reset.
// Latency, handshakes: none (data only).
class gib_ref_byte;
  localparam longint NEVER = 64'sh4000_0000_0000_0000;  // B not yet seen
  localparam longint BEFORE = -64'sh4000_0000_0000_0000;  // the initial image

  byte unsigned         v        [$];
  longint               issue    [$];
  longint               done     [$];
  int unsigned          wid      [$];
  bit                   transient[$];
  logic         [255:0] hist;

  function new(byte unsigned init);
    hist = '0;
    add(init, BEFORE, 0);
    done[0] = BEFORE;
  endfunction

  function void add(byte unsigned val, longint t, int unsigned w);
    // a later beat of the same burst supersedes the earlier value of that burst
    foreach (wid[i]) if (wid[i] == w && w != 0) transient[i] = 1'b1;
    v.push_back(val);
    issue.push_back(t);
    done.push_back(NEVER);
    wid.push_back(w);
    transient.push_back(1'b0);
    hist[val] = 1'b1;
  endfunction

  function logic [255:0] values();
    logic [255:0] m;
    m = '0;
    foreach (v[i]) m[v[i]] = 1'b1;
    return m;
  endfunction

  function void remove(int i);
    v.delete(i);
    issue.delete(i);
    done.delete(i);
    wid.delete(i);
    transient.delete(i);
  endfunction

  // B of write w in cycle t. ok: the write certainly took effect, so every write that had
  // completed before w started can no longer be the latest.
  function void complete(int unsigned w, longint t, bit ok);
    longint w_issue;
    w_issue = NEVER;
    for (int i = v.size() - 1; i >= 0; i--) begin
      if (wid[i] != w) continue;
      if (transient[i] && ok) remove(i);
      else begin
        done[i] = t;
        w_issue = issue[i];
      end
    end
    if (!ok) return;
    for (int i = v.size() - 1; i >= 0; i--) begin
      if (wid[i] != w && done[i] != NEVER && done[i] < w_issue) remove(i);
    end
  endfunction

  // After a reset: the byte now holds exactly the value memory holds
  function void set_exact(byte unsigned val);
    v.delete();
    issue.delete();
    done.delete();
    wid.delete();
    transient.delete();
    add(val, BEFORE, 0);
    done[0] = BEFORE;
  endfunction
endclass

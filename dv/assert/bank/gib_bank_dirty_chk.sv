// gib_bank_dirty_chk: checker of a bank's dirty-line count and clean status, bound to gib_bank.
//
// Checks: a_recount_no_dirty: in a cycle in which a whole-bank sweep recounts the dirty lines
//   (gib_bank_evt restarts its count at 0, clears the suspect flag), no live way holds a dirty
//   line. a_clean_no_dirty: out of the tag sweep after reset, pwr.clean is never high while a
//   live way holds a dirty line (the count may stay high, never low). Dirty line: a valid and
//   dirty entry with good parity in the RAM wrapper's behavioural model (word of a set: way w at
//   [w * entry width +: entry width]; entry = {parity, fill latency, prefetched, dirty, valid,
//   tag}); an entry with bad parity or unknown bits holds no line.
// Timing: a T4 tag write and its dirty_inc or dirty_dec are in one cycle, so the RAM word and
//   the count change at one edge and clean, decoded from registers, changes with them: clean
//   and the RAM of the same cycle are compared, with no slack. A shadow of the dirty lines (set
//   x way) follows the RAM's access port as the model does (a write replaces every way of its
//   set, the first powered-down cycle loses all; cleared at reset, as the sweep then rewrites
//   every set), with a line count per way, so a cycle costs one test of the live ways' counts
//   rather than a scan of every set. If clean is high with a shadow line in a live way, the RAM
//   words are read: a line there fails; one not there (a test backdoor flipped a bit of its
//   entry) leaves the shadow. The recount check reads every RAM word, in recount cycles only.
//   Both sample on the bank's gated clock: nothing they compare changes while the gate is shut.
// Latency, handshakes: observes only.
module gib_bank_dirty_chk #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   EntryW = gib_pkg::cfg_tag_entry_w(CFG),
    localparam int unsigned   SetW   = gib_pkg::cfg_set_w(CFG)
) (
    // Clock and reset of the bank
    input logic                           clk,
    input logic                           rst_n,
    // Dirty-line count: recount cycle and clean status (pwr.clean)
    input logic                           recount,
    input logic                           clean,
    // Tag array: sweep after reset, ways that lookups use
    input logic                           init_busy,
    input logic [       CFG.num_ways-1:0] way_live,
    // Tag RAM wrapper: access port, power control and the behavioural model's words
    input logic                           ram_ce,
    input logic                           ram_we,
    input logic [               SetW-1:0] ram_addr,
    input logic [CFG.num_ways*EntryW-1:0] ram_wdata,
    input logic                           ram_retain,
    input logic                           ram_power_en,
    input logic [CFG.num_ways*EntryW-1:0] tag_mem     [CFG.sets_per_bank]
);

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned Sets = CFG.sets_per_bank;
  localparam int unsigned TagW = gib_pkg::cfg_tag_w(CFG);
  localparam int unsigned ValidBit = TagW;
  localparam int unsigned DirtyBit = TagW + 1;

  // An entry holds a dirty line: known bits, valid, dirty and even parity
  function automatic bit dirty_line(logic [EntryW-1:0] ent);
    return !$isunknown(ent) && ent[ValidBit] && ent[DirtyBit] && !(^ent);
  endfunction

  always @(posedge clk) begin : p_scan
    logic        [EntryW-1:0] ent;
    int unsigned              found;
    int unsigned              first_set;
    int unsigned              first_way;
    if (rst_n && recount) begin
      found     = 0;
      first_set = 0;
      first_way = 0;
      for (int unsigned s = 0; s < CFG.sets_per_bank; s++) begin
        for (int unsigned w = 0; w < CFG.num_ways; w++) begin
          ent = tag_mem[s][w*EntryW+:EntryW];
          if (way_live[w] && dirty_line(ent)) begin
            if (found == 0) begin
              first_set = s;
              first_way = w;
            end
            found++;
          end
        end
      end
      a_recount_no_dirty :
      assert (found == 0)
      else
        $error(
            "gib_bank_dirty_chk: recount with %0d dirty lines in the tags (first: set %0d way %0d)",
            found,
            first_set,
            first_way
        );
    end
  end

  // Shadow of the RAM's dirty lines and, per way, the number of sets holding one there
  bit          [Ways-1:0] shadow    [Sets];
  int unsigned            shadow_cnt[Ways];
  // The model's power_en at the previous edge
  bit                     power_q;

  function automatic void shadow_clear();
    for (int unsigned s = 0; s < Sets; s++) shadow[s] = '0;
    for (int unsigned w = 0; w < Ways; w++) shadow_cnt[w] = 0;
  endfunction

  function automatic void shadow_put(int unsigned s, int unsigned w, bit line);
    if (line && !shadow[s][w]) shadow_cnt[w]++;
    if (!line && shadow[s][w]) shadow_cnt[w]--;
    shadow[s][w] = line;
  endfunction

  // Ordering within an edge: the check compares this cycle's clean with the shadow of this
  // cycle's RAM words (written at earlier edges); the access of this cycle, which the RAM model
  // applies at this edge, then updates the shadow.
  always @(posedge clk) begin : p_clean
    bit          [Ways-1:0] live_held;
    int unsigned            found;
    int unsigned            first_set;
    int unsigned            first_way;
    for (int unsigned w = 0; w < Ways; w++) live_held[w] = way_live[w] && (shadow_cnt[w] != 0);
    if (rst_n && !init_busy && clean && live_held != '0) begin
      found     = 0;
      first_set = 0;
      first_way = 0;
      for (int unsigned s = 0; s < Sets; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          if (live_held[w] && shadow[s][w]) begin
            if (dirty_line(tag_mem[s][w*EntryW+:EntryW])) begin
              if (found == 0) begin
                first_set = s;
                first_way = w;
              end
              found++;
            end else begin
              shadow_put(s, w, 1'b0);
            end
          end
        end
      end
      a_clean_no_dirty :
      assert (found == 0)
      else
        $error(
            "gib_bank_dirty_chk: clean with %0d dirty lines in the tags (first: set %0d way %0d)",
            found,
            first_set,
            first_way
        );
    end
    if (!rst_n) begin
      shadow_clear();
    end else if (!ram_power_en) begin
      if (power_q) shadow_clear();
    end else if (ram_ce && ram_we && !ram_retain) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        shadow_put(32'(ram_addr), w, dirty_line(ram_wdata[w*EntryW+:EntryW]));
      end
    end
    power_q = ram_power_en;
  end

endmodule

bind gib_bank gib_bank_dirty_chk #(
    .CFG(CFG)
) u_gib_bank_dirty_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .recount     (u_evt.recount),
    .clean       (pwr.clean),
    .init_busy   (init_busy),
    .way_live    (way_live),
    .ram_ce      (u_tag_pipe.u_tag_array.u_ram.ce),
    .ram_we      (u_tag_pipe.u_tag_array.u_ram.we),
    .ram_addr    (u_tag_pipe.u_tag_array.u_ram.addr),
    .ram_wdata   (u_tag_pipe.u_tag_array.u_ram.wdata),
    .ram_retain  (u_tag_pipe.u_tag_array.u_ram.retain),
    .ram_power_en(u_tag_pipe.u_tag_array.u_ram.power_en),
    .tag_mem     (u_tag_pipe.u_tag_array.u_ram.mem_q)
);

// gib_test_excl_maint_inval: a maintenance invalidate disarms the exclusive reservations of
//   the line (Atomics and exclusives unit, Exclusive monitor, Disarm; interfaces chapter,
//   Decision (monitor); Maintenance engine chapter, Commands and their operations).
//
// Function: three rounds, one per kind of invalidate, each on a fresh line L of another bank:
//   port 0, ID 0x40, exclusive read of 8 bytes at offset 8 of L (EXOKAY, memory's bytes; the
//   read misses and installs L); MAINT_CMD invalidate of L by range (L to L), by set and way
//   over every way of L's set in its home bank, or of the whole cache, each DONE without
//   ERROR; port 0, ID 0x40, exclusive write of new bytes there. Expected from the monitor
//   model (gib_ref_excl_cache, invalidate() of L): not armed, so BRESP OKAY and nothing
//   written; a whole-line read of L then returns the image (memory's bytes). Ends with a read
//   of an ordinary line checked by the reference model.
// Latency, handshakes: prefetcher off; one burst at a time.
class gib_test_excl_maint_inval extends gib_test_excl_base;
  localparam logic [7:0] XID = 8'h40;

  function new(gib_tb_env env_i);
    super.new(env_i, "excl_maint_inval");
  endfunction

  virtual task run();
    string              kind;
    longint             l;
    longint             a;
    logic        [31:0] st;
    logic        [63:0] nd;
    int unsigned        b;
    int unsigned        s;
    bit                 ok;
    int unsigned        fails0;
    plain_setup();
    prefetch_off();
    for (int unsigned k = 0; k < 3; k++) begin
      kind = (k == 0) ? "range" : (k == 1) ? "set and way" : "whole cache";
      b    = k % env.cfg.num_banks;
      s    = 20 + k;
      l    = la(b, s, 'h3100 + k);
      a    = l + 8;
      check(spec_bank(l) == b, $sformatf("line %010h not in bank %0d", l, b));
      add_special(l);
      fails0 = gib_dv_log::errors;
      excl_read8(0, a, XID, $sformatf("%s: exclusive read of %010h", kind, a), ok);
      if (!ok) return;
      case (k)
        0: maint_range(MOP_INVAL, l, l, $sformatf("%s: invalidate of %010h", kind, l), st);
        1:
        for (int unsigned w = 0; w < env.cfg.num_ways; w++)
        maint_setway(MOP_INVAL, b, s, w, $sformatf(
                     "%s: invalidate of bank %0d set %0d way %0d", kind, b, s, w), st);
        default: maint(MOP_INVAL, MKIND_ALL, $sformatf("%s: invalidate", kind), st);
      endcase
      // L was valid in the cache (installed by the exclusive read): its entries are disarmed
      mon.invalidate(line_of(l));
      gib_dv_log::info(name, $sformatf(
                       "%s: invalidate of %010h (bank %0d, set %0d) DONE, %s",
                       kind,
                       l,
                       b,
                       s,
                       $sformatf(
                           "MAINT_STATUS %08h", st
                       )
                       ));
      nd = cur8(a) ^ 64'hA5C3_0F96_5AA5_C33C;
      excl_write8(0, a, nd, XID, $sformatf(
                  "%s: exclusive write of %010h after the invalidate", kind, a), ok);
      if (!ok) return;
      check_line_read(0, l, 8'h41, $sformatf("%s: read of %010h after the exclusive write", kind, l
                      ));
      if (gib_dv_log::errors == fails0) gib_dv_log::info(name, {kind, ": every check held"});
      else gib_dv_log::info(name, {kind, ": a check failed"});
    end
    model_read(0, la(0, 40, 'h3200), "ordinary line read");
  endtask
endclass
